// One SECDED-protected TCM bank: arbiter, single-port RAM, read-modify-write and forwarding.
//
// Each cycle the bank grants at most one of its requesters (idscp_tcm_arb). Cycle 0 (ac_): the
// granted request is muxed onto the RAM; a full-word write lands now, its code word muxed from
// per-requester encoders that work in parallel with arbitration. Cycle 1 (rd_): the RAM word is
// corrected, the response (rsp_*_o) leaves the bank; a partial write or AMO merges the corrected
// word and loads the pending-write register. Over an uncorrectable word a partial write of the
// control core or the AXI4 subordinate writes its bytes with the others zero (repair); any
// other read-modify-write is dropped with poison. Cycle 2 (wr_): the pending word is encoded
// and written; the bank grants nobody in that cycle. A request read in cycle 1 of the word
// being written in cycle 2 takes the pending data instead of the RAM data, and a full-word
// write accepted in cycle 1 to the word being merged drops the pending write. The ECC result
// of every read (not forwarded) is registered and output in cycle 2 on err_o.
// After reset the sweep engine (idscp_tcm_sweep) writes zero into every word, one per cycle
// (Depth cycles), through the same background write port as the pending write; the bank grants
// nothing until init_done_o is high. DataW is 64 (SECDED 72,64, ITCM) or 32 (SECDED 39,32,
// DTCM); AMOs need DataW = 32.
module idscp_tcm_bank
  import idscp_pkg::*;
