// TCM bank arbiter with anti-starvation.
//
// Grants at most one of NumReq requesters of one bank per cycle. Requesters 0 to NumHigh-1 are
// the fixed-priority group (index 0 highest), the next NumCmp the compute group (round-robin
// among themselves), the last one the background scrubber (lowest priority). A starvation
// counter counts the cycles in which a compute request was denied since the last compute grant;
// once it reaches the limit (starve_limit_i, where 0 counts as 1) the compute group goes before
// the fixed group. After a compute grant that beat a fixed request, the compute group does not
// go first again before the fixed group is granted in a cycle where both groups request, so
// starvation grants are at least limit + 1 cycles apart with a fixed grant between any two of
// them. The scrubber's request goes before both groups while scrub_urgent_i is high (its
// bounded wait ran out), except in a cycle where the fixed group is owed its turn and requests;
// an urgent scrubber grant that beats a fixed request owes the fixed group a turn as well.
// busy_i (the bank's RAM port is taken by its background write port) denies everybody. gnt_o is
// combinational from req_i, busy_i and registers; priority terms come from registers only: the
// group order (cmp_first_q) is decided a cycle ahead, so a new starve_limit_i applies from the
// cycle after it is presented. With PairEn (a DTCM bank) the compute request may be an 8-byte
// block access (pair_i) that needs both DTCM banks: its grant is pair_gnt_i, made outside for
// both banks; it beats the fixed group only under pair_hold_i (both banks starved, a register
// term), and a turn owed with no fixed request in a free cycle is forfeited.
module idscp_tcm_arb #(
    parameter int unsigned NumHigh = 2,
    parameter int unsigned NumCmp = 1,
    parameter bit PairEn = 1'b0,  // the compute request may need both DTCM banks
    localparam int unsigned NumReq = NumHigh + NumCmp + 1
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    // Configuration
    input  logic [       7:0] starve_limit_i,  // denied cycles before the compute group goes first
    // Requests and grants
    input  logic              busy_i,          // RAM port used by a background write: no grant
    input  logic              scrub_urgent_i,  // registered: the scrubber's wait ran out
    input  logic [NumReq-1:0] req_i,
    output logic [NumReq-1:0] gnt_o,
    // 8-byte block access of the compute port (PairEn only; tie to zero otherwise)
    input  logic              pair_i,          // the compute request is a block access
    input  logic              pair_hold_i,     // registers: hold the fixed group back for it
    input  logic              pair_gnt_i,      // it is granted in both DTCM banks
    output logic              cmp_first_o,     // registered group order: compute first
    output logic              scrub_urgent_o   // registers: the urgent scrubber requests
);

  `include "idscp_assert.svh"

  `IDSCP_PARAM_CHECK(gen_num_high_check, (NumHigh >= 1) && (NumHigh <= 8),
                     "idscp_tcm_arb: NumHigh must be 1 to 8")
  `IDSCP_PARAM_CHECK(gen_num_cmp_check, (NumCmp >= 1) && (NumCmp <= 4),
                     "idscp_tcm_arb: NumCmp must be 1 to 4")
  `IDSCP_PARAM_CHECK(gen_pair_check, !PairEn || (NumCmp == 1),
                     "idscp_tcm_arb: a block access needs a single compute requester")

  localparam int unsigned ScrubIdx = NumReq - 1;
  localparam logic [7:0] StarveMax = 8'hFF;
  localparam logic [7:0] StarveLimitMin = 8'd1;  // a limit of 0 is taken as 1
  localparam int unsigned HighIdxW = (NumHigh > 1) ? $clog2(NumHigh) : 1;

  logic [ NumHigh-1:0] high_req;
  logic [ NumHigh-1:0] high_first;  // fixed-priority choice inside the fixed group
  logic [ NumHigh-1:0] high_gnt;
  logic [HighIdxW-1:0] high_gnt_idx;  // not used: the one-hot grant drives the mux
  logic [  NumCmp-1:0] cmp_req;
  logic [  NumCmp-1:0] cmp_first_rr;  // round-robin choice inside the compute group
  logic [  NumCmp-1:0] cmp_gnt;
  logic                scrub_req;
  logic                scrub_gnt;
  logic                any_high;
  logic                any_cmp;
  logic [         7:0] starve_limit;
  logic [         7:0] starve_limit_q;  // the limit cmp_first_q was decided with
  logic                cmp_first_d;
  logic                cmp_first_q;
  logic                cmp_first;
  logic                high_win;
  logic                cmp_win;
  logic                starve_win;
  logic [         7:0] starve_cnt_d;
  logic [         7:0] starve_cnt_q;
  logic                high_turn_d;
  logic                high_turn_q;
  logic                scrub_urgent;
  logic                scrub_first;
  logic                scrub_beat_high;
  logic                unused_gnt_idx;
  logic                pair;  // the compute request present is a block access
  logic                cmp_first_eff;  // the compute group beats the fixed group
  logic                cmp_gnt_single;
  logic                turn_forfeit;

  assign high_req  = req_i[NumHigh-1:0];
  assign cmp_req   = req_i[NumHigh+:NumCmp];
  assign scrub_req = req_i[ScrubIdx];
  assign any_high  = |high_req;
  assign any_cmp   = |cmp_req;

  // Fixed priority inside the control / subordinate group: depends on the fixed requests only.
  idscp_arb_fixed #(
      .N(NumHigh)
  ) u_high_arb (
      .req_i    (high_req),
      .gnt_o    (high_first),
      .gnt_idx_o(high_gnt_idx)
  );

  // Round-robin inside the compute group; the pointer moves only on a compute grant. Depends on
  // the compute requests only.
  if (NumCmp > 1) begin : gen_cmp_rr
    logic [$clog2(NumCmp)-1:0] cmp_gnt_idx;

    idscp_arb_rr #(
        .N(NumCmp)
    ) u_cmp_arb (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .req_i    (cmp_req),
        .advance_i(cmp_win),
        .gnt_o    (cmp_first_rr),
        .gnt_idx_o(cmp_gnt_idx)
    );

    assign unused_gnt_idx = ^{high_gnt_idx, cmp_gnt_idx};
  end else begin : gen_cmp_single
    assign cmp_first_rr   = cmp_req;
    assign unused_gnt_idx = ^high_gnt_idx;
  end

  // Group order, a register: the compute group goes first while it is starved (the counter at
  // or above the limit), unless the fixed group is owed the next contested cycle. Decided from
  // the next-state counter and turn, so cmp_first_q equals (starve_cnt_q >= limit) &&
  // !high_turn_q with the limit of the cycle before.
  assign starve_limit = (starve_limit_i < StarveLimitMin) ? StarveLimitMin : starve_limit_i;
  assign cmp_first_d = (starve_cnt_d >= starve_limit) && !high_turn_d;
  assign cmp_first = cmp_first_q;
  assign cmp_first_o = cmp_first_q;

  // A block access beats the fixed group only while it is held back for it (pair_hold_i, from
  // registers); a single-word compute request while the bank's own group order says so. The
  // select is the block decode of the request fields, so no fixed grant sees the other bank.
  assign pair = PairEn && pair_i && any_cmp;
  assign cmp_first_eff = pair ? pair_hold_i : cmp_first;

  // Grants. A fixed request is beaten only by a higher fixed request (inside idscp_arb_fixed)
  // or, while cmp_first, by a compute request; a compute request only by another compute
  // request (round-robin) or, unless cmp_first, by a fixed request; the scrubber by everybody.
  // Each request therefore enters the other requesters' grants through one AND with a register
  // term and the final AND of its group.
  // An urgent scrubber beats the compute group always and the fixed group unless that group is
  // owed its turn (then a fixed request wins this cycle and pays the turn). The fixed grants
  // see only registers here: a fixed grant implies a fixed request, so the owed turn alone
  // decides.
  // A block access is granted by pair_gnt_i alone, which already holds this bank's terms (not
  // busy, no urgent scrubber, and pair first or no fixed request in either bank).
  assign scrub_urgent = scrub_urgent_i && scrub_req;
  assign scrub_urgent_o = scrub_urgent;
  assign scrub_first = scrub_urgent && !(high_turn_q && any_high);
  assign high_win = !busy_i && !(cmp_first_eff && any_cmp) && !(scrub_urgent && !high_turn_q);
  assign cmp_gnt_single = !busy_i && (cmp_first || !any_high) && !scrub_urgent;
  assign cmp_win = pair ? pair_gnt_i : (any_cmp && cmp_gnt_single);
  assign high_gnt = high_first & {NumHigh{high_win}};
  assign cmp_gnt = cmp_first_rr & {NumCmp{pair ? pair_gnt_i : cmp_gnt_single}};
  assign scrub_gnt = scrub_req && !busy_i && (scrub_first || (!any_high && !any_cmp));

  assign gnt_o = {scrub_gnt, cmp_gnt, high_gnt};

  // A compute grant that beat a fixed request, and an urgent scrubber grant that did.
  assign starve_win = cmp_win && any_high;
  assign scrub_beat_high = scrub_gnt && any_high;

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

  // Fixed-group turn: owed after a starvation grant or an urgent scrubber grant over a fixed
  // request, paid by the next fixed-group grant in a cycle where a compute request or an urgent
  // scrubber competes. While it is owed, busy cycles (which the counter counts as denials)
  // cannot hand the compute group or the scrubber a second grant in a row. A waiting block
  // access in a free cycle without a fixed request forfeits the turn: a turn owed in this bank
  // must not keep the pair order of both banks low while the other bank streams.
  assign turn_forfeit = pair && !any_high && !busy_i;

  always_comb begin
    high_turn_d = high_turn_q;
    if (starve_win || scrub_beat_high) begin
      high_turn_d = 1'b1;
    end else if ((any_high && (any_cmp || scrub_urgent) && high_win) || turn_forfeit) begin
      high_turn_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      starve_cnt_q   <= '0;
      high_turn_q    <= 1'b0;
      cmp_first_q    <= 1'b0;
      starve_limit_q <= StarveLimitMin;
    end else begin
      starve_cnt_q   <= starve_cnt_d;
      high_turn_q    <= high_turn_d;
      cmp_first_q    <= cmp_first_d;
      starve_limit_q <= starve_limit;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
  // History for the bound on the fixed group's wait: cycles since the last starvation grant
  // (saturating; reset saturated, as if the last one were long ago), and the number of
  // non-busy cycles in a row in which requester 0 (the control-core data port) was denied.
  localparam logic [2:0] TopLostMax = PairEn ? 3'd3 : 3'd1;

  logic [7:0] since_starve_q;
  logic [2:0] top_lost_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_starve_q <= StarveMax;
      top_lost_q     <= '0;
    end else begin
      if (starve_win) begin
        since_starve_q <= '0;
      end else if (since_starve_q != StarveMax) begin
        since_starve_q <= since_starve_q + 8'd1;
      end
      if (!req_i[0] || gnt_o[0]) begin
        top_lost_q <= '0;
      end else if (!busy_i && (top_lost_q != 3'd7)) begin
        top_lost_q <= top_lost_q + 3'd1;
      end
    end
  end

  `IDSCP_ASSERT_EXPR(gnt_onehot_a, $onehot0(gnt_o))
  `IDSCP_ASSERT_EXPR(gnt_only_req_a, (gnt_o & ~req_i) == '0)
  `IDSCP_ASSERT_EXPR(busy_no_gnt_a, !(busy_i && (gnt_o != '0)))
  // A refused block access may leave a free bank without a grant (held fixed group, scrubber
  // behind the port request); otherwise some request is granted.
  `IDSCP_ASSERT_EXPR(work_conserving_a,
                     busy_i || (req_i == '0) || (gnt_o != '0) || (pair && !pair_gnt_i))
  logic cmp_turn;  // a free bank whose compute group is first, with no block access or urgency
  assign cmp_turn = !busy_i && any_cmp && !pair && cmp_first && !scrub_urgent;
  `IDSCP_ASSERT_EXPR(starved_cmp_wins_a, !cmp_turn || (gnt_o[NumHigh+:NumCmp] != '0))
  // A block access is granted only where this bank could take it, and the fixed group is held
  // back only under the pair order (which implies this bank's own).
  `IDSCP_ASSERT_EXPR(
      pair_gnt_bank_ok_a,
      !(pair && pair_gnt_i) || (!busy_i && !scrub_urgent && (pair_hold_i || !any_high)))
  `IDSCP_ASSERT_EXPR(pair_hold_order_a, !(pair && pair_hold_i) || cmp_first)
  `IDSCP_ASSERT_EXPR(pair_only_enabled_a, PairEn || !(pair_i || pair_hold_i || pair_gnt_i))
  `IDSCP_ASSERT_EXPR(urgent_scrub_wins_a, !(!busy_i && scrub_first) || scrub_gnt)
  `IDSCP_ASSERT_EXPR(scrub_turn_a, !(scrub_beat_high && high_turn_q))
  // The fixed group's bound: starvation grants are at least limit + 1 cycles apart (the
  // previous one at least limit cycles before the cycle before this one), never two without a
  // fixed grant between them, and requester 0 loses at most one non-busy cycle in a row.
  `IDSCP_ASSERT_EXPR(starve_win_spacing_a, !starve_win || (since_starve_q >= starve_limit_q))
  `IDSCP_ASSERT_EXPR(cmp_first_reg_a,
                     cmp_first_q == ((starve_cnt_q >= starve_limit_q) && !high_turn_q))
  `IDSCP_ASSERT_EXPR(starve_win_turn_a, !(starve_win && high_turn_q))
  `IDSCP_ASSERT_EXPR(top_wait_bound_a, top_lost_q <= TopLostMax)
  `IDSCP_ASSERT_KNOWN(gnt_known_a, gnt_o)
  `IDSCP_ASSERT_KNOWN(scrub_urgent_known_a, scrub_urgent_i)

endmodule
