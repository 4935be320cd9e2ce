// Checker of the TCM bank arbiter (idscp_tcm_arb): rules and bounds of the TCM subsystem
// page, "Arbitration", written from its text. The fixed group's two turns (holder turn, place
// turn), the counts, candidacy and the compute holder's time-out are modelled here from the
// page's rules and the arbiter's ports; the holder is the arbiter's reservation register rsv_q
// (one-hot or zero: compute requesters, then the scrubber), and the arbiter's counts (cnt_q)
// and time-out count (idle_q) are compared with the model, all three connected by name.
// - Rules: counts and time-out; the reservation kept until the holder's grant, its time-out or
//   the scrubber's withdrawal (a grant in the holder's place keeps it); only the holder or a
//   grant in its place beats a fixed request, the holder turn binding both, the place turn the
//   latter only; while a compute holder does not request, the other compute requester granted
//   unless a turn and a fixed request stand against it.
// - Holder: granted at its first single-word presentation after its first two cycles as holder
//   that is not busy and does not meet the holder turn; it meets the holder turn at most once.
// - Candidate: reserved after at most NumCmp holdings of the others.
// - In the holder's place: at most one non-busy denied cycle in a row; a cmp_if fetch while
//   cmp_d holds waits at most 2 + E cycles (3 + E the first of the holding), E its busy cycles.
// - Fixed group: ctrl_d (requester 0) loses at most one non-busy cycle in a row in a DTCM bank,
//   three with block accesses (PairEn), two in the ITCM (two compute requesters).
// Used by the formal harness (immediate assertions) and bound in the unit testbench
// (concurrent assertions), through IDSCP_ASSERT_EXPR.
module idscp_tcm_arb_chk
  import idscp_tcm_pkg::*;
