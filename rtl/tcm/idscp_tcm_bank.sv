// One SECDED-protected TCM bank: arbiter, scrubber, RAM, read-modify-write and forwarding.
//
// Cycle 0 (ac_): the granted request (idscp_tcm_arb) is muxed onto the RAM; a full-word write
// lands now, its code word muxed from per-requester encoders. Cycle 1 (rd_): the RAM word is
// corrected and the response leaves; a partial write or AMO merges the corrected word into the
// pending-write register, and so does a read or scrubber read of a corrected single error (the
// write-back). Over an uncorrectable word a control-core or AXI4-subordinate partial write
// repairs it; other read-modify-writes are dropped with poison. Cycle 2 (wr_): the pending word
// is encoded and written; the bank grants nobody then. A read in cycle 1 of the word written in
// cycle 2 is forwarded the pending data; a full-word write accepted in cycle 1 drops the pending
// write. ECC events leave in cycle 2 on err_o, an upset of the pending write in cycle 4 (one
// cycle after the result of the access behind it). The scrubber (idscp_tcm_scrub) reads the
// word of the sweep counter at the programmed interval. Held request state is a code word or
// carries parity, the pending word is duplicated, control flops are triplicated: an upset there
// is reported (syndrome TcmSynHeldState), never written with fresh check bits. inj_i inverts
// code word bits of the next write. After reset the sweep engine zero-fills every word (Depth
// cycles). DataW 64: SECDED (72,64), ITCM; 32: (39,32), DTCM, with AMOs. PairEn: the compute
// request may be an 8-byte block access granted in both DTCM banks at once (idscp_tcm_arb).
module idscp_tcm_bank
  import idscp_pkg::*;
