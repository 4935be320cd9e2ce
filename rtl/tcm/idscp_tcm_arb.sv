// TCM bank arbiter with a starvation reservation.
//
// Grants at most one of NumReq requesters of one bank per cycle: the fixed group (0 to NumHigh-1,
// index 0 highest), the compute group (next NumCmp), the scrubber (last). Each compute requester
// has its own starvation count of denied cycles; at or above starve_limit_i (0 counts as 1) it
// is a candidate for the bank's reservation, and so is the scrubber while scrub_urgent_i; a free
// reservation passes to the next candidate in round-robin order. In a cycle that is not busy:
// the holder, unless the holder turn is owed and a fixed request is present; a compute requester
// in the place of a compute holder that does not request (or of one holding another bank's
// reservation, ext_hold_i), unless a turn is owed and a fixed request is present; the fixed
// group; the compute group (round-robin); the scrubber. A holder's grant over a fixed request
// owes the holder turn, a grant in its place the place turn (not binding the holder); a fixed
// grant against a compute or scrubber request pays both. While a compute requester holds, fixed
// read-modify-writes (rmw_i) take no part. A compute holder idle for TcmRsvTimeout cycles is
// released, its count cleared. busy_i denies everybody. gnt_o is combinational from req_i,
// rmw_i, busy_i and registers (limit compare, holder, turns, first and place terms). With PairEn
// (a DTCM bank) the compute request may be an 8-byte block access (pair_i) needing both banks,
// granted by pair_gnt_i, made outside from cmp_first_o, scrub_rsv_o and fixed_req_o of each bank;
// pair_hold_i holds the fixed group back for it.
module idscp_tcm_arb
  import idscp_tcm_pkg::*;
