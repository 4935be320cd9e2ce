// Checker of the TCM bank arbiter (idscp_tcm_arb): rules and bounds of the TCM subsystem
// page, "Arbitration", written from its text. The two turns, the counts, candidacy, the time-out
// and "in a compute holder's place" (the ITCM's other compute requester holds, or for cmp_if
// cmp_d held a DTCM bank in the cycle before: ext_hold_i, registered here; never while the
// scrubber holds) are modelled from the page and the ports; rsv_q, cnt_q and idle_q are the
// arbiter's reservation, counts and time-out count, connected by name.
// - Rules: counts, time-out, cmp_rsv_o; the reservation kept until the holder's grant, time-out
//   or the scrubber's withdrawal; only the holder or a grant in its place beats a fixed request,
//   the holder turn binding both, the place turn (owed by any compute grant over a fixed request
//   that is not the holder's) the latter only; while the ITCM's compute holder does not request,
//   a requester in its place granted before the fixed and compute groups unless a turn and a
//   fixed request stand against it.
// - Holder: granted at its first single-word presentation after its first two cycles as holder
//   that is not busy and does not meet the holder turn, which it meets at most once; a
//   candidate reserved after at most NumCmp holdings of the others.
// - In a holder's place: at most one non-busy denied cycle in a row; a cmp_if fetch while cmp_d
//   holds the ITCM or a DTCM bank waits at most 2 + B (3 + B the first), B its busy cycles.
// - ctrl_d loses at most 1 non-busy cycle in a row (DTCM), 3 (PairEn), 2 (ITCM); the fixed
//   group, while no holder requests, at most one contested cycle in a row.
// Formal harness (immediate) and unit testbench (concurrent), through IDSCP_ASSERT_EXPR.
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
    // Other banks' compute holdings (per compute requester; the page's rule uses cmp_if's only)
    // and this bank's own, a register.
    input logic [ NumCmp-1:0]      ext_hold_i,
    input logic                    cmp_rsv_o,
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
  // "a requester in a compute holder's place presented in every cycle is denied in at most one
  // non-busy cycle in a row".
  localparam logic [1:0] PlaceLostMax = 2'd1;
  // "The ITCM's fixed group still gets at least every other contested cycle".
  localparam logic [1:0] FixedLostMax = 2'd1;
  // "waits at most 2 + B cycles (3 + B for the first of the holding ...)": B busy cycles, the
  // grant and one non-busy denied cycle (two for the first fetch of the holding).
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
  logic               hold_cmp_req;  // the compute holder presents
  logic               hold_pair;  // the compute holder presents a block access
  logic               hold_gnt;  // the holder is granted
  logic               ext_hold_q;  // cmp_d held a DTCM bank's reservation in the cycle before
  logic [ NumCmp-1:0] in_place;  // per compute requester: in a compute holder's place
  logic [ NumCmp-1:0] place_vec;  // requests in the place while the compute holder does not
  logic               place_req;  // some requester in the place requests, the holder does not
  logic               place_gnt;  // a grant in a compute holder's place
  logic               cmp_gnt_not_hold;  // a compute grant that is not the holder's
  logic               other_gnt;  // a compute or scrubber grant
  logic               fixed_gnt;
  logic               unused_ext_hold;

  assign cmp_req          = req_i[NumHigh+:NumCmp];
  assign cmp_gnt          = gnt_o[NumHigh+:NumCmp];
  assign any_cmp          = |cmp_req;
  assign scrub_req        = req_i[NumReq-1];
  assign pair             = PairEn && pair_i && any_cmp;
  assign rsv_cmp_vec      = rsv_q[NumCmp-1:0];
  assign rsv_cmp          = |rsv_cmp_vec;
  assign rsv_scrub        = rsv_q[NumCmp];
  // "while a compute requester holds the reservation, the bank grants no fixed request that
  // would make the bank busy two cycles later ... Such a request is not a fixed request for the
  // rules below in that cycle and waits."
  assign fixed_part       = req_i[NumHigh-1:0] & ~(rmw_i &{NumHigh{rsv_cmp}});
  assign any_fixed        = |fixed_part;
  assign hold_req         = |(rsv_q &{scrub_req, cmp_req});
  assign hold_cmp_req     = |(rsv_cmp_vec & cmp_req);
  assign hold_pair        = pair && rsv_cmp;
  assign hold_gnt         = |(rsv_q & gnt_o[NumReq-1:NumHigh]);
  assign other_gnt        = |gnt_o[NumReq-1:NumHigh];
  assign fixed_gnt        = |gnt_o[NumHigh-1:0];
  assign cmp_gnt_not_hold = (|cmp_gnt) && !hold_gnt;
  // Only the last compute slot's ext_hold_i (cmp_if) is named by the page.
  assign unused_ext_hold  = ^ext_hold_i;

  // "A compute requester of the ITCM is in a compute holder's place in a cycle in which the
  // ITCM's other compute requester holds the ITCM's reservation, and cmp_if also in a cycle
  // that follows one in which cmp_d held a DTCM bank's reservation ...; never while the ITCM's
  // scrubber holds." A DTCM bank has one compute requester, so none is ever in the place there;
  // the holder is not in its own place. "In such a cycle, unless the ITCM's compute holder
  // requests, a requester in its place that requests goes before the fixed group and the rest
  // of the compute group".
  for (genvar c = 0; c < NumCmp; c++) begin : gen_place
    logic other_holds;  // another compute requester of this bank holds
    logic ext_place;  // cmp_if, after a cycle in which cmp_d held a DTCM bank

    assign other_holds = |(rsv_cmp_vec & ~(NumCmp'(1) << c));
    assign ext_place   = (NumCmp > 1) && (c == NumCmp - 1) && ext_hold_q;
    assign in_place[c] = !rsv_q[c] && !rsv_scrub && (other_holds || ext_place);
  end

  assign place_vec = in_place & cmp_req & {NumCmp{!hold_cmp_req}};
  assign place_req = |place_vec;
  assign place_gnt = |(place_vec & cmp_gnt);

  // ------------------------------------------------------------------------------------------
  // The fixed group's two turns: "A grant of the holder that beats a fixed request owes the
  // holder turn; a grant in the holder's place that beats a fixed request owes the place turn.
  // The next fixed-group grant in a cycle where a compute or scrubber request competes pays
  // both"; with block accesses, "a bank that is owed its fixed group's turn, is not busy and
  // has no fixed request forfeits the turn" in a cycle where the block access requests. "The
  // holder turn binds the holder and grants in its place; the place turn binds only grants in
  // the holder's place." The place turn is owed by any compute grant over a fixed request that
  // is not the holder's: only grants in the place may be one (beat_fixed_a).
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
    if (cmp_gnt_not_hold && any_fixed) begin
      place_turn_d = 1'b1;
    end else if (turn_pay) begin
      place_turn_d = 1'b0;
    end
  end

  // "the holder, if it requests, unless the holder turn is owed and a fixed request is
  // present"; "a compute requester in a compute holder's place (ITCM), unless a turn (either) is
  // owed and a fixed request is present".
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
  // (its count is then cleared)"; a grant in a compute holder's place "does not reset a
  // holder's time-out". A requester is a candidate when its count is at or above L, L =
  // starve_limit (0 taken as 1), decided at the end of the cycle before ("a new starve_limit
  // applies from the cycle after it is presented"). The scrubber is a candidate "while its read
  // is urgent": in the cycle after one in which its urgent read was not granted. cand_pass_q
  // counts, per candidate (compute requesters, then the scrubber), the holdings of others that
  // started while it was a candidate.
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
  // the scrubber when it withdraws its request"; a grant in its place "does not release a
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
  // clears it. In a compute holder's place, per compute requester: non-busy cycles in which it
  // is in the place and requests, the ITCM's compute holder does not request, and it is not
  // granted; a busy cycle leaves the count unchanged, any other cycle (not in the place, no
  // request, the holder's request, its grant) clears it. The fixed group: contested cycles
  // (not busy, a fixed request that takes part and a compute or scrubber request) in which it is
  // not granted; a cycle where a holder requests or the fixed group wins a contested cycle clears
  // the count, other cycles leave it unchanged.
  // ------------------------------------------------------------------------------------------
  logic                   contested;
  logic [       2:0]      top_lost_q;
  logic [NumCmp-1:0][1:0] place_lost_q;
  logic [       1:0]      fixed_lost_q;

  assign contested = !busy_i && any_fixed && (any_cmp || scrub_req);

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
      fixed_lost_q    <= '0;
      ext_hold_q      <= 1'b0;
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
      for (int unsigned c = 0; c < NumCmp; c++) begin
        if (!place_vec[c] || cmp_gnt[c]) begin
          place_lost_q[c] <= '0;
        end else if (!busy_i && (place_lost_q[c] != 2'd3)) begin
          place_lost_q[c] <= place_lost_q[c] + 2'd1;
        end
      end
      if (hold_req || (contested && fixed_gnt)) begin
        fixed_lost_q <= '0;
      end else if (contested && (fixed_lost_q != 2'd3)) begin
        fixed_lost_q <= fixed_lost_q + 2'd1;
      end
      ext_hold_q <= ext_hold_i[NumCmp-1];
    end
  end

  // ------------------------------------------------------------------------------------------
  // Rules.
  // ------------------------------------------------------------------------------------------
  // The reservation changes only where the page releases it.
  `IDSCP_ASSERT_EXPR(rsv_keep_a, !rsv_kept_q || (rsv_q == rsv_prev_q))
  // cmp_rsv_o, the register another bank's place term reads: a compute requester holds.
  `IDSCP_ASSERT_EXPR(cmp_rsv_a, cmp_rsv_o == rsv_cmp)
  // "only the holder and a requester in its place beat a fixed request".
  `IDSCP_ASSERT_EXPR(beat_fixed_a, !(other_gnt && any_fixed) || hold_gnt || place_gnt)
  // "The holder turn binds the holder": no grant of the holder over a fixed request while the
  // holder turn is owed.
  `IDSCP_ASSERT_EXPR(holder_turn_bind_a, !(hold_gnt && turn_against))
  // The holder turn and the place turn bind grants in the holder's place.
  `IDSCP_ASSERT_EXPR(place_turn_bind_a, !(place_gnt && place_against))
  // "2. a compute requester in a compute holder's place (ITCM), unless a turn (either) is owed
  // and a fixed request is present", in a cycle that is not busy and where the compute holder
  // does not request: the requester in the place is granted, not another compute requester.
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
  // "While the ITCM's compute holder does not request, a requester in a compute holder's place
  // presented in every cycle is denied in at most one non-busy cycle in a row".
  for (genvar c = 0; c < NumCmp; c++) begin : gen_place_lost
    `IDSCP_ASSERT_EXPR(place_lost_a, place_lost_q[c] <= PlaceLostMax)
  end
  // "So ctrl_d loses at most one non-busy cycle in a row while it requests in a DTCM bank (three
  // there with 8-byte block accesses) and two in the ITCM".
  `IDSCP_ASSERT_EXPR(ctrl_d_lost_a, top_lost_q <= TopLostMax)
  // "The ITCM's fixed group still gets at least every other contested cycle" while grants in a
  // compute holder's place go: in cycles where no holder requests ("after a grant in the
  // holder's place beats it, the next contested cycle goes to the fixed group or to a holder").
  `IDSCP_ASSERT_EXPR(fixed_every_other_a, fixed_lost_q <= FixedLostMax)

  // ------------------------------------------------------------------------------------------
  // "a fetch that cmp_d's replay needs through cmp_if while cmp_d holds the ITCM's or a DTCM
  // bank's reservation waits at most 2 + B cycles (3 + B for the first of the holding, which may
  // have been presented before it; in the cycle after a DTCM holding starts it is not yet in the
  // holder's place), B the ITCM's busy cycles it meets ...; add the ITCM scrubber's holding
  // (4 + E) where it comes first." cmp_d holds the ITCM (rsv_q) or a DTCM bank (ext_hold_i, that
  // bank's register, in this cycle). A fetch is cmp_if's presentations in a row while cmp_d
  // holds, the ITCM's compute holder cmp_d does not request ("While the ITCM's compute holder
  // does not request") and the ITCM's scrubber does not hold (its holding comes before the
  // bound), up to its grant; busy_i is free in the formal harness, so every busy cycle is one of
  // B. fetch_lost_q counts the fetch's non-busy denied cycles before this one, fetch_done_q
  // whether a fetch was granted earlier in the holding. A holding starts where a DTCM holding
  // of cmp_d starts (ext_hold_i rises) or an ITCM holding of cmp_d starts, also where it follows
  // the other without a gap.
  // ------------------------------------------------------------------------------------------
  if (NumCmp > 1) begin : gen_fetch
    localparam int unsigned CmpD = 0;  // compute requesters of the ITCM: cmp_d, cmp_if
    localparam int unsigned CmpIf = 1;

    logic       cmp_d_hold;  // cmp_d holds the ITCM's or a DTCM bank's reservation
    logic       hold_first;  // a holding of cmp_d starts in this cycle
    logic       fetch_req;
    logic       fetch_gnt;
    logic       fetch_done_q;
    logic       fetch_done;
    logic [1:0] fetch_lost_q;

    assign cmp_d_hold = rsv_q[CmpD] || ext_hold_i[CmpIf];
    assign hold_first = (ext_hold_i[CmpIf] && !ext_hold_q) || (rsv_q[CmpD] && hold_new);
    assign fetch_req  = cmp_d_hold && cmp_req[CmpIf] && !(rsv_q[CmpD] && cmp_req[CmpD]) &&
                        !rsv_scrub;
    assign fetch_gnt = fetch_req && cmp_gnt[CmpIf];
    assign fetch_done = hold_first ? 1'b0 : fetch_done_q;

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
