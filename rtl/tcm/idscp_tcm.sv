// TCM subsystem: 64-bit ITCM and two-bank DTCM with SECDED, arbitration and firewall.
//
// Five requester ports (control-core data and fetch, AXI4 subordinate, compute data and fetch)
// with the TCM port handshake: a request is accepted when req_valid and req_ready are high, and
// answered exactly one cycle later (rsp_valid, no back-pressure). Cycle 0 decodes each request
// to a bank or to an error (outside the configured TCMs, not reachable from the port, malformed,
// or a compute-port firewall violation) and arbitrates per bank; an error request is accepted at
// once and touches no RAM. Cycle 1 carries the corrected data from the bank. Partial writes and
// AMOs are read-modify-writes inside the banks (idscp_tcm_bank) and are answered in cycle 1 as
// well. Firewall events leave in cycle 1, ECC events in cycle 2, each from a register; voter
// disagreements of the triplicated state one cycle after they begin (from registers).
// req_ready is combinational from the requests and registers only; a requester must not derive
// req_valid from req_ready, and may withdraw a request that was not accepted. After reset every
// bank zero-fills its words (ItcmBytes / 8, DtcmBytes / 8 cycles, banks in parallel); a
// memory takes no request before its fill ends, an error request waits for both, and
// init_done_o (from registers) rises when both are done. Each bank has a
// background scrubber (cfg_i.scrub_en, scrub_interval) and takes error injections (inj_i).
// wr_snoop_o reports, one cycle after acceptance, each DTCM write or AMO of ctrl_d and sub. A
// cmp_d DTCM request with all eight byte enables (no AMO) is an 8-byte block access: both DTCM
// banks take it in the same cycle or neither does, so it is single-copy atomic.
module idscp_tcm
  import idscp_pkg::*;
  import idscp_tcm_pkg::*;
