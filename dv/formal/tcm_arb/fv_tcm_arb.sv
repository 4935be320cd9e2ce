// Formal harness of one TCM bank arbiter (idscp_tcm_arb) without block accesses (PairEn = 0):
// free requests, read-modify-write flags, busy, urgent scrubber and other banks' holdings
// (ext_hold_i, any sequence for the last compute slot, 0 for the first); starve_limit_i is 0 to 3 (0 taken as 1) and may change in any
// cycle. The proof starts in reset. The properties are the arbiter's own assertions and those of
// idscp_tcm_arb_chk (bound by idscp_tcm_arb_bind). The .sby tasks set NumHigh and NumCmp: the
// ITCM (3, 2) and a DTCM bank without block accesses (2, 1).
module fv_tcm_arb #(
    parameter  int unsigned NumHigh = 3,
    parameter  int unsigned NumCmp  = 2,
    localparam int unsigned NumReq  = NumHigh + NumCmp + 1
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic [        7:0] starve_limit_i,
    input logic               busy_i,
    input logic               scrub_urgent_i,
    input logic [ NumReq-1:0] req_i,
    input logic [NumHigh-1:0] rmw_i,
    input logic [ NumCmp-1:0] ext_hold_i
);

  localparam logic [7:0] LimitMax = 8'd3;

  logic [NumReq-1:0] gnt;
  logic              cmp_first;
  logic              scrub_rsv;
  logic              fixed_req;
  logic              cmp_rsv;
  logic              started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;
  always_comb if (!started_q) assume (!rst_ni);
  always_comb assume (starve_limit_i <= LimitMax);
  // As in idscp_tcm: only the compute fetch port (the last compute slot) is needed by another
  // bank's holder.
  always_comb assume (ext_hold_i[0] == 1'b0);

  idscp_tcm_arb #(
      .NumHigh(NumHigh),
      .NumCmp (NumCmp),
      .PairEn (1'b0)
  ) u_dut (
      .clk_i,
      .rst_ni,
      .starve_limit_i,
      .busy_i,
      .scrub_urgent_i,
      .req_i,
      .rmw_i,
      .gnt_o      (gnt),
      .pair_i     (1'b0),
      .pair_hold_i(1'b0),
      .pair_gnt_i (1'b0),
      .cmp_first_o(cmp_first),
      .scrub_rsv_o(scrub_rsv),
      .fixed_req_o(fixed_req),
      .ext_hold_i,
      .cmp_rsv_o  (cmp_rsv)
  );

endmodule