#(
    parameter int unsigned NumHigh = 2,
    parameter int unsigned NumCmp  = 1,
    parameter bit          PairEn  = 1'b0,
    parameter int unsigned NumReq  = NumHigh + NumCmp + 1,
    parameter int unsigned IdleW   = $clog2(TcmRsvTimeout)
) (
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic [        7:0]      starve_limit_i,
    input logic                    busy_i,
    input logic                    scrub_urgent_i,
    input logic [ NumReq-1:0]      req_i,
    input logic [NumHigh-1:0]      rmw_i,
    input logic [ NumReq-1:0]      gnt_o,
    input logic                    pair_i,
    // The arbiter's registers, connected by name: the reservation, the starvation counts and the
    // compute holder's cycles without a request.
    input logic [   NumCmp:0]      rsv_q,
    input logic [ NumCmp-1:0][7:0] cnt_q,
    input logic [  IdleW-1:0]      idle_q
);

  `include "idscp_assert.svh"

  // The page's banks have one compute requester (a DTCM bank) or two (the ITCM: cmp_d, then
  // cmp_if); "the bank's other compute requester" needs at most two.
  `IDSCP_PARAM_CHECK(gen_num_cmp_check, (NumCmp >= 1) && (NumCmp <= 2),
                     "idscp_tcm_arb_chk: NumCmp must be 1 or 2")

  // "the holder is granted at its first such presentation": one presentation.
  localparam logic [2:0] HolderPresMax = 3'd1;
  // "It meets the holder turn at most once".
  localparam logic [1:0] HolderTurnMax = 2'd1;
  // "after its first two cycles as holder".
  localparam logic [1:0] HoldSettle = 2'd2;
  // "A candidate gets the reservation once the candidates before it in round-robin order have
  // been served: at most NumCmp holdings".
  localparam logic [2:0] CandPassMax = 3'(NumCmp);
  // "ctrl_d loses at most one non-busy cycle in a row while it requests in a DTCM bank (three
  // there with 8-byte block accesses ...) and two in the ITCM".
  localparam logic [2:0] TopLostMax = PairEn ? 3'd3 : ((NumCmp > 1) ? 3'd2 : 3'd1);
  // "of two consecutive non-busy cycles at least one grants it": one denied cycle in a row.
  localparam logic [1:0] PlaceLostMax = 2'd1;
  // "waits at most 2 + E cycles (3 + E for the first of the holding)": E busy cycles, the grant
  // and one non-busy denied cycle (two for the first fetch of the holding).
  localparam logic [1:0] FetchLostMax = 2'd1;
  localparam logic [1:0] FetchLostFirstMax = 2'd2;
  localparam logic [7:0] CountMax = 8'hFF;  // "It saturates at 255"
  localparam logic [IdleW-1:0] IdleLast = IdleW'(TcmRsvTimeout - 1);

  logic [NumHigh-1:0] fixed_part;  // fixed requests that take part in this cycle
  logic               any_fixed;
  logic [ NumCmp-1:0] cmp_req;
  logic [ NumCmp-1:0] cmp_gnt;
  logic               any_cmp;
  logic               scrub_req;
  logic               pair;  // the compute request present is a block access
  logic [ NumCmp-1:0] rsv_cmp_vec;
  logic               rsv_cmp;  // a compute requester holds the reservation
  logic               rsv_scrub;  // the scrubber holds it
  logic               hold_req;  // the holder presents
  logic               hold_pair;  // the compute holder presents a block access
  logic               hold_gnt;  // the holder is granted
  logic               place_req;  // a compute holder does not request, another one does
  logic               place_gnt;  // a grant in the holder's place
  logic               other_gnt;  // a compute or scrubber grant
  logic               fixed_gnt;

  assign cmp_req     = req_i[NumHigh+:NumCmp];
  assign cmp_gnt     = gnt_o[NumHigh+:NumCmp];
  assign any_cmp     = |cmp_req;
  assign scrub_req   = req_i[NumReq-1];
  assign pair        = PairEn && pair_i && any_cmp;
  assign rsv_cmp_vec = rsv_q[NumCmp-1:0];
  assign rsv_cmp     = |rsv_cmp_vec;
  assign rsv_scrub   = rsv_q[NumCmp];
  // "while a compute requester holds the reservation, the bank grants no fixed request that
  // would make the bank busy two cycles later ... Such a request is not a fixed request for the
  // rules below in that cycle and waits."
  assign fixed_part  = req_i[NumHigh-1:0] & ~(rmw_i &{NumHigh{rsv_cmp}});
  assign any_fixed   = |fixed_part;
  assign hold_req    = |(rsv_q &{scrub_req, cmp_req});
  assign hold_pair   = pair && rsv_cmp;
  assign hold_gnt    = |(rsv_q & gnt_o[NumReq-1:NumHigh]);
  // "in a cycle in which a compute requester holds the reservation and does not request, the
  // bank's other compute requester goes before the fixed group as the holder would".
  assign place_req   = rsv_cmp && !hold_req && any_cmp;
  assign place_gnt   = rsv_cmp && !hold_req && (|cmp_gnt);
  assign other_gnt   = |gnt_o[NumReq-1:NumHigh];
  assign fixed_gnt   = |gnt_o[NumHigh-1:0];

  // ------------------------------------------------------------------------------------------
  // The fixed group's two turns: "A grant of the holder that beats a fixed request owes the
  // holder turn; a grant in the holder's place that beats a fixed request owes the place turn.
  // The next fixed-group grant in a cycle where a compute or scrubber request competes pays
  // both"; with block accesses, "a bank that is owed its fixed group's turn, is not busy and
  // has no fixed request forfeits the turn" in a cycle where the block access requests. "The
  // holder turn binds the holder and grants in its place; the place turn binds only grants in
  // the holder's place."
  // ------------------------------------------------------------------------------------------
  logic holder_turn_q;  // the holder turn is owed
  logic holder_turn_d;
  logic place_turn_q;  // the place turn is owed
  logic place_turn_d;
  logic turn_pay;
  logic turn_against;  // the holder turn stands against the holder in this cycle
  logic place_against;  // a turn stands against a grant in the holder's place

  assign turn_pay = (fixed_gnt && (any_cmp || scrub_req)) || (pair && !any_fixed && !busy_i);

  always_comb begin
    holder_turn_d = holder_turn_q;
    if (hold_gnt && any_fixed) begin
      holder_turn_d = 1'b1;
    end else if (turn_pay) begin
      holder_turn_d = 1'b0;
    end
  end

  always_comb begin
    place_turn_d = place_turn_q;
    if (place_gnt && any_fixed) begin
      place_turn_d = 1'b1;
    end else if (turn_pay) begin
      place_turn_d = 1'b0;
    end
  end

  // "the holder, if it requests, unless the holder turn is owed and a fixed request is
  // present"; "the bank's other compute requester, unless a turn (either) is owed and a fixed
  // request is present".
  assign turn_against  = holder_turn_q && any_fixed;
  assign place_against = (holder_turn_q || place_turn_q) && any_fixed;

  // ------------------------------------------------------------------------------------------
  // Holdings. A holding starts in a cycle where the holder register names a requester it did
  // not name in the cycle before, or after the cycle in which the holder was granted (the grant
  // releases it). hold_age is the cycle of the holding (saturating at HoldSettle); hold_pres_q
  // counts the holder's presentations of this holding to which the holder bound applies,
  // hold_turn_q those denied for the holder turn, before this cycle.
  // ------------------------------------------------------------------------------------------
  logic [NumCmp:0] rsv_prev_q;
  logic            hold_gnt_prev_q;
  logic            rsv_kept_q;  // the reservation was held and not released in the cycle before
  logic            hold_new;
  logic            hold_start;  // a new holding starts in this cycle
  logic [     1:0] hold_age_q;
  logic [     1:0] hold_age;
  logic            hold_qual;  // a presentation the holder bound applies to
  logic [     1:0] hold_pres_q;
  logic [     1:0] hold_pres;
  logic [     2:0] hold_pres_nr;  // the number of this presentation in the holding
  logic            hold_turn_lost;  // a non-busy single-word presentation denied for the turn
  logic [     1:0] hold_turn_q;
  logic [     1:0] hold_turn;

  assign hold_new = (rsv_q != rsv_prev_q) || hold_gnt_prev_q;
  assign hold_start = hold_new && (rsv_q != '0);
  assign hold_age = hold_new ? 2'd0 : hold_age_q;
  assign hold_pres = hold_new ? 2'd0 : hold_pres_q;
  assign hold_turn = hold_new ? 2'd0 : hold_turn_q;
  assign hold_pres_nr = 3'(hold_pres) + 3'd1;
  assign hold_qual = hold_req && !hold_pair && !busy_i && (hold_age >= HoldSettle) && !turn_against;
  assign hold_turn_lost = hold_req && !hold_pair && !busy_i && turn_against && !hold_gnt;

  // ------------------------------------------------------------------------------------------
  // Starvation counts and candidates. "counts the cycles in which the requester requests the
  // bank and is not granted, whatever the reason ...; the requester's grant clears it; cycles
  // in which it does not request leave it unchanged ... It saturates at 255"; "a compute
  // holder also [is released] after TcmRsvTimeout cycles in a row in which it does not request
  // (its count is then cleared)"; a grant in the holder's place "does not reset the holder's
  // time-out". A requester is a candidate when its count is at or above L, L = starve_limit (0
  // taken as 1), decided at the end of the cycle before ("a new starve_limit applies from the
  // cycle after it is presented"). The scrubber is a candidate "while its read is urgent": in
  // the cycle after one in which its urgent read was not granted. cand_pass_q counts, per
  // candidate (compute requesters, then the scrubber), the holdings of others that started
  // while it was a candidate.
  // ------------------------------------------------------------------------------------------
  logic [       7:0]      limit;
  logic [NumCmp-1:0][7:0] cnt_ref_q;
  logic [NumCmp-1:0][7:0] cnt_d;
  logic [  NumCmp:0]      cand_q;  // a candidate of this cycle
  logic [  NumCmp:0][2:0] cand_pass_q;
  logic [  NumCmp:0][2:0] cand_pass;
  logic [ IdleW-1:0]      idle_ref_q;  // cycles in a row the compute holder did not request
  logic [ IdleW-1:0]      idle;
  logic                   timeout;  // the compute holder's time-out ends in this cycle
  logic                   rsv_release;  // the holder is released at the end of this cycle

  assign limit = (starve_limit_i == '0) ? 8'd1 : starve_limit_i;
  assign idle = hold_new ? '0 : idle_ref_q;
  assign timeout = rsv_cmp && !hold_req && (idle == IdleLast);
  // "The holder is released by its grant, a compute holder also after TcmRsvTimeout cycles ...,
  // the scrubber when it withdraws its request"; a grant in its place "does not release the
  // reservation".
  assign rsv_release = hold_gnt || timeout || (rsv_scrub && !scrub_req);

  for (genvar c = 0; c < NumCmp; c++) begin : gen_cnt
    always_comb begin
      cnt_d[c] = cnt_ref_q[c];
      if (cmp_gnt[c] || (timeout && rsv_q[c])) begin
        cnt_d[c] = '0;
      end else if (cmp_req[c] && (cnt_ref_q[c] != CountMax)) begin
        cnt_d[c] = cnt_ref_q[c] + 8'd1;
      end
    end

    // The arbiter's count is the page's count.
    `IDSCP_ASSERT_EXPR(count_rule_a, cnt_q[c] == cnt_ref_q[c])
  end

  for (genvar r = 0; r <= NumCmp; r++) begin : gen_cand
    always_comb begin
      cand_pass[r] = cand_pass_q[r];
      if (!cand_q[r] || rsv_q[r]) begin
        cand_pass[r] = '0;
      end else if (hold_start && (cand_pass_q[r] != 3'd7)) begin
        cand_pass[r] = cand_pass_q[r] + 3'd1;
      end
    end

    // "A candidate gets the reservation once the candidates before it in round-robin order
    // have been served: at most NumCmp holdings".
    `IDSCP_ASSERT_EXPR(candidate_wait_a, cand_pass[r] <= CandPassMax)
  end

  // The arbiter's time-out count is the page's: the cycles of this compute holding in a row
  // without the holder's request (zero while no compute requester holds).
  `IDSCP_ASSERT_EXPR(timeout_rule_a, idle_q == (rsv_cmp ? idle : '0))

  // ------------------------------------------------------------------------------------------
  // Lost cycles in a row. ctrl_d: non-busy cycles in which it takes part and is not granted; a
  // busy cycle leaves the count unchanged, a cycle without its fixed request or with its grant
  // clears it. In the holder's place: non-busy cycles in which a compute holder does not
  // request and the other compute requester does and is not granted; a busy cycle leaves it
  // unchanged, a cycle without that request, with the holder's request or with its grant clears
  // it.
  // ------------------------------------------------------------------------------------------
  logic [2:0] top_lost_q;
  logic [1:0] place_lost_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      holder_turn_q   <= 1'b0;
      place_turn_q    <= 1'b0;
      rsv_prev_q      <= '0;
      hold_gnt_prev_q <= 1'b0;
      rsv_kept_q      <= 1'b0;
      hold_age_q      <= '0;
      hold_pres_q     <= '0;
      hold_turn_q     <= '0;
      cnt_ref_q       <= '0;
      cand_q          <= '0;
      cand_pass_q     <= '0;
      idle_ref_q      <= '0;
      top_lost_q      <= '0;
      place_lost_q    <= '0;
    end else begin
      holder_turn_q   <= holder_turn_d;
      place_turn_q    <= place_turn_d;
      rsv_prev_q      <= rsv_q;
      hold_gnt_prev_q <= hold_gnt;
      rsv_kept_q      <= (rsv_q != '0) && !rsv_release;
      hold_age_q      <= (hold_age == HoldSettle) ? HoldSettle : hold_age + 2'd1;
      hold_pres_q     <= (hold_qual && (hold_pres != 2'd3)) ? hold_pres + 2'd1 : hold_pres;
      hold_turn_q     <= (hold_turn_lost && (hold_turn != 2'd3)) ? hold_turn + 2'd1 : hold_turn;
      cnt_ref_q       <= cnt_d;
      for (int unsigned c = 0; c < NumCmp; c++) begin
        cand_q[c] <= cnt_d[c] >= limit;
      end
      cand_q[NumCmp] <= scrub_urgent_i && scrub_req && !gnt_o[NumReq-1];
      cand_pass_q    <= cand_pass;
      if (!rsv_cmp || hold_req) begin
        idle_ref_q <= '0;
      end else if (idle != IdleLast) begin
        idle_ref_q <= idle + IdleW'(1);
      end
      if (!fixed_part[0] || gnt_o[0]) begin
        top_lost_q <= '0;
      end else if (!busy_i && (top_lost_q != 3'd7)) begin
        top_lost_q <= top_lost_q + 3'd1;
      end
      if (!place_req || place_gnt) begin
        place_lost_q <= '0;
      end else if (!busy_i && (place_lost_q != 2'd3)) begin
        place_lost_q <= place_lost_q + 2'd1;
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Rules.
  // ------------------------------------------------------------------------------------------
  // The reservation changes only where the page releases it.
  `IDSCP_ASSERT_EXPR(rsv_keep_a, !rsv_kept_q || (rsv_q == rsv_prev_q))
  // "only the holder and a requester in its place beat a fixed request".
  `IDSCP_ASSERT_EXPR(beat_fixed_a, !(other_gnt && any_fixed) || hold_gnt || place_gnt)
  // "The holder turn binds the holder": no grant of the holder over a fixed request while the
  // holder turn is owed.
  `IDSCP_ASSERT_EXPR(holder_turn_bind_a, !(hold_gnt && turn_against))
  // The holder turn and the place turn bind grants in the holder's place.
  `IDSCP_ASSERT_EXPR(place_turn_bind_a, !(place_gnt && place_against))
  // "when a compute requester holds and does not request: the bank's other compute requester,
  // unless a turn (either) is owed and a fixed request is present", in a cycle that is not busy.
  `IDSCP_ASSERT_EXPR(place_granted_a, !(place_req && !busy_i && !place_against) || place_gnt)

  // ------------------------------------------------------------------------------------------
  // Bounds.
  // ------------------------------------------------------------------------------------------
  // "A holder is granted at its first presentation that comes after its first two cycles as
  // holder ..., does not meet the holder turn and does not meet a busy cycle": the
  // HolderPresMax-th such presentation of a holding (hold_pres_nr, counted from 1) is granted.
  // The place turn does not stand against it.
  `IDSCP_ASSERT_EXPR(holder_granted_a, !(hold_qual && (hold_pres_nr >= HolderPresMax) && !hold_gnt))
  // "It meets the holder turn at most once".
  `IDSCP_ASSERT_EXPR(holder_turn_once_a, hold_turn_q <= HolderTurnMax)
  // "While a compute holder does not request, the other compute requester, presented in every
  // cycle, is granted in its place ...: of two consecutive non-busy cycles at least one grants
  // it."
  `IDSCP_ASSERT_EXPR(place_lost_a, place_lost_q <= PlaceLostMax)
  // "So ctrl_d loses at most one non-busy cycle in a row while it requests in a DTCM bank (three
  // there with 8-byte block accesses) and two in the ITCM".
  `IDSCP_ASSERT_EXPR(ctrl_d_lost_a, top_lost_q <= TopLostMax)

  // ------------------------------------------------------------------------------------------
  // "a fetch that cmp_d's replay needs through cmp_if while cmp_d holds waits at most 2 + E
  // cycles (3 + E for the first of the holding)", E its busy cycles (for a requester presented
  // in every cycle, the busy cycles of its wait; the formal harness's busy is free, so every
  // busy cycle is one of E). A fetch is cmp_if's presentations in a row while cmp_d holds and
  // does not request, up to its grant; fetch_lost_q counts its non-busy denied cycles before
  // this one, fetch_done_q whether a fetch was granted earlier in this holding.
  // ------------------------------------------------------------------------------------------
  if (NumCmp > 1) begin : gen_fetch
    localparam int unsigned CmpD = 0;  // compute requesters of the ITCM: cmp_d, cmp_if
    localparam int unsigned CmpIf = 1;

    logic       fetch_req;  // cmp_d holds and does not request, cmp_if presents
    logic       fetch_gnt;
    logic       fetch_done_q;
    logic       fetch_done;
    logic [1:0] fetch_lost_q;

    assign fetch_req  = rsv_q[CmpD] && !cmp_req[CmpD] && cmp_req[CmpIf];
    assign fetch_gnt  = fetch_req && cmp_gnt[CmpIf];
    assign fetch_done = hold_new ? 1'b0 : fetch_done_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        fetch_done_q <= 1'b0;
        fetch_lost_q <= '0;
      end else begin
        fetch_done_q <= fetch_done || fetch_gnt;
        if (!fetch_req || fetch_gnt) begin
          fetch_lost_q <= '0;
        end else if (!busy_i && (fetch_lost_q != 2'd3)) begin
          fetch_lost_q <= fetch_lost_q + 2'd1;
        end
      end
    end

    `IDSCP_ASSERT_EXPR(fetch_wait_a,
                       fetch_lost_q <= (fetch_done ? FetchLostMax : FetchLostFirstMax))
  end

endmodule