#(
    parameter idscp_cfg_pkg::idscp_cfg_t Cfg = idscp_cfg_pkg::ServerMain
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [2:0] rst_tmr_ni,  // one reset per copy of the triplicated registers
    // Configuration (system control registers)
    input idscp_tcm_cfg_t cfg_i,
    // Control-core data port: ITCM and DTCM
    input logic ctrl_d_req_valid_i,
    output logic ctrl_d_req_ready_o,
    input idscp_tcm_req_t ctrl_d_req_i,
    output logic ctrl_d_rsp_valid_o,
    output idscp_tcm_rsp_t ctrl_d_rsp_o,
    // Control-core fetch port: ITCM
    input logic ctrl_if_req_valid_i,
    output logic ctrl_if_req_ready_o,
    input idscp_tcm_req_t ctrl_if_req_i,
    output logic ctrl_if_rsp_valid_o,
    output idscp_tcm_rsp_t ctrl_if_rsp_o,
    // AXI4 subordinate port: ITCM and DTCM
    input logic sub_req_valid_i,
    output logic sub_req_ready_o,
    input idscp_tcm_req_t sub_req_i,
    output logic sub_rsp_valid_o,
    output idscp_tcm_rsp_t sub_rsp_o,
    // Compute data port (load-store unit): ITCM read, DTCM outside the private window
    input logic cmp_d_req_valid_i,
    output logic cmp_d_req_ready_o,
    input idscp_tcm_req_t cmp_d_req_i,
    output logic cmp_d_rsp_valid_o,
    output idscp_tcm_rsp_t cmp_d_rsp_o,
    // Compute fetch port (instruction cache bypass): ITCM read
    input logic cmp_if_req_valid_i,
    output logic cmp_if_req_ready_o,
    input idscp_tcm_req_t cmp_if_req_i,
    output logic cmp_if_rsp_valid_o,
    output idscp_tcm_rsp_t cmp_if_rsp_o,
    // Error events (indices in idscp_tcm_pkg), registered single-cycle pulses
    output idscp_err_event_t [TcmNumErr-1:0] err_o,
    // Status (system control): every ITCM and DTCM word written since reset, requests served
    output logic init_done_o,
    // Error injection (error management unit), index InjItcm, InjDtcm0, InjDtcm1
    input idscp_err_inj_t [2:0] inj_i,
    output logic [2:0] inj_done_o,  // registered pulse: injected
    // DTCM write snoop per DTCM bank (index = addr[2]), registered: accepted writes and AMOs
    // of ctrl_d and sub, for the load-store unit's LR/SC reservations
    output idscp_tcm_snoop_t [1:0] wr_snoop_o,
    // Voter disagreement of the banks' injection, read-source and event-valid registers
    output logic sup_mismatch_o
);

  `include "idscp_assert.svh"

  localparam int unsigned ItcmBytes = Cfg.ItcmBytes;
  localparam int unsigned DtcmBytes = Cfg.DtcmBytes;

  localparam bit ItcmPow2 = idscp_cfg_pkg::is_pow2(ItcmBytes);
  localparam bit DtcmPow2 = idscp_cfg_pkg::is_pow2(DtcmBytes);
  localparam bit ItcmSizeOk = ItcmPow2 && (ItcmBytes >= 1024) && (ItcmBytes <= 1024 * 1024);
  localparam bit DtcmSizeOk = DtcmPow2 && (DtcmBytes >= 1024) && (DtcmBytes <= 1024 * 1024);

  `IDSCP_PARAM_CHECK(gen_itcm_size_check, ItcmSizeOk,
                     "idscp_tcm: ItcmBytes must be a power of two from 1 KB to 1 MB")
  `IDSCP_PARAM_CHECK(gen_dtcm_size_check, DtcmSizeOk,
                     "idscp_tcm: DtcmBytes must be a power of two from 1 KB to 1 MB")

  `IDSCP_PARAM_CHECK(gen_err_idx_check, TcmErrDtcm1 == TcmErrDtcm0 + 1,
                     "idscp_tcm: the DTCM bank event outputs must be adjacent")
  `IDSCP_PARAM_CHECK(gen_inj_idx_check, (InjItcm == 0) && (InjDtcm0 == 1) && (InjDtcm1 == 2),
                     "idscp_tcm: inj_i is indexed InjItcm, InjDtcm0, InjDtcm1")

  localparam int unsigned ItcmAw = $clog2(ItcmBytes);  // byte address bits inside the ITCM
  localparam int unsigned DtcmAw = $clog2(DtcmBytes);
  localparam int unsigned ItcmDepth = ItcmBytes / 8;
  localparam int unsigned DtcmDepth = DtcmBytes / 8;  // per bank
  localparam int unsigned ItcmIdxW = $clog2(ItcmDepth);
  localparam int unsigned DtcmIdxW = $clog2(DtcmDepth);
  // Offset bits of the 1 MB DTCM region above the configured size (none for a 1 MB DTCM).
  localparam logic [19:0] DtcmOffHighMask = ~20'(DtcmBytes - 1);

  // What each port may reach, and which ports the firewall checks (bit = port index).
  localparam logic [TcmNumPorts-1:0] PortDtcmReach = (TcmNumPorts'(1) << TcmPortCtrlD) |
                                                     (TcmNumPorts'(1) << TcmPortSub) |
                                                     (TcmNumPorts'(1) << TcmPortCmpD);
  localparam logic [TcmNumPorts-1:0] PortFirewall  = (TcmNumPorts'(1) << TcmPortCmpD) |
                                                     (TcmNumPorts'(1) << TcmPortCmpIf);
  // Ports whose all-strobe DTCM requests are 8-byte block accesses of both banks.
  localparam logic [TcmNumPorts-1:0] PortPair = (TcmNumPorts'(1) << TcmPortCmpD);

  // Bank requester slots: ITCM fixed {ctrl_d, ctrl_if, sub}, compute {cmp_d, cmp_if}, scrub;
  // DTCM fixed {ctrl_d, sub}, compute {cmp_d}, scrub.
  localparam int unsigned ItcmNumHigh = 3;
  localparam int unsigned ItcmNumCmp = 2;
  localparam int unsigned ItcmNumReq = ItcmNumHigh + ItcmNumCmp + 1;
  localparam int unsigned DtcmNumHigh = 2;
  localparam int unsigned DtcmNumCmp = 1;
  localparam int unsigned DtcmNumReq = DtcmNumHigh + DtcmNumCmp + 1;
  localparam int unsigned NumDtcmBanks = 2;

  // Per-register voter mismatch vector: response state, the two counting registers, then
  // each bank's registers (ITCM, DTCM 0, DTCM 1).
  localparam int unsigned MmRsp = 0;
  localparam int unsigned MmVec = 1;
  localparam int unsigned MmNew = 2;
  localparam int unsigned MmItcm = 3;
  localparam int unsigned MmDtcm = MmItcm + TcmBankMmW;
  localparam int unsigned NumMm = MmDtcm + NumDtcmBanks * TcmBankMmW;

  logic           [      NumMm-1:0] mm;

  // ------------------------------------------------------------------------------------------
  // Port arrays
  // ------------------------------------------------------------------------------------------
  logic           [TcmNumPorts-1:0] port_req_valid;
  idscp_tcm_req_t [TcmNumPorts-1:0] port_req;
  logic           [TcmNumPorts-1:0] port_req_ready;
  logic           [TcmNumPorts-1:0] port_rsp_valid;
  idscp_tcm_rsp_t [TcmNumPorts-1:0] port_rsp;

  assign port_req_valid[TcmPortCtrlD]  = ctrl_d_req_valid_i;
  assign port_req_valid[TcmPortCtrlIf] = ctrl_if_req_valid_i;
  assign port_req_valid[TcmPortSub]    = sub_req_valid_i;
  assign port_req_valid[TcmPortCmpD]   = cmp_d_req_valid_i;
  assign port_req_valid[TcmPortCmpIf]  = cmp_if_req_valid_i;

  assign port_req[TcmPortCtrlD]        = ctrl_d_req_i;
  assign port_req[TcmPortCtrlIf]       = ctrl_if_req_i;
  assign port_req[TcmPortSub]          = sub_req_i;
  assign port_req[TcmPortCmpD]         = cmp_d_req_i;
  assign port_req[TcmPortCmpIf]        = cmp_if_req_i;

  assign ctrl_d_req_ready_o            = port_req_ready[TcmPortCtrlD];
  assign ctrl_if_req_ready_o           = port_req_ready[TcmPortCtrlIf];
  assign sub_req_ready_o               = port_req_ready[TcmPortSub];
  assign cmp_d_req_ready_o             = port_req_ready[TcmPortCmpD];
  assign cmp_if_req_ready_o            = port_req_ready[TcmPortCmpIf];

  assign ctrl_d_rsp_valid_o            = port_rsp_valid[TcmPortCtrlD];
  assign ctrl_if_rsp_valid_o           = port_rsp_valid[TcmPortCtrlIf];
  assign sub_rsp_valid_o               = port_rsp_valid[TcmPortSub];
  assign cmp_d_rsp_valid_o             = port_rsp_valid[TcmPortCmpD];
  assign cmp_if_rsp_valid_o            = port_rsp_valid[TcmPortCmpIf];

  assign ctrl_d_rsp_o                  = port_rsp[TcmPortCtrlD];
  assign ctrl_if_rsp_o                 = port_rsp[TcmPortCtrlIf];
  assign sub_rsp_o                     = port_rsp[TcmPortSub];
  assign cmp_d_rsp_o                   = port_rsp[TcmPortCmpD];
  assign cmp_if_rsp_o                  = port_rsp[TcmPortCmpIf];

  // ------------------------------------------------------------------------------------------
  // Cycle 0: per-port decode and firewall
  // ------------------------------------------------------------------------------------------
  logic [TcmNumPorts-1:0]               port_to_itcm;  // valid request for the ITCM bank
  logic [TcmNumPorts-1:0]               port_to_dtcm0;  // valid request for DTCM bank 0
  logic [TcmNumPorts-1:0]               port_to_dtcm1;  // valid request for DTCM bank 1
  logic [TcmNumPorts-1:0]               port_to_pair;  // valid block access of both DTCM banks
  logic [TcmNumPorts-1:0]               port_bad;  // valid request answered with err
  logic [TcmNumPorts-1:0]               port_fw;  // valid request blocked by the firewall
  logic [TcmNumPorts-1:0][ItcmIdxW-1:0] port_itcm_idx;
  logic [TcmNumPorts-1:0][DtcmIdxW-1:0] port_dtcm_idx;

  // Each port's target (a bank or err) is decoded from its own address, be, we and amo, without
  // its req_valid; req_valid is ANDed on last, so a late valid (the control core's data valid
  // comes after its PMP check) enters the bank arbiters through one AND2 and reaches only the
  // arbiter of the bank its address selects.
  for (genvar p = 0; p < TcmNumPorts; p++) begin : gen_port_dec
    logic [31:0] addr;
    logic [ 7:0] be;
    logic        in_itcm;
    logic        in_dtcm;
    logic        in_private;
    logic        is_amo;
    logic        is_write;
    logic        shape_bad_lo;  // a DTCM bank-0 write or AMO with strobes it cannot take
    logic        shape_bad_hi;  // the same for bank 1
    logic        fw;
    logic        bad;
    logic        is_block;  // an 8-byte block access of both DTCM banks (cmp_d only)
    logic        dec_itcm;
    logic        dec_dtcm0;
    logic        dec_dtcm1;
    logic        dec_pair;
    logic        unused_addr_lsb;

    assign addr = port_req[p].addr;
    assign be = port_req[p].be;
    assign unused_addr_lsb = ^addr[1:0];  // be selects the bytes
    assign is_amo = (port_req[p].amo != AmoNone);
    assign is_write = port_req[p].we || is_amo;

    // Region compares are zero tests on the bits above the configured size. The DTCM offset is
    // masked rather than sliced, so that a 1 MB DTCM (no offset bit above the size) elaborates.
    assign in_itcm = (addr[31:ItcmAw] == '0);
    assign in_dtcm = (addr[31:20] == DtcmBase[31:20]) && ((addr[19:0] & DtcmOffHighMask) == '0);
    assign in_private = in_dtcm && (addr[DtcmAw-1:DtcmAw-2] == 2'b00);

    assign port_itcm_idx[p] = addr[3+:ItcmIdxW];
    assign port_dtcm_idx[p] = addr[3+:DtcmIdxW];

    // The DTCM takes at most 32 bits, inside the half that addr[2] selects; AMOs the whole
    // word. Each bank's shape check uses its own half (no addr[2] mux on the decode path). The
    // exception is cmp_d's block access: all eight strobes, no AMO, whatever addr[2].
    assign is_block = PortPair[p] && (be == 8'hFF) && !is_amo;
    assign shape_bad_lo = is_write && ((be[7:4] != '0) || (is_amo && (be[3:0] != 4'hF)));
    assign shape_bad_hi = is_write && ((be[3:0] != '0) || (is_amo && (be[7:4] != 4'hF)));

    // The target of a request, each bank's term a flat AND of the region compare, its own
    // rules and the firewall; the ITCM and DTCM regions are disjoint, so a request that no
    // bank takes is an error request (bad). The same rules as: err when outside every TCM the
    // port reaches, an AMO to the ITCM, a DTCM write with strobes outside its half or an AMO
    // with partial strobes, or a firewall violation.
    assign fw = PortFirewall[p] && ((in_itcm && is_write) || in_private);
    assign dec_itcm = in_itcm && !is_amo && !(PortFirewall[p] && is_write);
    assign dec_dtcm0 = PortDtcmReach[p] && in_dtcm && !addr[2] && !shape_bad_lo && !is_block &&
                       !(PortFirewall[p] && in_private);
    assign dec_dtcm1 = PortDtcmReach[p] && in_dtcm && addr[2] && !shape_bad_hi && !is_block &&
                       !(PortFirewall[p] && in_private);
    assign dec_pair = PortDtcmReach[p] && in_dtcm && is_block && !(PortFirewall[p] && in_private);
    assign bad = !(dec_itcm || dec_dtcm0 || dec_dtcm1 || dec_pair);

    assign port_fw[p] = port_req_valid[p] && fw;
    assign port_bad[p] = port_req_valid[p] && bad;
    assign port_to_itcm[p] = port_req_valid[p] && dec_itcm;
    assign port_to_dtcm0[p] = port_req_valid[p] && dec_dtcm0;
    assign port_to_dtcm1[p] = port_req_valid[p] && dec_dtcm1;
    assign port_to_pair[p] = port_req_valid[p] && dec_pair;
  end

  // ------------------------------------------------------------------------------------------
  // ITCM bank
  // ------------------------------------------------------------------------------------------
  // Slot order of the ITCM arbiter, highest priority first.
  localparam int unsigned ItcmSlotPort[ItcmNumReq-1] = '{
      TcmPortCtrlD,
      TcmPortCtrlIf,
      TcmPortSub,
      TcmPortCmpD,
      TcmPortCmpIf
  };

  logic       [ItcmNumReq-1:0]               itcm_req_valid;
  logic       [ItcmNumReq-1:0][ItcmIdxW-1:0] itcm_req_idx;
  logic       [ItcmNumReq-1:0]               itcm_req_we;
  logic       [ItcmNumReq-1:0][         7:0] itcm_req_be;
  logic       [ItcmNumReq-1:0][        63:0] itcm_req_wdata;
  idscp_amo_e [ItcmNumReq-1:0]               itcm_req_amo;
  idscp_src_t [ItcmNumReq-1:0]               itcm_req_src;
  logic       [ItcmNumReq-1:0]               itcm_gnt;
  logic                                      itcm_rsp_valid;
  logic       [          63:0]               itcm_rsp_rdata;
  logic                                      itcm_rsp_poison;
  logic                                      itcm_init_done;
  logic                                      itcm_busy;  // not used: no block access here
  logic                                      itcm_cmp_first;
  logic                                      itcm_scrub_rsv;
  logic                                      itcm_fixed_req;
  logic                                      itcm_cmp_rsv;
  logic       [ItcmNumCmp-1:0]               itcm_ext_hold;
  logic                                      unused_itcm_arb;

  assign unused_itcm_arb = ^{itcm_busy, itcm_cmp_first, itcm_scrub_rsv, itcm_fixed_req,
                             itcm_cmp_rsv};

  logic [NumDtcmBanks:0] bank_sup_mm;  // per bank: ITCM, then the DTCM banks

  for (genvar s = 0; s < ItcmNumReq - 1; s++) begin : gen_itcm_slot
    localparam int unsigned P = ItcmSlotPort[s];
    assign itcm_req_valid[s] = port_to_itcm[P];
    assign itcm_req_idx[s]   = port_itcm_idx[P];
    assign itcm_req_we[s]    = port_req[P].we;
    assign itcm_req_be[s]    = port_req[P].be;
    assign itcm_req_wdata[s] = port_req[P].wdata;
    assign itcm_req_amo[s]   = AmoNone;  // AMOs to the ITCM are answered with err
    assign itcm_req_src[s]   = port_req[P].src;
  end

  // Scrubber slot: driven inside the bank.
  assign itcm_req_valid[ItcmNumReq-1] = 1'b0;
  assign itcm_req_idx[ItcmNumReq-1]   = '0;
  assign itcm_req_we[ItcmNumReq-1]    = 1'b0;
  assign itcm_req_be[ItcmNumReq-1]    = '0;
  assign itcm_req_wdata[ItcmNumReq-1] = '0;
  assign itcm_req_amo[ItcmNumReq-1]   = AmoNone;
  assign itcm_req_src[ItcmNumReq-1]   = '{kind: SrcScrub, hart: '0};

  idscp_tcm_bank #(
      .DataW   (64),
      .Depth   (ItcmDepth),
      .NumHigh (ItcmNumHigh),
      .NumCmp  (ItcmNumCmp),
      .AmoEn   (1'b0),
      .ErrSrc  (ErrSrcItcm),
      .AddrBase(ItcmBase)
  ) u_itcm (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .rst_tmr_ni      (rst_tmr_ni),
      .starve_limit_i  (cfg_i.starve_limit),
      .scrub_en_i      (cfg_i.scrub_en),
      .scrub_interval_i(cfg_i.scrub_interval),
      .inj_i           (inj_i[InjItcm]),
      .inj_done_o      (inj_done_o[InjItcm]),
      .req_valid_i     (itcm_req_valid),
      .req_idx_i       (itcm_req_idx),
      .req_we_i        (itcm_req_we),
      .req_be_i        (itcm_req_be),
      .req_wdata_i     (itcm_req_wdata),
      .req_amo_i       (itcm_req_amo),
      .req_src_i       (itcm_req_src),
      .gnt_o           (itcm_gnt),
      .pair_i          (1'b0),
      .pair_hold_i     (1'b0),
      .pair_gnt_i      (1'b0),
      .busy_o          (itcm_busy),
      .cmp_first_o     (itcm_cmp_first),
      .scrub_rsv_o     (itcm_scrub_rsv),
      .fixed_req_o     (itcm_fixed_req),
      .ext_hold_i      (itcm_ext_hold),
      .cmp_rsv_o       (itcm_cmp_rsv),
      .rsp_valid_o     (itcm_rsp_valid),
      .rsp_rdata_o     (itcm_rsp_rdata),
      .rsp_poison_o    (itcm_rsp_poison),
      .err_o           (err_o[TcmErrItcm]),
      .init_done_o     (itcm_init_done),
      .mismatch_o      (mm[MmItcm+:TcmBankMmW]),
      .sup_mismatch_o  (bank_sup_mm[0])
  );

  // ------------------------------------------------------------------------------------------
  // DTCM banks
  // ------------------------------------------------------------------------------------------
  localparam int unsigned DtcmSlotPort[DtcmNumReq-1] = '{TcmPortCtrlD, TcmPortSub, TcmPortCmpD};

  logic [NumDtcmBanks-1:0][TcmNumPorts-1:0] dtcm_port_req;
  logic [NumDtcmBanks-1:0][TcmNumPorts-1:0] dtcm_port_gnt;
  logic [NumDtcmBanks-1:0]                  dtcm_rsp_valid;
  logic [NumDtcmBanks-1:0][           31:0] dtcm_rsp_rdata;
  logic [NumDtcmBanks-1:0]                  dtcm_rsp_poison;
  logic [NumDtcmBanks-1:0]                  dtcm_bank_init_done;
  logic [NumDtcmBanks-1:0]                  dtcm_busy;
  logic [NumDtcmBanks-1:0]                  dtcm_cmp_first;
  logic [NumDtcmBanks-1:0]                  dtcm_scrub_rsv;
  logic [NumDtcmBanks-1:0]                  dtcm_fixed_req;
  logic [NumDtcmBanks-1:0]                  dtcm_cmp_rsv;
  logic [NumDtcmBanks-1:0]                  pair_hold;
  logic                                     pair_valid;
  logic                                     pair_first;
  logic                                     pair_gnt;

  // While the compute data port holds a DTCM bank's reservation, the ITCM's compute fetch port
  // is granted as in the place of a compute holder (idscp_tcm_arb): the hart waiting for the
  // DTCM may need its replayed instructions fetched again from the ITCM. Registers of the DTCM
  // arbiters, so the term reaches only the ITCM arbiter's registered place terms.
  assign itcm_ext_hold = {|dtcm_cmp_rsv, 1'b0};  // compute slots: cmp_d, cmp_if

  // A block access is the compute request of both banks.
  assign dtcm_port_req[0] = port_to_dtcm0 | port_to_pair;
  assign dtcm_port_req[1] = port_to_dtcm1 | port_to_pair;

  // ------------------------------------------------------------------------------------------
  // 8-byte block access (cmp_d): granted in both banks in the same cycle or in neither. It is
  // granted when neither bank is busy or has its scrubber holding the reservation (registers)
  // and either both banks put the compute requester first (pair_first: cmp_d holds both
  // banks' reservations and neither owes its fixed group a turn, registers) or neither bank
  // has a fixed request that takes part (a fixed read-modify-write held back by a bank's
  // reservation does not). Under pair_first each bank holds its fixed group back for it, also
  // while the other bank is busy: otherwise the fixed requesters of the two banks could keep
  // the banks busy in turn. The fixed requests of one bank reach the other bank's compute
  // grant only through this AND-OR; no fixed grant depends on the other bank.
  // ------------------------------------------------------------------------------------------
  assign pair_valid = port_to_pair[TcmPortCmpD];
  assign pair_first = &dtcm_cmp_first;
  assign pair_gnt = pair_valid && !(|dtcm_busy) && !(|dtcm_scrub_rsv) &&
                    (pair_first || !(|dtcm_fixed_req));
  assign pair_hold = {NumDtcmBanks{pair_first}};

  for (genvar b = 0; b < NumDtcmBanks; b++) begin : gen_dtcm_bank
    logic       [DtcmNumReq-1:0]               req_valid;
    logic       [DtcmNumReq-1:0][DtcmIdxW-1:0] req_idx;
    logic       [DtcmNumReq-1:0]               req_we;
    logic       [DtcmNumReq-1:0][         3:0] req_be;
    logic       [DtcmNumReq-1:0][        31:0] req_wdata;
    idscp_amo_e [DtcmNumReq-1:0]               req_amo;
    idscp_src_t [DtcmNumReq-1:0]               req_src;
    logic       [DtcmNumReq-1:0]               gnt;

    for (genvar s = 0; s < DtcmNumReq - 1; s++) begin : gen_slot
      localparam int unsigned P = DtcmSlotPort[s];
      assign req_valid[s] = dtcm_port_req[b][P];
      assign req_idx[s]   = port_dtcm_idx[P];
      assign req_we[s]    = port_req[P].we;
      assign req_be[s]    = port_req[P].be[4*b+:4];  // the bank's half of the lane
      assign req_wdata[s] = port_req[P].wdata[32*b+:32];
      assign req_amo[s]   = port_req[P].amo;
      assign req_src[s]   = port_req[P].src;
    end

    // Scrubber slot: driven inside the bank.
    assign req_valid[DtcmNumReq-1] = 1'b0;
    assign req_idx[DtcmNumReq-1]   = '0;
    assign req_we[DtcmNumReq-1]    = 1'b0;
    assign req_be[DtcmNumReq-1]    = '0;
    assign req_wdata[DtcmNumReq-1] = '0;
    assign req_amo[DtcmNumReq-1]   = AmoNone;
    assign req_src[DtcmNumReq-1]   = '{kind: SrcScrub, hart: '0};

    idscp_tcm_bank #(
        .DataW   (32),
        .Depth   (DtcmDepth),
        .NumHigh (DtcmNumHigh),
        .NumCmp  (DtcmNumCmp),
        .AmoEn   (1'b1),
        .PairEn  (1'b1),
        .ErrSrc  (ErrSrcDtcm),
        .AddrBase(DtcmBase | (32'(b) << 2))
    ) u_bank (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .rst_tmr_ni      (rst_tmr_ni),
        .starve_limit_i  (cfg_i.starve_limit),
        .scrub_en_i      (cfg_i.scrub_en),
        .scrub_interval_i(cfg_i.scrub_interval),
        .inj_i           (inj_i[InjDtcm0+b]),
        .inj_done_o      (inj_done_o[InjDtcm0+b]),
        .req_valid_i     (req_valid),
        .req_idx_i       (req_idx),
        .req_we_i        (req_we),
        .req_be_i        (req_be),
        .req_wdata_i     (req_wdata),
        .req_amo_i       (req_amo),
        .req_src_i       (req_src),
        .gnt_o           (gnt),
        .pair_i          (pair_valid),
        .pair_hold_i     (pair_hold[b]),
        .pair_gnt_i      (pair_gnt),
        .busy_o          (dtcm_busy[b]),
        .cmp_first_o     (dtcm_cmp_first[b]),
        .scrub_rsv_o     (dtcm_scrub_rsv[b]),
        .fixed_req_o     (dtcm_fixed_req[b]),
        .ext_hold_i      (1'b0),
        .cmp_rsv_o       (dtcm_cmp_rsv[b]),
        .rsp_valid_o     (dtcm_rsp_valid[b]),
        .rsp_rdata_o     (dtcm_rsp_rdata[b]),
        .rsp_poison_o    (dtcm_rsp_poison[b]),
        .err_o           (err_o[TcmErrDtcm0+b]),
        .init_done_o     (dtcm_bank_init_done[b]),
        .mismatch_o      (mm[MmDtcm+b*TcmBankMmW+:TcmBankMmW]),
        .sup_mismatch_o  (bank_sup_mm[1+b])
    );

    // Grants back to port order; ports that cannot reach the DTCM never get one.
    always_comb begin
      dtcm_port_gnt[b] = '0;
      for (int unsigned s = 0; s < DtcmNumReq - 1; s++) begin
        dtcm_port_gnt[b][DtcmSlotPort[s]] = gnt[s];
      end
    end

    logic unused_scrub_gnt;
    assign unused_scrub_gnt = gnt[DtcmNumReq-1];
  end

  // ------------------------------------------------------------------------------------------
  // Zero fill status. The banks grant nothing before their own fill ends; an error request,
  // which touches no bank, waits until both memories are done, so that no request of any kind
  // is accepted earlier. Both DTCM banks have the same depth and finish in the same cycle.
  // ------------------------------------------------------------------------------------------
  logic dtcm_init_done;

  assign dtcm_init_done = &dtcm_bank_init_done;
  assign init_done_o    = itcm_init_done && dtcm_init_done;
  assign sup_mismatch_o = |bank_sup_mm;

  // ------------------------------------------------------------------------------------------
  // Ready: an error request is taken at once (after the zero fill); otherwise the target bank's
  // grant. init_done_o is an AND of flops, so gating the error path adds one gate whose
  // second input arrives early; the error decode is shorter than the arbitration path anyway.
  // A port's ready depends on another port's req_valid only through the arbiter of a bank both
  // address, and only where that port can beat it there (idscp_tcm_arb). Depth from any
  // req_valid to any req_ready: the AND2 with the target decode, in the arbiter the AND-OR of
  // the other group's requests with the registered holder terms and the AND3 of the grant,
  // then this OR4 of the bank grants and the error accept: five gate levels (four from a fixed
  // request to another fixed requester's ready; a fixed request's write and byte enables meet
  // its valid in the AND with the registered read-modify-write hold).
  // ------------------------------------------------------------------------------------------
  logic [TcmNumPorts-1:0] itcm_port_gnt;
  logic                   unused_itcm_scrub_gnt;

  always_comb begin
    itcm_port_gnt = '0;
    for (int unsigned s = 0; s < ItcmNumReq - 1; s++) begin
      itcm_port_gnt[ItcmSlotPort[s]] = itcm_gnt[s];
    end
  end

  assign unused_itcm_scrub_gnt = itcm_gnt[ItcmNumReq-1];
  assign port_req_ready = (port_bad & {TcmNumPorts{init_done_o}}) | itcm_port_gnt |
                          dtcm_port_gnt[0] | dtcm_port_gnt[1];

  // ------------------------------------------------------------------------------------------
  // Cycle 1: responses. The response valids and targets are one triplicated register
  // (idscp_tmr_reg): an upset there would answer a port that asked nothing, or with another
  // bank's data, without any check failing.
  // ------------------------------------------------------------------------------------------
  localparam int unsigned TgtW = $bits(tcm_tgt_e);
  localparam int unsigned RspStateW = TcmNumPorts * (1 + TgtW);

  logic     [TcmNumPorts-1:0] port_accept;
  logic     [TcmNumPorts-1:0] rsp_valid_q;
  tcm_tgt_e [TcmNumPorts-1:0] rsp_tgt_q;
  logic     [TcmNumPorts-1:0] rsp_valid_d;
  tcm_tgt_e [TcmNumPorts-1:0] rsp_tgt_d;
  logic     [  RspStateW-1:0] rsp_state_q;

  assign port_accept = port_req_valid & port_req_ready;
  assign rsp_valid_d = port_accept;

  always_comb begin
    rsp_tgt_d = rsp_tgt_q;
    for (int unsigned p = 0; p < TcmNumPorts; p++) begin
      if (port_accept[p]) begin
        rsp_tgt_d[p] = port_bad[p]         ? TcmTgtNone     :
                       port_to_itcm[p]     ? TcmTgtItcm     :
                       port_to_pair[p]     ? TcmTgtDtcmPair :
                       port_to_dtcm1[p]    ? TcmTgtDtcm1    : TcmTgtDtcm0;
      end
    end
  end

  idscp_tmr_reg #(
      .Width   (RspStateW),
      .ResetVal('0)
  ) u_rsp_state (
      .clk_i     (clk_i),
      .rst_tmr_ni(rst_tmr_ni),
      .en_i      (1'b1),
      .d_i       ({rsp_valid_d, rsp_tgt_d}),
      .inj_i     ('0),
      .q_o       (rsp_state_q),
      .mismatch_o(mm[MmRsp])
  );

  assign {rsp_valid_q, rsp_tgt_q} = rsp_state_q;

  for (genvar p = 0; p < TcmNumPorts; p++) begin : gen_port_rsp
    always_comb begin
      port_rsp[p] = '0;
      unique case (rsp_tgt_q[p])
        TcmTgtNone: begin
          port_rsp[p].err = 1'b1;
        end
        TcmTgtItcm: begin
          port_rsp[p].rdata  = itcm_rsp_rdata;
          port_rsp[p].poison = itcm_rsp_poison;
        end
        TcmTgtDtcm0: begin
          port_rsp[p].rdata  = {32'h0, dtcm_rsp_rdata[0]};
          port_rsp[p].poison = dtcm_rsp_poison[0];
        end
        TcmTgtDtcm1: begin
          port_rsp[p].rdata  = {dtcm_rsp_rdata[1], 32'h0};
          port_rsp[p].poison = dtcm_rsp_poison[1];
        end
        TcmTgtDtcmPair: begin
          port_rsp[p].rdata  = {dtcm_rsp_rdata[1], dtcm_rsp_rdata[0]};
          port_rsp[p].poison = dtcm_rsp_poison[0] || dtcm_rsp_poison[1];
        end
        default: begin
          port_rsp[p].err = 1'b1;
        end
      endcase
    end
  end

  assign port_rsp_valid = rsp_valid_q;

  // ------------------------------------------------------------------------------------------
  // Firewall events, registered (cycle 1)
  // ------------------------------------------------------------------------------------------
  localparam int unsigned FwPort[2] = '{TcmPortCmpD, TcmPortCmpIf};
  localparam int unsigned FwErr[2] = '{TcmErrFwCmpD, TcmErrFwCmpIf};

  // An event is raised once per accepted violation: a blocked request that waits (during the
  // zero fill) or is withdrawn raises none.
  for (genvar f = 0; f < 2; f++) begin : gen_fw_event
    localparam int unsigned P = FwPort[f];
    logic             fw_accept;
    logic             fw_valid_q;
    idscp_err_event_t fw_event_q;

    assign fw_accept = port_fw[P] && port_accept[P];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        fw_valid_q <= 1'b0;
      end else begin
        fw_valid_q <= fw_accept;
      end
    end

    always_ff @(posedge clk_i) begin
      if (fw_accept) begin
        fw_event_q.valid     <= 1'b1;
        fw_event_q.src       <= ErrSrcFirewall;
        fw_event_q.sev       <= SevUncorrectable;
        fw_event_q.addr      <= PhysAddrW'(port_req[P].addr);
        fw_event_q.syndrome  <= '0;
        fw_event_q.requester <= port_req[P].src;
      end
    end

    always_comb begin
      err_o[FwErr[f]]       = fw_event_q;
      err_o[FwErr[f]].valid = fw_valid_q;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Voter disagreements of the triplicated state (the response state here, each bank's
  // pipeline control and sweep state, and the two registers below), one bit per register in
  // mm. A register whose copies disagree in a cycle and agreed in the cycle before is a new
  // disagreement; the new bits are registered with the vector (u_mm_edge), and in
  // the next cycle (cycle 1) a cycle with new disagreements is one ErrSrcTcmVoter event whose
  // syndrome is their number. A register that keeps disagreeing masks only its own later
  // upsets. The event has an output of its own, so it never competes with another event.
  // ------------------------------------------------------------------------------------------
  logic [NumMm-1:0] mm_new_q;
  logic [      7:0] mm_new_count;

  idscp_tmr_mm_edge #(
      .NumMm (NumMm),
      .CountW(8)
  ) u_mm_edge (
      .clk_i      (clk_i),
      .rst_tmr_ni (rst_tmr_ni),
      .mm_i       (mm),
      .new_o      (mm_new_q),
      .new_count_o(mm_new_count),
      .mismatch_o ({mm[MmNew], mm[MmVec]})
  );

  always_comb begin : p_voter_event
    err_o[TcmErrVoter]          = ErrEventNone;
    err_o[TcmErrVoter].valid    = |mm_new_q;
    err_o[TcmErrVoter].src      = ErrSrcTcmVoter;
    err_o[TcmErrVoter].sev      = SevCorrectable;
    err_o[TcmErrVoter].syndrome = mm_new_count;
  end

  // ------------------------------------------------------------------------------------------
  // DTCM write snoop, registered (cycle 1): every write or AMO accepted by a DTCM bank from a
  // port other than cmp_d (ctrl_d and sub; the fetch ports cannot reach the DTCM). The
  // scrubber's write-backs and the banks' pending writes are not requests and are not
  // reported. Each bank can accept one request per cycle, so one entry per bank suffices.
  // ------------------------------------------------------------------------------------------
  localparam logic [TcmNumPorts-1:0] PortSnoop = (TcmNumPorts'(1) << TcmPortCtrlD) |
                                                 (TcmNumPorts'(1) << TcmPortSub);

  for (genvar b = 0; b < NumDtcmBanks; b++) begin : gen_snoop
    logic [TcmNumPorts-1:0] snoop_hit;
    logic                   snoop_valid_q;
    logic [           31:2] snoop_addr_q;
    logic [           31:2] snoop_addr;

    for (genvar p = 0; p < TcmNumPorts; p++) begin : gen_port
      assign snoop_hit[p] = PortSnoop[p] && dtcm_port_gnt[b][p] &&
                            (port_req[p].we || (port_req[p].amo != AmoNone));
    end

    always_comb begin
      snoop_addr = '0;
      for (int unsigned p = 0; p < TcmNumPorts; p++) begin
        snoop_addr |= port_req[p].addr[31:2] & {30{snoop_hit[p]}};
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        snoop_valid_q <= 1'b0;
      end else begin
        snoop_valid_q <= |snoop_hit;
      end
    end

    always_ff @(posedge clk_i) begin
      if (|snoop_hit) begin
        snoop_addr_q <= snoop_addr;
      end
    end

    assign wr_snoop_o[b].valid = snoop_valid_q;
    assign wr_snoop_o[b].addr  = snoop_addr_q;

    `IDSCP_ASSERT_EXPR(snoop_one_port_a, $onehot0(snoop_hit))
    `IDSCP_ASSERT_KNOWN(snoop_valid_known_a, wr_snoop_o[b].valid)
    `IDSCP_ASSERT_KNOWN_IF(snoop_addr_known_a, wr_snoop_o[b].addr, wr_snoop_o[b].valid)
  end

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
  for (genvar p = 0; p < TcmNumPorts; p++) begin : gen_port_assert
    `IDSCP_ASSERT_EXPR(
        one_target_a, $onehot0(
        {port_bad[p], port_to_itcm[p], port_to_dtcm0[p], port_to_dtcm1[p], port_to_pair[p]}))
    `IDSCP_ASSERT_EXPR(valid_has_target_a,
                       !port_req_valid[p] ||
                       (port_bad[p] || port_to_itcm[p] || port_to_dtcm0[p] || port_to_dtcm1[p] ||
                        port_to_pair[p]))
    `IDSCP_ASSERT_EXPR(pair_only_cmp_d_a, PortPair[p] || !port_to_pair[p])
    `IDSCP_ASSERT_EXPR(ready_needs_valid_a, !port_req_ready[p] || port_req_valid[p])
    `IDSCP_ASSERT_EXPR(bad_taken_at_once_a, !port_bad[p] || !init_done_o || port_req_ready[p])
    // Nothing is accepted before the zero fill of the memory it reaches (both for an error).
    `IDSCP_ASSERT_EXPR(no_itcm_accept_before_init_a,
                       !(port_accept[p] && port_to_itcm[p]) || itcm_init_done)
    `IDSCP_ASSERT_EXPR(no_dtcm_accept_before_init_a,
                       !(port_accept[p] &&
                         (port_to_dtcm0[p] || port_to_dtcm1[p] || port_to_pair[p])) ||
                       dtcm_init_done)
    `IDSCP_ASSERT_EXPR(no_err_accept_before_init_a, !(port_accept[p] && port_bad[p]) || init_done_o)
    `IDSCP_ASSERT(rsp_after_accept_a, port_accept[p] |=> port_rsp_valid[p])
    `IDSCP_ASSERT(rsp_only_after_accept_a, port_rsp_valid[p] |-> $past(port_accept[p]))
    `IDSCP_ASSERT_KNOWN(req_ready_known_a, port_req_ready[p])
    `IDSCP_ASSERT_KNOWN(rsp_valid_known_a, port_rsp_valid[p])
    `IDSCP_ASSERT_KNOWN_IF(rsp_err_known_a, port_rsp[p].err, port_rsp_valid[p])
  end

  // A bank answers exactly the port it granted in the previous cycle.
  logic [NumDtcmBanks:0] bank_rsp_expected;  // index 0 ITCM, 1 + b DTCM bank b

  always_comb begin
    bank_rsp_expected = '0;
    for (int unsigned p = 0; p < TcmNumPorts; p++) begin
      bank_rsp_expected[0] |= rsp_valid_q[p] && (rsp_tgt_q[p] == TcmTgtItcm);
      bank_rsp_expected[1] |= rsp_valid_q[p] &&
                              ((rsp_tgt_q[p] == TcmTgtDtcm0) || (rsp_tgt_q[p] == TcmTgtDtcmPair));
      bank_rsp_expected[2] |= rsp_valid_q[p] &&
                              ((rsp_tgt_q[p] == TcmTgtDtcm1) || (rsp_tgt_q[p] == TcmTgtDtcmPair));
    end
  end

  `IDSCP_ASSERT_EXPR(bank_rsp_matches_a, bank_rsp_expected == {dtcm_rsp_valid, itcm_rsp_valid})
  // Only a block access is granted by both DTCM banks, and it always by both or by neither.
  logic [TcmNumPorts-1:0] dtcm_gnt_both;
  assign dtcm_gnt_both = dtcm_port_gnt[0] & dtcm_port_gnt[1];
  `IDSCP_ASSERT_EXPR(dtcm_gnt_disjoint_a, (dtcm_gnt_both & ~port_to_pair) == '0)
  logic pair_gnt_same;  // both banks' grants of the compute data port equal the pair grant
  assign pair_gnt_same = (dtcm_port_gnt[0][TcmPortCmpD] == pair_gnt) &&
                         (dtcm_port_gnt[1][TcmPortCmpD] == pair_gnt);
  `IDSCP_ASSERT_EXPR(pair_gnt_both_a, !pair_valid || pair_gnt_same)
  `IDSCP_ASSERT_EXPR(pair_gnt_valid_a, !pair_gnt || pair_valid)
  `IDSCP_ASSERT_EXPR(gnt_disjoint_a, (itcm_port_gnt & (dtcm_port_gnt[0] | dtcm_port_gnt[1])) == '0)
  // The firewall: no compute-port write ever reaches the ITCM, no compute port a DTCM bank
  // inside the private window.
  `IDSCP_ASSERT_EXPR(
      fw_itcm_write_a,
      !(itcm_port_gnt[TcmPortCmpD] && (cmp_d_req_i.we || (cmp_d_req_i.amo != AmoNone))))
  `IDSCP_ASSERT_EXPR(fw_itcm_write_if_a, !(itcm_port_gnt[TcmPortCmpIf] && cmp_if_req_i.we))
  logic cmp_d_in_private;  // for the assertion below
  logic cmp_d_dtcm_gnt;
  assign cmp_d_in_private = in_ctrl_private_window(cmp_d_req_i.addr, DtcmBytes);
  assign cmp_d_dtcm_gnt   = dtcm_port_gnt[0][TcmPortCmpD] || dtcm_port_gnt[1][TcmPortCmpD];
  `IDSCP_ASSERT_EXPR(fw_private_a, !(cmp_d_dtcm_gnt && cmp_d_in_private))
  `IDSCP_ASSERT_EXPR(fw_event_is_bad_a, (port_fw & ~port_bad) == '0)
  `IDSCP_ASSERT_KNOWN(fw_event_cmp_d_known_a, err_o[TcmErrFwCmpD].valid)
  `IDSCP_ASSERT_KNOWN(fw_event_cmp_if_known_a, err_o[TcmErrFwCmpIf].valid)
  `IDSCP_ASSERT_KNOWN(voter_event_known_a, err_o[TcmErrVoter].valid)
  `IDSCP_ASSERT_KNOWN(init_done_known_a, init_done_o)
  `IDSCP_ASSERT_KNOWN(inj_done_known_a, inj_done_o)
  `IDSCP_ASSERT(init_done_stays_a, init_done_o |=> init_done_o)
  `IDSCP_ASSERT_EXPR(dtcm_banks_done_together_a, dtcm_bank_init_done[0] == dtcm_bank_init_done[1])

  logic unused_assert_only;  // used by the assertions only
  assign unused_assert_only = ^{
    dtcm_rsp_valid, itcm_rsp_valid, bank_rsp_expected, cmp_d_in_private, cmp_d_dtcm_gnt,
    dtcm_gnt_both
  };

endmodule