#(
    parameter int unsigned DataW = 32,
    parameter int unsigned Depth = 1024,
    parameter int unsigned NumHigh = 2,
    parameter int unsigned NumCmp = 1,
    parameter bit AmoEn = 1'b1,
    parameter bit PairEn = 1'b0,  // the compute request may be a two-bank block access
    parameter idscp_err_src_e ErrSrc = ErrSrcDtcm,
    parameter logic [31:0] AddrBase = DtcmBase,  // byte address of word 0; word stride 8
    localparam int unsigned NumReq = NumHigh + NumCmp + 1,
    localparam int unsigned IdxW = $clog2(Depth),
    localparam int unsigned BeW = DataW / 8
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [2:0] rst_tmr_ni,  // one reset per copy of the triplicated registers
    // Configuration
    input logic [7:0] starve_limit_i,
    input logic scrub_en_i,  // background scrubber on
    input logic [15:0] scrub_interval_i,  // cycles between two scrubber reads
    // Error injection into the next write (error management unit)
    input idscp_err_inj_t inj_i,
    output logic inj_done_o,  // registered pulse: the injection was written
    // Requests decoded to this bank: fixed group, compute group; the last slot (the scrubber)
    // is driven inside the bank and its inputs are not used
    input logic [NumReq-1:0] req_valid_i,
    input logic [NumReq-1:0][IdxW-1:0] req_idx_i,  // word index in the bank
    input logic [NumReq-1:0] req_we_i,
    input logic [NumReq-1:0][BeW-1:0] req_be_i,  // bytes of the bank word
    input logic [NumReq-1:0][DataW-1:0] req_wdata_i,  // write data or AMO operand
    input idscp_amo_e [NumReq-1:0] req_amo_i,
    input idscp_src_t [NumReq-1:0] req_src_i,
    output logic [NumReq-1:0] gnt_o,  // combinational: accepted this cycle
    // 8-byte block access of the compute port (PairEn; see idscp_tcm_arb)
    input logic pair_i,  // the compute request is a block access
    input logic pair_hold_i,  // registers: hold the fixed group back for it
    input logic pair_gnt_i,  // it is granted in both DTCM banks
    output logic busy_o,  // registers: the background write port takes the RAM
    output logic cmp_first_o,  // register: the compute requester holds, no holder turn owed
    output logic scrub_rsv_o,  // registers: the scrubber holds the reservation and requests
    output logic fixed_req_o,  // a fixed request takes part in the arbitration
    // Reservations of other banks (see idscp_tcm_arb)
    input logic [NumCmp-1:0] ext_hold_i,  // registers: a compute holder elsewhere may need it
    output logic cmp_rsv_o,  // register: a compute requester holds this bank's reservation
    // Response to the request granted in the previous cycle
    output logic rsp_valid_o,
    output logic [DataW-1:0] rsp_rdata_o,  // corrected word; zero for writes
    output logic rsp_poison_o,  // uncorrectable word, nothing written (not for a repair)
    // ECC event, registered
    output idscp_err_event_t err_o,
    // Zero fill after reset
    output logic init_done_o,  // registered: every word written, requests may be granted
    // Voter disagreement of the triplicated registers (pipeline control, sweep state)
    output logic [idscp_tcm_pkg::TcmBankMmW-1:0] mismatch_o,  // combinational from the copies
    // Voter disagreement of the injection, read-source and event-valid registers
    output logic sup_mismatch_o
);

  `include "idscp_assert.svh"

  localparam int unsigned CodeW = (DataW == 64) ? 72 : 39;
  localparam int unsigned SynW = (DataW == 64) ? 8 : 7;
  localparam int unsigned SrcW = $bits(idscp_src_t);
  localparam int unsigned AmoW = $bits(idscp_amo_e);
  localparam int unsigned ScrubIdx = NumReq - 1;
  localparam int unsigned BitIdxW = 7;  // width of the injection bit indices
  // Check bits inverted in a pending word whose two copies disagree: two bits, so that the
  // word reads back as uncorrectable.
  localparam logic [CodeW-1:0] HeldBadMask = {2'b11, {(CodeW - 2) {1'b0}}};
  localparam idscp_src_t ScrubSrc = '{kind: SrcScrub, hart: '0};

  `IDSCP_PARAM_CHECK(gen_data_w_check, (DataW == 32) || (DataW == 64),
                     "idscp_tcm_bank: DataW must be 32 or 64")
  `IDSCP_PARAM_CHECK(gen_depth_check, (Depth >= 64) && ((Depth & (Depth - 1)) == 0),
                     "idscp_tcm_bank: Depth must be a power of two, at least 64")
  `IDSCP_PARAM_CHECK(gen_amo_check, !AmoEn || (DataW == 32),
                     "idscp_tcm_bank: AMOs are 32-bit, AmoEn needs DataW = 32")

  // ------------------------------------------------------------------------------------------
  // Control registers of the pipeline, triplicated (idscp_tmr_reg): an upset in a valid or kind
  // flop would otherwise answer the wrong port or write a stale word with fresh check bits.
  // ------------------------------------------------------------------------------------------
  localparam int unsigned CtlW = 7;

  logic            rd_valid_q;
  logic            rd_needs_data_q;  // read, partial write or AMO: the RAM word was read
  logic            rd_ret_data_q;  // read or AMO: the response carries the word
  logic            rd_rmw_q;  // partial write or AMO: a pending write follows
  logic            rd_is_amo_q;
  logic            rd_scrub_q;  // scrubber read: no response
  logic            wr_valid_q;
  logic            rd_valid_d;
  logic            rd_needs_data_d;
  logic            rd_ret_data_d;
  logic            rd_rmw_d;
  logic            rd_is_amo_d;
  logic            rd_scrub_d;
  logic            wr_valid_d;
  logic [CtlW-1:0] ctl_q;
  logic [     3:0] sup_mm;

  idscp_tmr_reg #(
      .Width(CtlW)
  ) u_ctl (
      .clk_i(clk_i),
      .rst_tmr_ni(rst_tmr_ni),
      .en_i(1'b1),
      .d_i({
        rd_valid_d, rd_needs_data_d, rd_ret_data_d, rd_rmw_d, rd_is_amo_d, rd_scrub_d, wr_valid_d
      }),
      .inj_i('0),
      .q_o(ctl_q),
      .mismatch_o(mismatch_o[0])
  );

  assign {rd_valid_q, rd_needs_data_q, rd_ret_data_q, rd_rmw_q, rd_is_amo_q, rd_scrub_q,
          wr_valid_q} = ctl_q;

  // ------------------------------------------------------------------------------------------
  // Cycle 0: scrubber slot, arbitration and request mux
  // ------------------------------------------------------------------------------------------
  logic       [   IdxW-1:0]            wr_idx_q;
  logic       [  DataW-1:0]            wr_data_q;

  logic       [ NumReq-1:0]            gnt;
  logic       [NumHigh-1:0]            fixed_first;  // the fixed group's choice (mux select)
  logic                                fixed_side;  // it is the request taken, if any is
  logic                                bg_we;
  logic                                ac_valid;
  logic       [   IdxW-1:0]            ac_idx;
  logic                                ac_we;
  logic       [    BeW-1:0]            ac_be;
  logic       [   AmoW-1:0]            ac_amo_bits;
  logic       [   SrcW-1:0]            ac_src_bits;
  logic                                ac_idx_par;
  logic                                ac_ctl_par;
  logic                                ac_is_amo;
  logic                                ac_full_wr;
  logic                                ac_rmw;
  logic                                ac_ret_data;
  logic                                ac_scrub;

  logic                                init_we;
  logic                                init_done;
  logic       [   IdxW-1:0]            sweep_idx;
  logic                                scrub_req;
  logic                                scrub_urgent;

  // The request slots as the bank sees them: the last one is the scrubber's read of the word
  // under the sweep counter.
  logic       [ NumReq-1:0]            slot_valid;
  logic       [ NumReq-1:0][ IdxW-1:0] slot_idx;
  logic       [ NumReq-1:0]            slot_we;
  logic       [ NumReq-1:0][  BeW-1:0] slot_be;
  logic       [ NumReq-1:0][DataW-1:0] slot_wdata;
  idscp_amo_e [ NumReq-1:0]            slot_amo;
  idscp_src_t [ NumReq-1:0]            slot_src;

  always_comb begin
    slot_valid           = req_valid_i;
    slot_idx             = req_idx_i;
    slot_we              = req_we_i;
    slot_be              = req_be_i;
    slot_wdata           = req_wdata_i;
    slot_amo             = req_amo_i;
    slot_src             = req_src_i;
    slot_valid[ScrubIdx] = scrub_req;
    slot_idx[ScrubIdx]   = sweep_idx;
    slot_we[ScrubIdx]    = 1'b0;
    slot_be[ScrubIdx]    = '0;
    slot_wdata[ScrubIdx] = '0;
    slot_amo[ScrubIdx]   = AmoNone;
    slot_src[ScrubIdx]   = ScrubSrc;
  end

  // Fixed requests that would make the bank busy two cycles later (a partial write or an AMO:
  // its pending write); the arbiter holds them back while a compute requester holds the
  // bank's reservation. The same decode as ac_rmw, from the request fields.
  logic [NumHigh-1:0] high_rmw;

  for (genvar i = 0; i < NumHigh; i++) begin : gen_high_rmw
    assign high_rmw[i] = (AmoEn && (req_amo_i[i] != AmoNone)) ||
                         (req_we_i[i] && (req_be_i[i] != '1));
  end

  logic unused_scrub_slot_in;
  assign unused_scrub_slot_in = ^{
    req_valid_i[ScrubIdx],
    req_idx_i[ScrubIdx],
    req_we_i[ScrubIdx],
    req_be_i[ScrubIdx],
    req_wdata_i[ScrubIdx],
    req_amo_i[ScrubIdx],
    req_src_i[ScrubIdx]
  };

  idscp_tcm_arb #(
      .NumHigh(NumHigh),
      .NumCmp (NumCmp),
      .PairEn (PairEn)
  ) u_arb (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .starve_limit_i(starve_limit_i),
      .busy_i        (bg_we),
      .scrub_urgent_i(scrub_urgent),
      .req_i         (slot_valid),
      .rmw_i         (high_rmw),
      .gnt_o         (gnt),
      .pair_i        (pair_i),
      .pair_hold_i   (pair_hold_i),
      .pair_gnt_i    (pair_gnt_i),
      .cmp_first_o   (cmp_first_o),
      .scrub_rsv_o   (scrub_rsv_o),
      .fixed_req_o   (fixed_req_o),
      .ext_hold_i    (ext_hold_i),
      .cmp_rsv_o     (cmp_rsv_o),
      .fixed_first_o (fixed_first),
      .fixed_side_o  (fixed_side)
  );

  assign busy_o = bg_we;

  assign gnt_o    = gnt;
  assign ac_valid = |gnt;
  assign ac_scrub = gnt[ScrubIdx];

  // Parity of the held request state, per slot in parallel with arbitration: the word index,
  // and the byte enables a write keeps (zero for a read) with the AMO operation.
  logic [NumReq-1:0] slot_idx_par;
  logic [NumReq-1:0] slot_ctl_par;

  for (genvar i = 0; i < NumReq; i++) begin : gen_slot_par
    assign slot_idx_par[i] = ^slot_idx[i];
    assign slot_ctl_par[i] = ^{slot_be[i] &{BeW{slot_we[i]}}, slot_amo[i]};
  end

  // One-hot AND-OR mux of the granted request. Its select is the grant for the compute and
  // scrubber slots and, for the fixed slots, the fixed group's choice ANDed with fixed_side,
  // which equal the fixed grants whenever a request is granted but leave out the busy term:
  // the fixed grants (and the readies built on them) stay off this select's fan-out. Every
  // use of the muxed request is qualified by ac_valid.
  logic [NumReq-1:0] mux_sel;

  assign mux_sel = {gnt[NumReq-1:NumHigh], fixed_first & {NumHigh{fixed_side}}};

  always_comb begin
    ac_idx      = '0;
    ac_we       = 1'b0;
    ac_be       = '0;
    ac_amo_bits = '0;
    ac_src_bits = '0;
    ac_idx_par  = 1'b0;
    ac_ctl_par  = 1'b0;
    for (int unsigned i = 0; i < NumReq; i++) begin
      ac_idx |= slot_idx[i] & {IdxW{mux_sel[i]}};
      ac_we |= slot_we[i] & mux_sel[i];
      ac_be |= slot_be[i] & {BeW{mux_sel[i]}};
      ac_amo_bits |= slot_amo[i] & {AmoW{mux_sel[i]}};
      ac_src_bits |= slot_src[i] & {SrcW{mux_sel[i]}};
      ac_idx_par |= slot_idx_par[i] & mux_sel[i];
      ac_ctl_par |= slot_ctl_par[i] & mux_sel[i];
    end
  end

  // Kind of access: full-word write now, read-modify-write over two more cycles, or a read.
  assign ac_is_amo   = AmoEn && (idscp_amo_e'(ac_amo_bits) != AmoNone);
  assign ac_full_wr  = ac_valid && ac_we && !ac_is_amo && (ac_be == '1);
  assign ac_rmw      = ac_valid && (ac_is_amo || (ac_we && (ac_be != '1)));
  assign ac_ret_data = ac_valid && (ac_is_amo || !ac_we);

  // ------------------------------------------------------------------------------------------
  // Background write port: the zero fill after reset, or the pending write (read-modify-write,
  // repair, or the write-back of a corrected read). Its sources are registers and never
  // coincide (the fill ends before the first grant), so the index and data muxes below sit off
  // the request path.
  // ------------------------------------------------------------------------------------------
  logic [ IdxW-1:0] bg_idx;
  logic [DataW-1:0] bg_data;

  idscp_tcm_sweep #(
      .Depth(Depth)
  ) u_sweep (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .rst_tmr_ni (rst_tmr_ni),
      .init_we_o  (init_we),
      .init_done_o(init_done),
      .step_i     (ac_scrub),
      .idx_o      (sweep_idx),
      .mismatch_o (mismatch_o[1])
  );

  idscp_tcm_scrub #(
      .MaxWait(idscp_tcm_pkg::TcmScrubMaxWait)
  ) u_scrub (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .scrub_en_i (scrub_en_i),
      .interval_i (scrub_interval_i),
      .init_done_i(init_done),
      .req_o      (scrub_req),
      .urgent_o   (scrub_urgent),
      .gnt_i      (ac_scrub)
  );

  assign bg_we       = init_we || wr_valid_q;
  assign bg_idx      = init_we ? sweep_idx : wr_idx_q;
  assign bg_data     = init_we ? '0 : wr_data_q;  // zero encodes to the all-zero code word
  assign init_done_o = init_done;

  // ------------------------------------------------------------------------------------------
  // SECDED encoders. Every requester's write data is encoded in parallel with arbitration, so a
  // full-word write reaches the RAM through the grant-selected AND-OR mux of code words only;
  // the background word (zero fill or pending write, both registers) has its own encoder.
  // ------------------------------------------------------------------------------------------
  logic [NumReq-1:0][CodeW-1:0] req_code;
  logic [ CodeW-1:0]            ac_code;
  logic [ CodeW-1:0]            bg_code;

  for (genvar i = 0; i < NumReq; i++) begin : gen_req_enc
    if (DataW == 64) begin : gen_72_64
      idscp_secded_72_64_enc u_enc (
          .data_i(slot_wdata[i]),
          .code_o(req_code[i])
      );
    end else begin : gen_39_32
      idscp_secded_39_32_enc u_enc (
          .data_i(slot_wdata[i]),
          .code_o(req_code[i])
      );
    end
  end

  if (DataW == 64) begin : gen_bg_enc_72_64
    idscp_secded_72_64_enc u_bg_enc (
        .data_i(bg_data),
        .code_o(bg_code)
    );
  end else begin : gen_bg_enc_39_32
    idscp_secded_39_32_enc u_bg_enc (
        .data_i(bg_data),
        .code_o(bg_code)
    );
  end

  always_comb begin
    ac_code = '0;
    for (int unsigned i = 0; i < NumReq; i++) begin
      ac_code |= req_code[i] & {CodeW{mux_sel[i]}};
    end
  end

  // ------------------------------------------------------------------------------------------
  // Error injection: while armed (after the zero fill), the next RAM write stores its code word
  // with the selected bits inverted. The mask and the arm flag are registers; the arm drops in
  // the cycle after the injected write and stays down until inj_i.arm has been seen low, so
  // one arming injects one word.
  // ------------------------------------------------------------------------------------------
  logic             inj_arm_q;
  logic             inj_spent_q;
  logic             inj_spent_d;
  logic             inj_fire;
  logic             inj_done_q;
  logic [CodeW-1:0] inj_mask_q;
  logic [CodeW-1:0] inj_mask_d;
  logic [CodeW-1:0] inj_mask;
  logic             wr_write;  // the pending write reaches the RAM in this cycle

  always_comb begin
    inj_mask_d = '0;
    for (int unsigned k = 0; k < CodeW; k++) begin
      inj_mask_d[k] = (inj_i.bit_a == BitIdxW'(k)) || (inj_i.double_err &&
                                                      (inj_i.bit_b == BitIdxW'(k)));
    end
  end

  assign inj_mask = inj_mask_q & {CodeW{inj_arm_q}};
  assign inj_fire = inj_arm_q && (ac_full_wr || wr_write);
  assign inj_spent_d = inj_fire || (inj_spent_q && inj_i.arm);

  // The arm, spent and done flags and the mask are triplicated and the mask is reset: an
  // upset of one copy neither corrupts a write nor injects, and is reported.
  idscp_tmr_reg #(
      .Width(3)
  ) u_inj_ctl_q (
      .clk_i     (clk_i),
      .rst_tmr_ni(rst_tmr_ni),
      .en_i      (1'b1),
      .d_i       ({inj_i.arm && init_done && !inj_spent_d, inj_spent_d, inj_fire}),
      .inj_i     ('0),
      .q_o       ({inj_arm_q, inj_spent_q, inj_done_q}),
      .mismatch_o(sup_mm[0])
  );

  idscp_tmr_reg #(
      .Width(CodeW)
  ) u_inj_mask_q (
      .clk_i     (clk_i),
      .rst_tmr_ni(rst_tmr_ni),
      .en_i      (inj_i.arm),
      .d_i       (inj_mask_d),
      .inj_i     ('0),
      .q_o       (inj_mask_q),
      .mismatch_o(sup_mm[1])
  );

  assign inj_done_o = inj_done_q;

  // ------------------------------------------------------------------------------------------
  // RAM: the background write has the port to itself (the arbiter grants nobody then). The
  // request (ac_idx, ac_code) passes one 2:1 mux whose select, bg_we, comes from registers. A
  // pending word whose copies disagree is written with two check bits inverted; one whose index
  // fails its parity is not written (wr_write low).
  // ------------------------------------------------------------------------------------------
  logic             ram_req;
  logic             ram_we;
  logic [ IdxW-1:0] ram_addr;
  logic [CodeW-1:0] ram_wdata;
  logic [CodeW-1:0] ram_rdata;
  logic [CodeW-1:0] bg_code_out;
  logic             wr_data_bad;  // the two copies of the pending word disagree
  logic             wr_idx_bad;  // the pending word index fails its parity

  assign bg_code_out = bg_code ^ (HeldBadMask & {CodeW{wr_data_bad && !init_we}});
  assign ram_req     = ac_valid || bg_we;
  assign ram_we      = init_we || wr_write || ac_full_wr;
  assign ram_addr    = bg_we ? bg_idx : ac_idx;
  assign ram_wdata   = (bg_we ? bg_code_out : ac_code) ^ inj_mask;

  idscp_ram_1p #(
      .Width(CodeW),
      .Depth(Depth)
  ) u_ram (
      .clk_i  (clk_i),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  // ------------------------------------------------------------------------------------------
  // SECDED decoders (cycle 1): the RAM word, and the held write data of the request, which is
  // kept as its code word so that an upset in it is seen before it is merged.
  // ------------------------------------------------------------------------------------------
  logic [CodeW-1:0] rd_wcode_q;
  logic [DataW-1:0] dec_data;
  logic [ SynW-1:0] dec_syndrome;
  logic             dec_single;
  logic             dec_double;
  logic [DataW-1:0] wc_data;
  logic [ SynW-1:0] wc_syndrome;
  logic             wc_single;
  logic             wc_double;

  if (DataW == 64) begin : gen_secded_72_64
    idscp_secded_72_64_dec u_dec (
        .code_i      (ram_rdata),
        .data_o      (dec_data),
        .syndrome_o  (dec_syndrome),
        .err_single_o(dec_single),
        .err_double_o(dec_double)
    );
    idscp_secded_72_64_dec u_wc_dec (
        .code_i      (rd_wcode_q),
        .data_o      (wc_data),
        .syndrome_o  (wc_syndrome),
        .err_single_o(wc_single),
        .err_double_o(wc_double)
    );
  end else begin : gen_secded_39_32
    idscp_secded_39_32_dec u_dec (
        .code_i      (ram_rdata),
        .data_o      (dec_data),
        .syndrome_o  (dec_syndrome),
        .err_single_o(dec_single),
        .err_double_o(dec_double)
    );
    idscp_secded_39_32_dec u_wc_dec (
        .code_i      (rd_wcode_q),
        .data_o      (wc_data),
        .syndrome_o  (wc_syndrome),
        .err_single_o(wc_single),
        .err_double_o(wc_double)
    );
  end

  // The merge takes the held data bits as they are: a word whose code fails is not written.
  logic unused_wc;
  assign unused_wc = ^{wc_data, wc_syndrome};

  // ------------------------------------------------------------------------------------------
  // Cycle 1 registers
  // ------------------------------------------------------------------------------------------
  logic       [ IdxW-1:0] rd_idx_q;
  logic       [  BeW-1:0] rd_be_q;  // bytes written (zero for reads)
  logic       [ AmoW-1:0] rd_amo_q;
  logic                   rd_idx_par_q;
  logic                   rd_ctl_par_q;
  idscp_src_t             rd_src_q;
  logic       [DataW-1:0] rd_wdata;

  assign rd_valid_d      = ac_valid;
  assign rd_needs_data_d = ac_ret_data || ac_rmw;
  assign rd_ret_data_d   = ac_ret_data && !ac_scrub;
  assign rd_rmw_d        = ac_rmw;
  assign rd_is_amo_d     = ac_valid && ac_is_amo;
  assign rd_scrub_d      = ac_scrub;

  always_ff @(posedge clk_i) begin
    if (ac_valid) begin
      rd_idx_q     <= ac_idx;
      rd_be_q      <= ac_be & {BeW{ac_we}};
      rd_wcode_q   <= ac_code;
      rd_amo_q     <= ac_amo_bits;
      rd_idx_par_q <= ac_idx_par;
      rd_ctl_par_q <= ac_ctl_par;
    end
  end

  // The requester of the access read in cycle 1 decides the repair allowance and names the
  // requester of an error record: triplicated.
  idscp_tmr_reg #(
      .Width(SrcW)
  ) u_rd_src_q (
      .clk_i     (clk_i),
      .rst_tmr_ni(rst_tmr_ni),
      .en_i      (ac_valid),
      .d_i       (ac_src_bits),
      .inj_i     ('0),
      .q_o       (rd_src_q),
      .mismatch_o(sup_mm[2])
  );

  assign rd_wdata = rd_wcode_q[DataW-1:0];

  // ------------------------------------------------------------------------------------------
  // Cycle 1: correction, forwarding, response, merge
  // ------------------------------------------------------------------------------------------
  logic             rd_fwd;
  logic [DataW-1:0] rd_data;
  logic             rd_corr;
  logic             rd_uncorr;
  logic             rd_held_bad;
  logic             rd_fwd_bad;
  logic             rd_bad;
  logic             rd_wb;
  logic [DataW-1:0] rd_merged;
  logic [DataW-1:0] rd_new;
  logic             rd_superseded;
  logic             rd_repair_ok;
  logic             rd_repair;

  // The pending write lands in this cycle, after this word was read: take its data instead.
  assign rd_fwd = wr_valid_q && (wr_idx_q == rd_idx_q);
  assign rd_data = rd_fwd ? wr_data_q : dec_data;
  assign rd_corr = rd_needs_data_q && !rd_fwd && dec_single;
  assign rd_uncorr = rd_needs_data_q && !rd_fwd && dec_double;

  // Held state of this access that failed its check: the index or the kept byte enables and
  // operation (parity), the write data of a merge (its code word), or a forwarded pending word
  // that is itself bad. The access then writes nothing and answers poison.
  assign rd_held_bad = (^rd_idx_q != rd_idx_par_q) || (^{rd_be_q, rd_amo_q} != rd_ctl_par_q) ||
                       (rd_rmw_q && (wc_single || wc_double));
  assign rd_fwd_bad = rd_fwd && (wr_data_bad || wr_idx_bad);
  assign rd_bad = rd_needs_data_q && (rd_held_bad || rd_fwd_bad);

  // Repair of an uncorrectable word: a partial write (not an AMO) of the control core or the
  // AXI4 subordinate is the only way their firmware or boot loader can rewrite such a word (the
  // control core writes at most 4 bytes, less than an ITCM word). It writes its bytes, zeroes
  // the others and gets fresh check bits; the write is answered without poison, the
  // uncorrectable event is raised as for any read of the word. The allowance comes from
  // registers; only dec_double gates the merge, one AND per byte beside the merge mux.
  assign rd_repair_ok = rd_rmw_q && !rd_is_amo_q &&
                        ((rd_src_q.kind == SrcCtrl) || (rd_src_q.kind == SrcAxiSub));
  assign rd_repair = rd_uncorr && rd_repair_ok;

  // A read (any port, or the scrubber) of a corrected single error writes the corrected word
  // back through the pending-write register, like a partial write with no byte written.
  assign rd_wb = rd_corr && !rd_rmw_q;

  assign rsp_valid_o = rd_valid_q && !rd_scrub_q;
  assign rsp_rdata_o = rd_ret_data_q ? rd_data : '0;
  assign rsp_poison_o = (rd_uncorr && !rd_repair_ok) || rd_bad;

  always_comb begin
    for (int unsigned b = 0; b < BeW; b++) begin
      rd_merged[8*b+:8] = rd_be_q[b] ? rd_wdata[8*b+:8] : (rd_data[8*b+:8] & {8{!rd_repair}});
    end
  end

  if (AmoEn) begin : gen_amo
    logic [DataW-1:0] rd_amo_result;

    idscp_tcm_amo u_amo (
        .op_i     (idscp_amo_e'(rd_amo_q)),
        .old_i    (rd_data),
        .operand_i(rd_wdata),
        .result_o (rd_amo_result)
    );

    assign rd_new = rd_is_amo_q ? rd_amo_result : rd_merged;
  end else begin : gen_no_amo
    logic unused_amo;

    assign unused_amo = ^{rd_amo_q, rd_is_amo_q};
    assign rd_new     = rd_merged;
  end

  // A full-word write accepted now is younger than the merge in cycle 1 and covers the whole
  // word: the merged word must not overwrite it.
  assign rd_superseded = ac_full_wr && (ac_idx == rd_idx_q);

  // ------------------------------------------------------------------------------------------
  // Cycle 2: pending write register, held twice (the copies are compared before the write)
  // with the parity of its index
  // ------------------------------------------------------------------------------------------
  logic       [DataW-1:0] wr_data_b_q;
  logic                   wr_idx_par_q;
  idscp_src_t             wr_src_q;
  logic                   rd_pend;

  assign rd_pend    = (rd_rmw_q && (!rd_uncorr || rd_repair_ok)) || rd_wb;
  assign wr_valid_d = rd_pend && !rd_bad && !rd_superseded;

  always_ff @(posedge clk_i) begin
    if (rd_pend) begin
      wr_idx_q     <= rd_idx_q;
      wr_data_q    <= rd_new;
      wr_data_b_q  <= rd_new;
      wr_idx_par_q <= rd_idx_par_q;
      wr_src_q     <= rd_src_q;
    end
  end

  assign wr_data_bad = wr_valid_q && (wr_data_q != wr_data_b_q);
  assign wr_idx_bad  = wr_valid_q && (^wr_idx_q != wr_idx_par_q);
  assign wr_write    = wr_valid_q && !wr_idx_bad;

  // ------------------------------------------------------------------------------------------
  // ECC event, registered: the word read in cycle 1 (not a forwarded one), or an upset of held
  // state. A scrubber correction is reported as ErrSrcScrub; every uncorrectable result keeps
  // the bank's own source. An upset of the pending write is seen in cycle 2, the cycle in which
  // the access behind it may report its own result: it waits one cycle in a register of its own
  // (hs_*) and is loaded into the event register in cycle 3 (on err_o in cycle 4). Cycle 3 never
  // has a read result of its own: the pending write made the bank busy in cycle 2, so nothing
  // was granted then and nothing is read in cycle 3 (assertion held_event_alone_a). Both events
  // therefore reach err_o, one cycle apart, and nothing waits longer than one cycle.
  // ------------------------------------------------------------------------------------------
  logic                    err_valid_q;
  idscp_err_event_t        err_q;
  logic                    hs_valid_q;  // an upset of the pending write, seen one cycle ago
  logic             [31:0] hs_addr_q;
  idscp_src_t              hs_src_q;
  logic             [31:0] rd_byte_addr;
  logic             [31:0] wr_byte_addr;
  logic                    rd_event;
  logic                    wr_event;

  assign rd_byte_addr = AddrBase | (32'(rd_idx_q) << 3);
  assign wr_byte_addr = AddrBase | (32'(wr_idx_q) << 3);
  assign rd_event     = rd_corr || rd_uncorr || rd_bad;
  assign wr_event     = wr_data_bad || wr_idx_bad;

  // The event valid flops are triplicated: an upset of one copy neither drops nor invents an
  // error record.
  idscp_tmr_reg #(
      .Width(2)
  ) u_err_valid_q (
      .clk_i     (clk_i),
      .rst_tmr_ni(rst_tmr_ni),
      .en_i      (1'b1),
      .d_i       ({wr_event, rd_event || hs_valid_q}),
      .inj_i     ('0),
      .q_o       ({hs_valid_q, err_valid_q}),
      .mismatch_o(sup_mm[3])
  );

  assign sup_mismatch_o = |sup_mm;

  // Held-state event payload: datapath register, loaded with each pending-write upset.
  always_ff @(posedge clk_i) begin
    if (wr_event) begin
      hs_addr_q <= wr_byte_addr;
      hs_src_q  <= wr_src_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (hs_valid_q) begin
      err_q.valid     <= 1'b1;
      err_q.src       <= ErrSrc;
      err_q.sev       <= SevUncorrectable;
      err_q.addr      <= PhysAddrW'(hs_addr_q);
      err_q.syndrome  <= idscp_tcm_pkg::TcmSynHeldState;
      err_q.requester <= hs_src_q;
    end else if (rd_event) begin
      err_q.valid     <= 1'b1;
      err_q.src       <= (rd_scrub_q && rd_corr && !rd_bad) ? ErrSrcScrub : ErrSrc;
      err_q.sev       <= (rd_uncorr || rd_bad) ? SevUncorrectable : SevCorrectable;
      err_q.addr      <= PhysAddrW'(rd_byte_addr);
      err_q.syndrome  <= rd_bad ? idscp_tcm_pkg::TcmSynHeldState : 8'(dec_syndrome);
      err_q.requester <= rd_src_q;
    end
  end

  `IDSCP_ASSERT_EXPR(held_event_alone_a, !(hs_valid_q && rd_event))

  always_comb begin
    err_o       = err_q;
    err_o.valid = err_valid_q;
  end

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
  `IDSCP_ASSERT_EXPR(pending_write_alone_a, !(wr_valid_q && ac_valid))
  `IDSCP_ASSERT_EXPR(background_write_alone_a, !(bg_we && ac_valid))
  `IDSCP_ASSERT_EXPR(write_sources_exclusive_a, $onehot0({ac_full_wr, wr_valid_q, init_we}))
  `IDSCP_ASSERT_EXPR(no_gnt_before_init_a, !ac_valid || init_done)
  `IDSCP_ASSERT_EXPR(fill_without_access_a, !(init_we && (rd_valid_q || wr_valid_q)))
  `IDSCP_ASSERT_EXPR(rmw_kind_a, !(rd_rmw_q && !rd_needs_data_q))
  `IDSCP_ASSERT_EXPR(kind_needs_valid_a, rd_valid_q || !(rd_needs_data_q || rd_rmw_q || rd_scrub_q))
  `IDSCP_ASSERT_EXPR(scrub_is_read_a, !rd_scrub_q || (!rd_rmw_q && !rd_ret_data_q))
  `IDSCP_ASSERT(rsp_after_gnt_a, (ac_valid && !ac_scrub) |=> rsp_valid_o)
  `IDSCP_ASSERT(rsp_only_after_gnt_a, rsp_valid_o |-> $past(ac_valid && !ac_scrub))
  `IDSCP_ASSERT(write_after_pend_a, wr_valid_q |-> $past(rd_pend))
  `IDSCP_ASSERT(writeback_written_a, (rd_wb && !rd_superseded && !rd_bad) |=> wr_valid_q)
  `IDSCP_ASSERT(no_writeback_of_uncorr_a, (rd_uncorr && !rd_repair) |=> !wr_valid_q)
  `IDSCP_ASSERT(inj_done_once_a, inj_done_o |=> !inj_done_o)
  // A repair is a partial write of the control core or the AXI4 subordinate, never an AMO; it
  // is answered without poison and written unless a younger full-word write supersedes it.
  `IDSCP_ASSERT_EXPR(repair_kind_a, !rd_repair || (rd_rmw_q && !rd_is_amo_q))
  `IDSCP_ASSERT_EXPR(repair_no_poison_a, !(rd_repair && !rd_bad && rsp_poison_o))
  `IDSCP_ASSERT(repair_written_a, (rd_repair && !rd_superseded && !rd_bad) |=> wr_valid_q)
  `IDSCP_ASSERT(poison_not_written_a, rsp_poison_o |=> !wr_valid_q)
  `IDSCP_ASSERT_KNOWN(gnt_known_a, gnt_o)
  `IDSCP_ASSERT_KNOWN(rsp_valid_known_a, rsp_valid_o)
  `IDSCP_ASSERT_KNOWN(init_done_known_a, init_done_o)
  `IDSCP_ASSERT_KNOWN(inj_done_known_a, inj_done_o)
  `IDSCP_ASSERT_KNOWN(inj_arm_known_a, inj_i.arm)
  `IDSCP_ASSERT_KNOWN(ram_ctrl_known_a, {ram_req, ram_we})
  `IDSCP_ASSERT_KNOWN_IF(ram_addr_known_a, ram_addr, ram_req)

endmodule