#(
    parameter int unsigned NumHigh = 2,
    parameter int unsigned NumCmp = 1,
    parameter bit PairEn = 1'b0,  // the compute request may need both DTCM banks
    localparam int unsigned NumReq = NumHigh + NumCmp + 1
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    // Configuration
    input  logic [        7:0] starve_limit_i,  // denied cycles before a compute candidate
    // Requests and grants
    input  logic               busy_i,          // RAM port used by a background write: no grant
    input  logic               scrub_urgent_i,  // registered: the scrubber's wait ran out
    input  logic [ NumReq-1:0] req_i,
    input  logic [NumHigh-1:0] rmw_i,           // the fixed request is a read-modify-write
    output logic [ NumReq-1:0] gnt_o,
    // 8-byte block access of the compute port (PairEn only; tie to zero otherwise)
    input  logic               pair_i,          // the compute request is a block access
    input  logic               pair_hold_i,     // registers: hold the fixed group back for it
    input  logic               pair_gnt_i,      // it is granted in both DTCM banks
    output logic               cmp_first_o,     // registers: a compute holder, no holder turn
    output logic               scrub_rsv_o,     // registers: the scrubber holds and requests
    output logic               fixed_req_o,     // a fixed request takes part in this cycle
    // Reservations of other banks: per compute requester of this bank, a register of another
    // bank saying that a compute holder there may need this requester for its next presentation
    // (the ITCM's fetch port for a DTCM holding); tie to zero where there is none
    input  logic [ NumCmp-1:0] ext_hold_i,
    output logic               cmp_rsv_o,       // register: a compute requester holds this bank
    // Select of the bank's request multiplexer: the fixed group's choice and whether it is the
    // request taken, both exact whenever some request is granted (don't care otherwise)
    output logic [NumHigh-1:0] fixed_first_o,
    output logic               fixed_side_o
);

  `include "idscp_assert.svh"

  `IDSCP_PARAM_CHECK(gen_num_high_check, (NumHigh >= 1) && (NumHigh <= 8),
                     "idscp_tcm_arb: NumHigh must be 1 to 8")
  `IDSCP_PARAM_CHECK(gen_num_cmp_check, (NumCmp >= 1) && (NumCmp <= 4),
                     "idscp_tcm_arb: NumCmp must be 1 to 4")
  `IDSCP_PARAM_CHECK(gen_pair_check, !PairEn || (NumCmp == 1),
                     "idscp_tcm_arb: a block access needs a single compute requester")

  localparam int unsigned ScrubIdx = NumReq - 1;
  localparam int unsigned NumRsv = NumCmp + 1;  // reservation candidates: compute, scrubber
  localparam int unsigned RsvScrub = NumCmp;  // the scrubber's index among the candidates
  localparam logic [7:0] StarveMax = 8'hFF;
  localparam logic [7:0] StarveLimitMin = 8'd1;  // a limit of 0 is taken as 1
  localparam int unsigned HighIdxW = (NumHigh > 1) ? $clog2(NumHigh) : 1;
  localparam int unsigned RsvIdxW = $clog2(NumRsv);
  localparam int unsigned IdleW = $clog2(TcmRsvTimeout);
  localparam logic [IdleW-1:0] IdleMax = IdleW'(TcmRsvTimeout - 1);

  // ------------------------------------------------------------------------------------------
  // Requests. While a compute requester holds the reservation, a fixed read-modify-write is
  // masked: it would make the bank busy in the holder's next presentation.
  // ------------------------------------------------------------------------------------------
  logic [NumHigh-1:0] high_req;
  logic [NumHigh-1:0] high_first;  // fixed-priority choice inside the fixed group
  logic [NumHigh-1:0] high_gnt;
  logic [HighIdxW-1:0] high_gnt_idx;  // not used: the one-hot choice drives the mux
  logic [NumCmp-1:0] cmp_req;
  logic [NumCmp-1:0] cmp_rr_req;  // the holder, else those in its place, else every request
  logic [NumCmp-1:0] place_req;  // requests of compute requesters in a compute holder's place
  logic [NumCmp-1:0] cmp_pick;  // round-robin choice inside the compute group
  logic [NumCmp-1:0] cmp_gnt;
  logic scrub_req;
  logic scrub_gnt;
  logic any_high;
  logic any_cmp;
  logic pair;  // the compute request present is a block access

  // Registers
  logic [NumCmp-1:0][7:0] cnt_q;  // starvation count per compute requester
  logic [NumCmp-1:0][7:0] cnt_d;
  logic [NumCmp-1:0] starved_d;  // the next count at or above the limit
  logic [NumRsv-1:0] rsv_q;  // reservation holder, one-hot or zero
  logic [NumRsv-1:0] rsv_d;
  logic [IdleW-1:0] idle_q;  // cycles the compute holder has not requested
  logic [IdleW-1:0] idle_d;
  logic hold_turn_q;  // the fixed group is owed the holder turn
  logic hold_turn_d;
  logic place_turn_q;  // the fixed group is owed the place turn
  logic place_turn_d;
  logic [NumCmp-1:0] first_q;  // per compute requester: holds, no holder turn owed
  logic [NumCmp-1:0] first_d;
  logic [NumCmp-1:0] place_in_q;  // per compute requester: in a compute holder's place
  logic [NumCmp-1:0] place_in_d;
  logic [NumCmp-1:0] place_q;  // the same with no turn owed: beats a fixed request
  logic [NumCmp-1:0] place_d;
  logic scrub_first_q;  // the scrubber holds, no holder turn owed
  logic scrub_first_d;
  logic [7:0] starve_limit;
  logic [7:0] starve_limit_q;  // the limit of the cycle before (assertions)

  logic rsv_cmp;  // a compute requester holds the reservation
  logic rsv_scrub;  // the scrubber holds it
  logic hold_cmp_req;  // the compute holder requests
  logic hold_scrub_req;  // the scrubber holder requests
  logic turn_block;  // the holder turn goes before the holder in this cycle
  logic cmp_hold_first;  // the compute holder goes first
  logic scrub_hold_first;  // the scrubber holder goes first
  logic cmp_over_high;  // a compute request that beats a fixed request (holder or in its place)
  logic scrub_over_high;  // the same for the scrubber holder
  logic high_win;  // the fixed group's choice is granted
  logic high_pick;  // the same without the busy term
  logic cmp_gnt_any;  // the compute group's choice is granted (single-word request)
  logic cmp_win;  // some compute grant
  logic starve_win;  // a compute grant that beat a fixed request
  logic scrub_beat_high;  // a scrubber grant that beat a fixed request
  logic place_win;  // a compute grant in the place of a compute holder
  logic place_beat_high;  // such a grant that beat a fixed request: owes the place turn
  logic hold_beat_high;  // a grant of the holder that beat a fixed request: owes the holder turn
  logic turn_paid;  // a fixed grant against a compute or scrubber request, or a forfeit
  logic turn_forfeit;
  logic hold_gnt;  // the holder is granted
  logic hold_timeout;  // the compute holder has not requested for TcmRsvTimeout cycles
  logic rsv_free;  // the reservation passes on at the end of this cycle
  logic [NumRsv-1:0] rsv_cand;  // candidates of the next cycle
  logic [NumRsv-1:0] rsv_pick;
  logic [RsvIdxW-1:0] rsv_pick_idx;
  logic unused_idx;

  assign high_req    = req_i[NumHigh-1:0] & ~(rmw_i &{NumHigh{rsv_cmp}});
  assign cmp_req     = req_i[NumHigh+:NumCmp];
  assign scrub_req   = req_i[ScrubIdx];
  assign any_high    = |high_req;
  assign any_cmp     = |cmp_req;
  assign pair        = PairEn && pair_i && any_cmp;
  assign fixed_req_o = any_high;

  assign rsv_cmp     = |rsv_q[NumCmp-1:0];
  assign rsv_scrub   = rsv_q[RsvScrub];

  // Fixed priority inside the control / subordinate group: depends on the fixed requests only.
  idscp_arb_fixed #(
      .N(NumHigh)
  ) u_high_arb (
      .req_i    (high_req),
      .gnt_o    (high_first),
      .gnt_idx_o(high_gnt_idx)
  );

  // Round-robin inside the compute group over the holder alone while it requests, else over the
  // requesters in its place that request (priority before the rest of the group), so that the
  // pointer moves past the requester actually granted; the pointer moves on a compute grant.
  assign hold_cmp_req = |(rsv_q[NumCmp-1:0] & cmp_req);
  assign place_req    = place_in_q & cmp_req;

  always_comb begin
    if (hold_cmp_req) begin
      cmp_rr_req = rsv_q[NumCmp-1:0] & cmp_req;
    end else if (place_req != '0) begin
      cmp_rr_req = place_req;
    end else begin
      cmp_rr_req = cmp_req;
    end
  end

  if (NumCmp > 1) begin : gen_cmp_rr
    logic [$clog2(NumCmp)-1:0] cmp_gnt_idx;

    idscp_arb_rr #(
        .N(NumCmp)
    ) u_cmp_arb (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .req_i    (cmp_rr_req),
        .advance_i(cmp_win),
        .gnt_o    (cmp_pick),
        .gnt_idx_o(cmp_gnt_idx)
    );

    assign unused_idx = ^{high_gnt_idx, cmp_gnt_idx, rsv_pick_idx};
  end else begin : gen_cmp_single
    assign cmp_pick   = cmp_rr_req;
    assign unused_idx = ^{high_gnt_idx, rsv_pick_idx};
  end

  // ------------------------------------------------------------------------------------------
  // Grants. The holder goes first unless the holder turn and a fixed request stand against it;
  // while a compute holder does not request, a compute requester in its place goes next
  // unless a turn and a fixed request stand against it; then the fixed group, the compute
  // group, the scrubber. Every priority term is a register ANDed with the requests of the
  // group it orders: with a fixed request present a compute request beats it only through
  // first_q (holds, no holder turn) or place_q (in a holder's place, no turn), one AND-OR with
  // registers; cmp_rr_req then picks the holder if it requests, else a requester in its place.
  // A block access is granted by pair_gnt_i alone, which already holds this bank's terms.
  // ------------------------------------------------------------------------------------------
  assign hold_scrub_req = rsv_scrub && scrub_req;
  assign turn_block = hold_turn_q && any_high;
  assign cmp_hold_first = hold_cmp_req && !turn_block;
  assign scrub_hold_first = hold_scrub_req && !turn_block;
  assign cmp_over_high = |((first_q | place_q) & cmp_req);
  assign scrub_over_high = scrub_req && scrub_first_q;

  assign high_pick = !(pair ? pair_hold_i : cmp_over_high) && !scrub_over_high;
  assign high_win = !busy_i && high_pick;
  assign cmp_gnt_any = !busy_i && (any_high ? (cmp_over_high && !scrub_over_high) :
                                              !hold_scrub_req);
  assign cmp_win = pair ? pair_gnt_i : (any_cmp && cmp_gnt_any);
  assign high_gnt = high_first & {NumHigh{high_win}};
  assign cmp_gnt = cmp_pick & {NumCmp{pair ? pair_gnt_i : cmp_gnt_any}};
  assign scrub_gnt = scrub_req && !busy_i && (any_high ? scrub_first_q : (rsv_scrub || !any_cmp));

  assign gnt_o = {scrub_gnt, cmp_gnt, high_gnt};

  // The request multiplexer selects the fixed group's choice with these instead of high_gnt:
  // they leave out busy_i (nothing is granted while busy), so the multiplexer's select tree
  // is not the net of the fixed grants and their ready paths stay off its fan-out.
  assign fixed_first_o = high_first;
  assign fixed_side_o = any_high && high_pick;

  // A compute or scrubber grant that beat a fixed request (only the holder or a compute
  // requester in its place can), a grant of the holder, a grant in the holder's place.
  assign starve_win = cmp_win && any_high;
  assign scrub_beat_high = scrub_gnt && any_high;
  assign hold_gnt = |(rsv_q &{scrub_gnt, cmp_gnt});
  assign place_win = |(cmp_gnt & place_q) && !hold_gnt;
  assign place_beat_high = starve_win && !hold_gnt;
  assign hold_beat_high = (starve_win && hold_gnt) || scrub_beat_high;

  // ------------------------------------------------------------------------------------------
  // Starvation counts: each counts its requester's denied cycles, holds in cycles without a
  // request, saturates; cleared by the requester's grant and by its holding's time-out.
  // ------------------------------------------------------------------------------------------
  assign starve_limit = (starve_limit_i < StarveLimitMin) ? StarveLimitMin : starve_limit_i;
  assign hold_timeout = rsv_cmp && !hold_cmp_req && (idle_q == IdleMax);

  for (genvar c = 0; c < NumCmp; c++) begin : gen_cnt
    always_comb begin
      cnt_d[c] = cnt_q[c];
      if (cmp_gnt[c] || (hold_timeout && rsv_q[c])) begin
        cnt_d[c] = '0;
      end else if (cmp_req[c] && (cnt_q[c] != StarveMax)) begin
        cnt_d[c] = cnt_q[c] + 8'd1;
      end
    end

    assign starved_d[c] = cnt_d[c] >= starve_limit;
  end

  // ------------------------------------------------------------------------------------------
  // Reservation: released by the holder's grant, the compute holder's time-out, or the
  // scrubber withdrawing; then given to a candidate of the next cycle in round-robin order
  // after the last holder. The scrubber stays a candidate while urgent and not granted.
  // ------------------------------------------------------------------------------------------
  assign rsv_free = (rsv_q == '0) || hold_gnt || hold_timeout || (rsv_scrub && !scrub_req);
  assign rsv_cand = {scrub_urgent_i && scrub_req && !scrub_gnt, starved_d};

  idscp_arb_rr #(
      .N(NumRsv)
  ) u_rsv_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (rsv_cand),
      .advance_i(rsv_free),
      .gnt_o    (rsv_pick),
      .gnt_idx_o(rsv_pick_idx)
  );

  assign rsv_d = rsv_free ? rsv_pick : rsv_q;

  always_comb begin
    idle_d = idle_q;
    if (rsv_free || hold_cmp_req) begin
      idle_d = '0;
    end else if (rsv_cmp && (idle_q != IdleMax)) begin
      idle_d = idle_q + IdleW'(1);
    end
  end

  // ------------------------------------------------------------------------------------------
  // Fixed-group turns: the holder turn is owed after a grant of the holder that beat a fixed
  // request, the place turn after a grant in the holder's place that did; the next fixed grant
  // in a cycle where a compute or scrubber request competes pays both. The place turn does not
  // bind the holder, so grants in its place cannot make the holder's presentation meet a turn;
  // the fixed group then loses at most two contested cycles in a row (in its place, then the
  // holder). A waiting block access in a free cycle without a fixed request forfeits the turn:
  // a turn owed in this bank must not keep the pair order of both banks low while the other
  // bank streams (a DTCM bank has one compute requester and no place turn).
  // ------------------------------------------------------------------------------------------
  assign turn_forfeit = pair && !any_high && !busy_i;
  assign turn_paid = (any_high && (any_cmp || scrub_req) && high_win) || turn_forfeit;

  always_comb begin
    hold_turn_d = hold_turn_q;
    if (hold_beat_high) begin
      hold_turn_d = 1'b1;
    end else if (turn_paid) begin
      hold_turn_d = 1'b0;
    end
  end

  always_comb begin
    place_turn_d = place_turn_q;
    if (place_beat_high) begin
      place_turn_d = 1'b1;
    end else if (turn_paid) begin
      place_turn_d = 1'b0;
    end
  end

  // A compute requester is in a compute holder's place when another compute requester of this
  // bank holds, or when a compute holder of another bank may need it (ext_hold_i, a register
  // there: one cycle late at both ends of that holding); never while the scrubber holds here.
  assign first_d = rsv_d[NumCmp-1:0] & {NumCmp{!hold_turn_d}};
  assign place_in_d = ~rsv_d[NumCmp-1:0] & ({NumCmp{|rsv_d[NumCmp-1:0]}} | ext_hold_i) &
                      {NumCmp{!rsv_d[RsvScrub]}};
  assign place_d = place_in_d & {NumCmp{!hold_turn_d && !place_turn_d}};
  assign scrub_first_d = rsv_d[RsvScrub] && !hold_turn_d;
  assign cmp_first_o = |first_q;
  assign scrub_rsv_o = hold_scrub_req;
  assign cmp_rsv_o = rsv_cmp;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cnt_q          <= '0;
      rsv_q          <= '0;
      idle_q         <= '0;
      hold_turn_q    <= 1'b0;
      place_turn_q   <= 1'b0;
      first_q        <= '0;
      place_in_q     <= '0;
      place_q        <= '0;
      scrub_first_q  <= 1'b0;
      starve_limit_q <= StarveLimitMin;
    end else begin
      cnt_q          <= cnt_d;
      rsv_q          <= rsv_d;
      idle_q         <= idle_d;
      hold_turn_q    <= hold_turn_d;
      place_turn_q   <= place_turn_d;
      first_q        <= first_d;
      place_in_q     <= place_in_d;
      place_q        <= place_d;
      scrub_first_q  <= scrub_first_d;
      starve_limit_q <= starve_limit;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
  // History: cycles since each compute requester's last grant as holder over a fixed request
  // (saturating; reset saturated), the non-busy cycles in a row in which requester 0 (the
  // control-core data port) was denied while it took part, and the non-busy single-word
  // presentations of the holder denied during its holding.
  localparam logic [2:0] TopLostMax = PairEn ? 3'd3 : ((NumCmp > 1) ? 3'd2 : 3'd1);

  logic [NumCmp-1:0][7:0] since_starve_q;
  logic [NumCmp-1:0]      limit_moved_q;  // the limit changed since that grant
  logic [       2:0]      top_lost_q;
  logic [       2:0]      hold_lost_q;
  logic [NumCmp-1:0]      ext_hold_q;  // ext_hold_i of the cycle before: the place terms' input
  logic [NumCmp-1:0]      place_ok;  // the page's rule for place_in_q, from the cycle before
  logic                   place_wait;  // such a requester requests and the holder does not
  logic [       2:0]      place_lost_q;  // its non-busy denied cycles in a row

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_starve_q <= {NumCmp{StarveMax}};
      limit_moved_q  <= '0;
      top_lost_q     <= '0;
      hold_lost_q    <= '0;
      ext_hold_q     <= '0;
      place_lost_q   <= '0;
    end else begin
      for (int unsigned c = 0; c < NumCmp; c++) begin
        if (hold_beat_high && cmp_gnt[c]) begin
          since_starve_q[c] <= '0;
          limit_moved_q[c]  <= 1'b0;
        end else begin
          if (since_starve_q[c] != StarveMax) begin
            since_starve_q[c] <= since_starve_q[c] + 8'd1;
          end
          if (starve_limit != starve_limit_q) begin
            limit_moved_q[c] <= 1'b1;
          end
        end
      end
      if (!high_req[0] || gnt_o[0]) begin
        top_lost_q <= '0;
      end else if (!busy_i && (top_lost_q != 3'd7)) begin
        top_lost_q <= top_lost_q + 3'd1;
      end
      ext_hold_q <= ext_hold_i;
      if (!place_wait || cmp_win) begin
        place_lost_q <= '0;
      end else if (!busy_i && (place_lost_q != 3'd7)) begin
        place_lost_q <= place_lost_q + 3'd1;
      end
      if (rsv_free) begin
        hold_lost_q <= '0;
      end else if ((hold_cmp_req || hold_scrub_req) && !hold_gnt && !busy_i && !pair &&
                   (hold_lost_q != 3'd7)) begin
        hold_lost_q <= hold_lost_q + 3'd1;
      end
    end
  end

  logic [NumReq-1:0] req_part;  // the requests that take part in this cycle
  assign req_part   = {scrub_req, cmp_req, high_req};
  assign place_ok   = ~rsv_q[NumCmp-1:0] & ({NumCmp{rsv_cmp}} | ext_hold_q) & {NumCmp{!rsv_scrub}};
  assign place_wait = (place_req != '0) && !hold_cmp_req && !pair;

  `IDSCP_ASSERT_EXPR(gnt_onehot_a, $countones(gnt_o) <= 1)
  `IDSCP_ASSERT_EXPR(gnt_only_req_a, (gnt_o & ~req_part) == '0)
  `IDSCP_ASSERT_EXPR(busy_no_gnt_a, !(busy_i && (gnt_o != '0)))
  `IDSCP_ASSERT_EXPR(rsv_onehot_a, $countones(rsv_q) <= 1)
  // No fixed read-modify-write is granted while a compute requester holds the reservation.
  `IDSCP_ASSERT_EXPR(rmw_hold_a, !(rsv_cmp && ((gnt_o[NumHigh-1:0] & rmw_i) != '0)))
  // A refused block access may leave a free bank without a grant (held fixed group, scrubber
  // behind the port request); otherwise some request that takes part is granted.
  `IDSCP_ASSERT_EXPR(work_conserving_a,
                     busy_i || (req_part == '0) || (gnt_o != '0) || (pair && !pair_gnt_i))
  // The holder of a free bank is granted unless the holder turn stands against it.
  `IDSCP_ASSERT_EXPR(
      holder_wins_a,
      busy_i || pair || !((hold_cmp_req || hold_scrub_req) && !turn_block) || hold_gnt)
  // Only the holder or a compute requester in its place beats a fixed request; the holder
  // never while the holder turn is owed, a requester in its place never while a turn is owed (a
  // block access under the pair order, which implies this bank's own, or with no fixed request
  // in either bank).
  `IDSCP_ASSERT_EXPR(only_holder_beats_high_a,
                     !((starve_win || scrub_beat_high) && !hold_gnt && !place_win))
  `IDSCP_ASSERT_EXPR(hold_beat_turn_a, !(hold_beat_high && hold_turn_q))
  `IDSCP_ASSERT_EXPR(place_win_turn_a, !(place_beat_high && (hold_turn_q || place_turn_q)))
  // No compute requester is granted in the holder's place in a bank with one of them.
  `IDSCP_ASSERT_EXPR(place_only_itcm_a, (NumCmp > 1) || !place_win)
  // A requester in a compute holder's place with no turn owed is granted in a free bank (or
  // the holder is), and one that requests in every cycle is denied in at most one non-busy
  // cycle in a row (the cycle that pays a turn).
  `IDSCP_ASSERT_EXPR(place_wins_a, busy_i || pair || ((place_q & cmp_req) == '0) || cmp_win)
  `IDSCP_ASSERT_EXPR(place_lost_bound_a, place_lost_q <= 3'd1)
  // A holder's single-word presentations are denied in a free bank at most once (the holder
  // turn owed by the grant before its holding).
  `IDSCP_ASSERT_EXPR(holder_lost_bound_a, hold_lost_q <= 3'd1)
  // A block access is granted only where this bank could take it, and the fixed group is held
  // back only under the pair order (which implies this bank's own).
  `IDSCP_ASSERT_EXPR(
      pair_gnt_bank_ok_a,
      !(pair && pair_gnt_i) || (!busy_i && !scrub_hold_first && (pair_hold_i || !any_high)))
  `IDSCP_ASSERT_EXPR(pair_hold_order_a, !(pair && pair_hold_i) || cmp_first_o)
  `IDSCP_ASSERT_EXPR(pair_only_enabled_a, PairEn || !(pair_i || pair_hold_i || pair_gnt_i))
  // The registered first and place terms are the holder without the holder turn owed and the
  // requesters in a compute holder's place (without a turn owed); with a fixed request present,
  // the compute terms built on them equal the holder's request with no holder turn, or a
  // request in its place with no turn.
  logic place_first;
  assign place_first = (place_req != '0) && !hold_turn_q && !place_turn_q;

  `IDSCP_ASSERT_EXPR(first_reg_a, first_q == (rsv_q[NumCmp-1:0] & {NumCmp{!hold_turn_q}}))
  `IDSCP_ASSERT_EXPR(place_in_reg_a, place_in_q == place_ok)
  `IDSCP_ASSERT_EXPR(place_reg_a, place_q == (place_ok & {NumCmp{!hold_turn_q && !place_turn_q}}))
  `IDSCP_ASSERT_EXPR(scrub_first_reg_a, scrub_first_q == (rsv_scrub && !hold_turn_q))
  `IDSCP_ASSERT_EXPR(cmp_over_high_a,
                     !any_high || (cmp_over_high == (cmp_hold_first || place_first)))
  `IDSCP_ASSERT_EXPR(scrub_over_high_a, !any_high || (scrub_over_high == scrub_hold_first))
  // The multiplexer's select: with a grant, the fixed side is taken exactly when the grant is
  // a fixed one, and then its choice is the fixed grant.
  `IDSCP_ASSERT_EXPR(fixed_side_a, (gnt_o == '0) || (fixed_side_o == (high_gnt != '0)))
  `IDSCP_ASSERT_EXPR(fixed_first_a, !(fixed_side_o && (gnt_o != '0)) || (high_first == high_gnt))
  for (genvar c = 0; c < NumCmp; c++) begin : gen_cnt_assert
    // A requester's grants as holder over a fixed request are at least limit + 1 cycles apart
    // while the limit stays the same (a holder chosen under a lower limit keeps the
    // reservation).
    `IDSCP_ASSERT_EXPR(hold_win_spacing_a,
                       !(hold_beat_high && cmp_gnt[c]) || limit_moved_q[c] ||
                       (starve_limit != starve_limit_q) || (since_starve_q[c] >= starve_limit_q))
  end
  // The fixed group's bound: requester 0 loses at most TopLostMax non-busy cycles in a row (two
  // with a second compute requester: one in the holder's place, then the holder).
  `IDSCP_ASSERT_EXPR(top_wait_bound_a, top_lost_q <= TopLostMax)
  `IDSCP_ASSERT_KNOWN(gnt_known_a, gnt_o)
  `IDSCP_ASSERT_KNOWN(rmw_known_a, rmw_i & req_i[NumHigh-1:0])
  `IDSCP_ASSERT_KNOWN(scrub_urgent_known_a, scrub_urgent_i)
  `IDSCP_ASSERT_KNOWN(ext_hold_known_a, ext_hold_i)

endmodule