#(
    parameter int unsigned DataW = 32,
    parameter int unsigned Depth = 1024,
    parameter int unsigned NumHigh = 2,
    parameter int unsigned NumCmp = 1,
    parameter bit AmoEn = 1'b1,
    parameter idscp_err_src_e ErrSrc = ErrSrcDtcm,
    parameter logic [31:0] AddrBase = DtcmBase,  // byte address of word 0; word stride 8
    localparam int unsigned NumReq = NumHigh + NumCmp + 1,
    localparam int unsigned IdxW = $clog2(Depth),
    localparam int unsigned BeW = DataW / 8
) (
    input logic clk_i,
    input logic rst_ni,
    // Configuration
    input logic [7:0] starve_limit_i,
    // Requests decoded to this bank: fixed group, compute group, scrubber (see idscp_tcm_arb)
    input logic [NumReq-1:0] req_valid_i,
    input logic [NumReq-1:0][IdxW-1:0] req_idx_i,  // word index in the bank
    input logic [NumReq-1:0] req_we_i,
    input logic [NumReq-1:0][BeW-1:0] req_be_i,  // bytes of the bank word
    input logic [NumReq-1:0][DataW-1:0] req_wdata_i,  // write data or AMO operand
    input idscp_amo_e [NumReq-1:0] req_amo_i,
    input idscp_src_t [NumReq-1:0] req_src_i,
    output logic [NumReq-1:0] gnt_o,  // combinational: accepted this cycle
    // Response to the request granted in the previous cycle
    output logic rsp_valid_o,
    output logic [DataW-1:0] rsp_rdata_o,  // corrected word; zero for writes
    output logic rsp_poison_o,  // uncorrectable word, nothing written (not for a repair)
    // ECC event, registered
    output idscp_err_event_t err_o,
    // Zero fill after reset
    output logic init_done_o  // registered: every word written, requests may be granted
);

  `include "idscp_assert.svh"

  localparam int unsigned CodeW = (DataW == 64) ? 72 : 39;
  localparam int unsigned SynW = (DataW == 64) ? 8 : 7;
  localparam int unsigned SrcW = $bits(idscp_src_t);
  localparam int unsigned AmoW = $bits(idscp_amo_e);

  `IDSCP_PARAM_CHECK(gen_data_w_check, (DataW == 32) || (DataW == 64),
                     "idscp_tcm_bank: DataW must be 32 or 64")
  `IDSCP_PARAM_CHECK(gen_depth_check, (Depth >= 64) && ((Depth & (Depth - 1)) == 0),
                     "idscp_tcm_bank: Depth must be a power of two, at least 64")
  `IDSCP_PARAM_CHECK(gen_amo_check, !AmoEn || (DataW == 32),
                     "idscp_tcm_bank: AMOs are 32-bit, AmoEn needs DataW = 32")

  // ------------------------------------------------------------------------------------------
  // Cycle 0: arbitration and request mux
  // ------------------------------------------------------------------------------------------
  logic              wr_valid_q;
  logic [  IdxW-1:0] wr_idx_q;
  logic [ DataW-1:0] wr_data_q;

  logic [NumReq-1:0] gnt;
  logic              bg_we;
  logic              ac_valid;
  logic [  IdxW-1:0] ac_idx;
  logic              ac_we;
  logic [   BeW-1:0] ac_be;
  logic [ DataW-1:0] ac_wdata;
  logic [  AmoW-1:0] ac_amo_bits;
  logic [  SrcW-1:0] ac_src_bits;
  logic              ac_is_amo;
  logic              ac_full_wr;
  logic              ac_rmw;
  logic              ac_ret_data;

  idscp_tcm_arb #(
      .NumHigh(NumHigh),
      .NumCmp (NumCmp)
  ) u_arb (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .starve_limit_i(starve_limit_i),
      .busy_i        (bg_we),
      .req_i         (req_valid_i),
      .gnt_o         (gnt)
  );

  assign gnt_o    = gnt;
  assign ac_valid = |gnt;

  // One-hot AND-OR mux of the granted request.
  always_comb begin
    ac_idx      = '0;
    ac_we       = 1'b0;
    ac_be       = '0;
    ac_wdata    = '0;
    ac_amo_bits = '0;
    ac_src_bits = '0;
    for (int unsigned i = 0; i < NumReq; i++) begin
      ac_idx |= req_idx_i[i] & {IdxW{gnt[i]}};
      ac_we |= req_we_i[i] & gnt[i];
      ac_be |= req_be_i[i] & {BeW{gnt[i]}};
      ac_wdata |= req_wdata_i[i] & {DataW{gnt[i]}};
      ac_amo_bits |= req_amo_i[i] & {AmoW{gnt[i]}};
      ac_src_bits |= req_src_i[i] & {SrcW{gnt[i]}};
    end
  end

  // Kind of access: full-word write now, read-modify-write over two more cycles, or a read.
  assign ac_is_amo   = AmoEn && (idscp_amo_e'(ac_amo_bits) != AmoNone);
  assign ac_full_wr  = ac_valid && ac_we && !ac_is_amo && (ac_be == '1);
  assign ac_rmw      = ac_valid && (ac_is_amo || (ac_we && (ac_be != '1)));
  assign ac_ret_data = ac_valid && (ac_is_amo || !ac_we);

  // ------------------------------------------------------------------------------------------
  // Background write port: the zero fill after reset, or the pending write of a
  // read-modify-write (the later scrubber's write-back takes the pending-write path too). Its
  // sources are registers and never coincide (the fill ends before the first grant), so the
  // index and data muxes below sit off the request path.
  // ------------------------------------------------------------------------------------------
  logic             init_we;
  logic             init_done;
  logic [ IdxW-1:0] sweep_idx;
  logic [ IdxW-1:0] bg_idx;
  logic [DataW-1:0] bg_data;

  idscp_tcm_sweep #(
      .Depth(Depth)
  ) u_sweep (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .init_we_o  (init_we),
      .init_done_o(init_done),
      .step_i     (1'b0),       // the background scrubber steps the counter; not built yet
      .idx_o      (sweep_idx)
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
          .data_i(req_wdata_i[i]),
          .code_o(req_code[i])
      );
    end else begin : gen_39_32
      idscp_secded_39_32_enc u_enc (
          .data_i(req_wdata_i[i]),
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
      ac_code |= req_code[i] & {CodeW{gnt[i]}};
    end
  end

  // ------------------------------------------------------------------------------------------
  // RAM: the background write has the port to itself (the arbiter grants nobody then). The
  // request (ac_idx, ac_code) passes one 2:1 mux whose select, bg_we, comes from registers.
  // ------------------------------------------------------------------------------------------
  logic             ram_req;
  logic             ram_we;
  logic [ IdxW-1:0] ram_addr;
  logic [CodeW-1:0] ram_wdata;
  logic [CodeW-1:0] ram_rdata;

  assign ram_req   = ac_valid || bg_we;
  assign ram_we    = bg_we || ac_full_wr;
  assign ram_addr  = bg_we ? bg_idx : ac_idx;
  assign ram_wdata = bg_we ? bg_code : ac_code;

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
  // SECDED decoder (cycle 1 read data)
  // ------------------------------------------------------------------------------------------
  logic [DataW-1:0] dec_data;
  logic [ SynW-1:0] dec_syndrome;
  logic             dec_single;
  logic             dec_double;

  if (DataW == 64) begin : gen_secded_72_64
    idscp_secded_72_64_dec u_dec (
        .code_i      (ram_rdata),
        .data_o      (dec_data),
        .syndrome_o  (dec_syndrome),
        .err_single_o(dec_single),
        .err_double_o(dec_double)
    );
  end else begin : gen_secded_39_32
    idscp_secded_39_32_dec u_dec (
        .code_i      (ram_rdata),
        .data_o      (dec_data),
        .syndrome_o  (dec_syndrome),
        .err_single_o(dec_single),
        .err_double_o(dec_double)
    );
  end

  // ------------------------------------------------------------------------------------------
  // Cycle 1 registers
  // ------------------------------------------------------------------------------------------
  logic                   rd_valid_q;
  logic                   rd_needs_data_q;  // read, partial write or AMO: the RAM word was read
  logic                   rd_ret_data_q;  // read or AMO: the response carries the word
  logic                   rd_rmw_q;  // partial write or AMO: a pending write follows
  logic                   rd_is_amo_q;
  logic       [ IdxW-1:0] rd_idx_q;
  logic       [  BeW-1:0] rd_be_q;
  logic       [DataW-1:0] rd_wdata_q;
  logic       [ AmoW-1:0] rd_amo_q;
  idscp_src_t             rd_src_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q      <= 1'b0;
      rd_needs_data_q <= 1'b0;
      rd_ret_data_q   <= 1'b0;
      rd_rmw_q        <= 1'b0;
      rd_is_amo_q     <= 1'b0;
    end else begin
      rd_valid_q      <= ac_valid;
      rd_needs_data_q <= ac_ret_data || ac_rmw;
      rd_ret_data_q   <= ac_ret_data;
      rd_rmw_q        <= ac_rmw;
      rd_is_amo_q     <= ac_valid && ac_is_amo;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ac_valid) begin
      rd_idx_q   <= ac_idx;
      rd_be_q    <= ac_be;
      rd_wdata_q <= ac_wdata;
      rd_amo_q   <= ac_amo_bits;
      rd_src_q   <= idscp_src_t'(ac_src_bits);
    end
  end

  // ------------------------------------------------------------------------------------------
  // Cycle 1: correction, forwarding, response, merge
  // ------------------------------------------------------------------------------------------
  logic             rd_fwd;
  logic [DataW-1:0] rd_data;
  logic             rd_corr;
  logic             rd_uncorr;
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

  // Repair of an uncorrectable word: a partial write (not an AMO) of the control core or the
  // AXI4 subordinate is the only way their firmware or boot loader can rewrite such a word (the
  // control core writes at most 4 bytes, less than an ITCM word). It writes its bytes, zeroes
  // the others and gets fresh check bits; the write is answered without poison, the
  // uncorrectable event is raised as for any read of the word. The allowance comes from
  // registers; only dec_double gates the merge, one AND per byte beside the merge mux.
  assign rd_repair_ok = rd_rmw_q && !rd_is_amo_q &&
                        ((rd_src_q.kind == SrcCtrl) || (rd_src_q.kind == SrcAxiSub));
  assign rd_repair = rd_uncorr && rd_repair_ok;

  assign rsp_valid_o = rd_valid_q;
  assign rsp_rdata_o = rd_ret_data_q ? rd_data : '0;
  assign rsp_poison_o = rd_uncorr && !rd_repair_ok;

  always_comb begin
    for (int unsigned b = 0; b < BeW; b++) begin
      rd_merged[8*b+:8] = rd_be_q[b] ? rd_wdata_q[8*b+:8] : (rd_data[8*b+:8] & {8{!rd_repair}});
    end
  end

  if (AmoEn) begin : gen_amo
    logic [DataW-1:0] rd_amo_result;

    idscp_tcm_amo u_amo (
        .op_i     (idscp_amo_e'(rd_amo_q)),
        .old_i    (rd_data),
        .operand_i(rd_wdata_q),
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
  // Cycle 2: pending write register
  // ------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_valid_q <= 1'b0;
    end else begin
      wr_valid_q <= rd_rmw_q && (!rd_uncorr || rd_repair_ok) && !rd_superseded;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_rmw_q) begin
      wr_idx_q  <= rd_idx_q;
      wr_data_q <= rd_new;
    end
  end

  // ------------------------------------------------------------------------------------------
  // ECC event, registered: the word read in cycle 1 (not a forwarded one)
  // ------------------------------------------------------------------------------------------
  logic                    err_valid_q;
  idscp_err_event_t        err_q;
  logic             [31:0] rd_byte_addr;

  assign rd_byte_addr = AddrBase | (32'(rd_idx_q) << 3);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q <= 1'b0;
    end else begin
      err_valid_q <= rd_corr || rd_uncorr;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_corr || rd_uncorr) begin
      err_q.valid     <= 1'b1;
      err_q.src       <= ErrSrc;
      err_q.sev       <= rd_uncorr ? SevUncorrectable : SevCorrectable;
      err_q.addr      <= PhysAddrW'(rd_byte_addr);
      err_q.syndrome  <= 8'(dec_syndrome);
      err_q.requester <= rd_src_q;
    end
  end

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
  `IDSCP_ASSERT_EXPR(kind_needs_valid_a, rd_valid_q || !(rd_needs_data_q || rd_rmw_q))
  `IDSCP_ASSERT(rsp_after_gnt_a, ac_valid |=> rsp_valid_o)
  `IDSCP_ASSERT(rsp_only_after_gnt_a, rsp_valid_o |-> $past(ac_valid))
  `IDSCP_ASSERT(write_after_rmw_a, wr_valid_q |-> $past(rd_rmw_q))
  // A repair is a partial write of the control core or the AXI4 subordinate, never an AMO; it
  // is answered without poison and written unless a younger full-word write supersedes it.
  `IDSCP_ASSERT_EXPR(repair_kind_a, !rd_repair || (rd_rmw_q && !rd_is_amo_q))
  `IDSCP_ASSERT_EXPR(repair_no_poison_a, !(rd_repair && rsp_poison_o))
  `IDSCP_ASSERT(repair_written_a, (rd_repair && !rd_superseded) |=> wr_valid_q)
  `IDSCP_ASSERT(poison_not_written_a, rsp_poison_o |=> !wr_valid_q)
  `IDSCP_ASSERT_KNOWN(gnt_known_a, gnt_o)
  `IDSCP_ASSERT_KNOWN(rsp_valid_known_a, rsp_valid_o)
  `IDSCP_ASSERT_KNOWN(init_done_known_a, init_done_o)
  `IDSCP_ASSERT_KNOWN(ram_ctrl_known_a, {ram_req, ram_we})
  `IDSCP_ASSERT_KNOWN_IF(ram_addr_known_a, ram_addr, ram_req)

endmodule
