// TCM bank arbiter with anti-starvation.
//
// Grants at most one of NumReq requesters of one bank per cycle. Requesters 0 to NumHigh-1 are
// the fixed-priority group (index 0 highest), the next NumCmp the compute group (round-robin
// among themselves), the last one the background scrubber (lowest priority). A starvation
// counter counts the cycles in which a compute request was denied since the last compute grant;
// once it reaches starve_limit_i the compute group goes before the fixed group. busy_i (the
// bank's RAM port is taken by a pending write) denies everybody. gnt_o is combinational from
// req_i, busy_i and registers; the compute pointer and the counter update on the clock.
module idscp_tcm_arb #(
    parameter  int unsigned NumHigh = 2,
    parameter  int unsigned NumCmp  = 1,
    localparam int unsigned NumReq  = NumHigh + NumCmp + 1
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    // Configuration
    input  logic [       7:0] starve_limit_i,  // denied cycles before the compute group goes first
    // Requests and grants
    input  logic              busy_i,          // RAM port used by a pending write: no grant
    input  logic [NumReq-1:0] req_i,
    output logic [NumReq-1:0] gnt_o
);

  `include "idscp_assert.svh"

  `IDSCP_PARAM_CHECK(gen_num_high_check, (NumHigh >= 1) && (NumHigh <= 8),
                     "idscp_tcm_arb: NumHigh must be 1 to 8")
  `IDSCP_PARAM_CHECK(gen_num_cmp_check, (NumCmp >= 1) && (NumCmp <= 4),
                     "idscp_tcm_arb: NumCmp must be 1 to 4")

  localparam int unsigned ScrubIdx = NumReq - 1;
  localparam logic [7:0] StarveMax = 8'hFF;
  localparam int unsigned HighIdxW = (NumHigh > 1) ? $clog2(NumHigh) : 1;

  logic [ NumHigh-1:0] high_req;
  logic [ NumHigh-1:0] high_gnt;
  logic [HighIdxW-1:0] high_gnt_idx;  // not used: the one-hot grant drives the mux
  logic [  NumCmp-1:0] cmp_req;
  logic [  NumCmp-1:0] cmp_gnt;
  logic                scrub_req;
  logic                any_high;
  logic                any_cmp;
  logic                cmp_first;
  logic                high_win;
  logic                cmp_win;
  logic                scrub_win;
  logic [         7:0] starve_cnt_d;
  logic [         7:0] starve_cnt_q;
  logic                unused_gnt_idx;

  assign high_req  = req_i[NumHigh-1:0];
  assign cmp_req   = req_i[NumHigh+:NumCmp];
  assign scrub_req = req_i[ScrubIdx];
  assign any_high  = |high_req;
  assign any_cmp   = |cmp_req;

  // Fixed priority inside the control / subordinate group.
  idscp_arb_fixed #(
      .N(NumHigh)
  ) u_high_arb (
      .req_i    (high_req),
      .gnt_o    (high_gnt),
      .gnt_idx_o(high_gnt_idx)
  );

  // Round-robin inside the compute group; the pointer moves only on a compute grant.
  if (NumCmp > 1) begin : gen_cmp_rr
    logic [$clog2(NumCmp)-1:0] cmp_gnt_idx;

    idscp_arb_rr #(
        .N(NumCmp)
    ) u_cmp_arb (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .req_i    (cmp_req),
        .advance_i(cmp_win),
        .gnt_o    (cmp_gnt),
        .gnt_idx_o(cmp_gnt_idx)
    );

    assign unused_gnt_idx = ^{high_gnt_idx, cmp_gnt_idx};
  end else begin : gen_cmp_single
    assign cmp_gnt        = cmp_req;
    assign unused_gnt_idx = ^high_gnt_idx;
  end

  // Group selection. The starvation compare uses only registers and the configuration.
  assign cmp_first = (starve_cnt_q >= starve_limit_i);
  assign high_win = !busy_i && any_high && !(cmp_first && any_cmp);
  assign cmp_win = !busy_i && any_cmp && (cmp_first || !any_high);
  assign scrub_win = !busy_i && scrub_req && !any_high && !any_cmp;

  assign gnt_o = {scrub_win, cmp_gnt & {NumCmp{cmp_win}}, high_gnt & {NumHigh{high_win}}};

  // Starvation counter: cleared by a compute grant, counts denied compute cycles, holds in
  // cycles without a compute request, saturates.
  always_comb begin
    starve_cnt_d = starve_cnt_q;
    if (cmp_win) begin
      starve_cnt_d = '0;
    end else if (any_cmp && (starve_cnt_q != StarveMax)) begin
      starve_cnt_d = starve_cnt_q + 8'd1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      starve_cnt_q <= '0;
    end else begin
      starve_cnt_q <= starve_cnt_d;
    end
  end

  // Assertions
  `IDSCP_ASSERT_EXPR(gnt_onehot_a, $onehot0(gnt_o))
  `IDSCP_ASSERT_EXPR(gnt_only_req_a, (gnt_o & ~req_i) == '0)
  `IDSCP_ASSERT_EXPR(busy_no_gnt_a, !(busy_i && (gnt_o != '0)))
  `IDSCP_ASSERT_EXPR(work_conserving_a, busy_i || (req_i == '0) || (gnt_o != '0))
  `IDSCP_ASSERT_EXPR(starved_cmp_wins_a,
                     !(!busy_i && any_cmp && cmp_first) || (gnt_o[NumHigh+:NumCmp] != '0))
  `IDSCP_ASSERT_KNOWN(gnt_known_a, gnt_o)

endmodule
