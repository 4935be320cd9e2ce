// Checker of the TCM bank arbiter (idscp_tcm_arb): rules and bounds of the TCM subsystem
// page, "Arbitration", written from its text. The fixed group's owed turn, each compute
// requester's starvation count and candidacy and the compute holder's time-out are modelled
// here from the page's rules and the arbiter's ports; the holder is the arbiter's reservation
// register rsv_q (one-hot or zero: the compute requesters, then the scrubber), and the
// arbiter's counts (cnt_q) and time-out count (idle_q) are compared with the model, all three
// connected by name.
// - Counts: each compute requester's count and the holder's time-out follow the page's rules.
// - Holder: granted at its first single-word presentation that comes after its first two
//   cycles as holder, is not busy and does not meet the owed turn; it is denied for the turn
//   at most once per holding.
// - Candidate: a candidate (a starved compute requester, the urgent scrubber) gets the
//   reservation after at most NumCmp holdings of the others.
// - Fixed group: ctrl_d (requester 0) loses at most one non-busy cycle in a row while it
//   requests as a fixed request in a DTCM bank (three with block accesses, PairEn) and two in
//   the ITCM (two compute requesters: grants in the holder's place).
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

  // "the holder is granted at its first such presentation": one presentation.
  localparam logic [2:0] HolderPresMax = 3'd1;
  // "It meets the turn at most once".
  localparam logic [1:0] HolderTurnMax = 2'd1;
  // "after its first two cycles as holder".
  localparam logic [1:0] HoldSettle = 2'd2;
  // "A candidate gets the reservation once the candidates before it in round-robin order have
  // been served: at most NumCmp holdings".
  localparam logic [2:0] CandPassMax = 3'(NumCmp);
  // "ctrl_d loses at most one non-busy cycle in a row while it requests in a DTCM bank (three
  // there with 8-byte block accesses, 8-byte compute accesses) and two in the ITCM".
  localparam logic [2:0] TopLostMax = PairEn ? 3'd3 : ((NumCmp > 1) ? 3'd2 : 3'd1);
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
  logic               hold_req;  // the holder presents
  logic               hold_pair;  // the compute holder presents a block access
  logic               hold_gnt;  // the holder is granted
  logic               other_gnt;  // a compute or scrubber grant
  logic               fixed_gnt;

  assign cmp_req     = req_i[NumHigh+:NumCmp];
  assign cmp_gnt     = gnt_o[NumHigh+:NumCmp];
  assign any_cmp     = |cmp_req;
  assign scrub_req   = req_i[NumReq-1];
  assign pair        = PairEn && pair_i && any_cmp;
  assign rsv_cmp_vec = rsv_q[NumCmp-1:0];
  assign rsv_cmp     = |rsv_cmp_vec;
  // "while a compute requester holds the reservation, the bank grants no fixed request that
  // would make the bank busy two cycles later ... Such a request is not a fixed request for the
  // rules below in that cycle and waits."
  assign fixed_part  = req_i[NumHigh-1:0] & ~(rmw_i &{NumHigh{rsv_cmp}});
  assign any_fixed   = |fixed_part;
  assign hold_req    = |(rsv_q &{scrub_req, cmp_req});
  assign hold_pair   = pair && rsv_cmp;
  assign hold_gnt    = |(rsv_q & gnt_o[NumReq-1:NumHigh]);
  assign other_gnt   = |gnt_o[NumReq-1:NumHigh];
  assign fixed_gnt   = |gnt_o[NumHigh-1:0];

  // ------------------------------------------------------------------------------------------
  // The fixed group's turn: "a grant of the holder that beats a fixed request owes the fixed
  // group a turn, which the next fixed-group grant in a cycle where a compute or scrubber
  // request competes pays"; with block accesses, "a bank that is owed its fixed group's turn,
  // is not busy and has no fixed request forfeits the turn" in a cycle where the block access
  // requests. Only a holder can beat a fixed request (the arbiter's own assertion), so any
  // compute or scrubber grant over a fixed request owes the turn here.
  // ------------------------------------------------------------------------------------------
  logic turn_q;
  logic turn_d;
  logic turn_against;  // the owed turn stands against the holder in this cycle

  always_comb begin
    turn_d = turn_q;
    if (other_gnt && any_fixed) begin
      turn_d = 1'b1;
    end else if ((fixed_gnt && (any_cmp || scrub_req)) || (pair && !any_fixed && !busy_i)) begin
      turn_d = 1'b0;
    end
  end

  // "the holder, if it requests, unless the fixed group's turn is owed and a fixed request is
  // present".
  assign turn_against = turn_q && any_fixed;

  // ------------------------------------------------------------------------------------------
  // Holdings. A holding starts in a cycle where the holder register names a requester it did
  // not name in the cycle before, or after the cycle in which the holder was granted (the grant
  // releases it). hold_age is the cycle of the holding (saturating at HoldSettle); hold_pres_q
  // counts the holder's presentations of this holding to which the holder bound applies,
  // hold_turn_q those denied for the owed turn, before this cycle.
  // ------------------------------------------------------------------------------------------
  logic [NumCmp:0] rsv_prev_q;
  logic            hold_gnt_prev_q;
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
  // (its count is then cleared)". A requester is a candidate when its count is at or above L,
  // L = starve_limit (0 taken as 1), decided at the end of the cycle before ("a new
  // starve_limit applies from the cycle after it is presented"). The scrubber is a candidate
  // "while its read is urgent": in the cycle after one in which its urgent read was not
  // granted. cand_pass_q counts, per candidate (compute requesters, then the scrubber), the
  // holdings of others that started while it was a candidate.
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

  assign limit   = (starve_limit_i == '0) ? 8'd1 : starve_limit_i;
  assign idle    = hold_new ? '0 : idle_ref_q;
  assign timeout = rsv_cmp && !hold_req && (idle == IdleLast);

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
  // ctrl_d's lost cycles: non-busy cycles in a row in which it takes part and is not granted;
  // a busy cycle leaves the count unchanged, a cycle without its fixed request or with its
  // grant clears it.
  // ------------------------------------------------------------------------------------------
  logic [2:0] top_lost_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_q          <= 1'b0;
      rsv_prev_q      <= '0;
      hold_gnt_prev_q <= 1'b0;
      hold_age_q      <= '0;
      hold_pres_q     <= '0;
      hold_turn_q     <= '0;
      cnt_ref_q       <= '0;
      cand_q          <= '0;
      cand_pass_q     <= '0;
      idle_ref_q      <= '0;
      top_lost_q      <= '0;
    end else begin
      turn_q          <= turn_d;
      rsv_prev_q      <= rsv_q;
      hold_gnt_prev_q <= hold_gnt;
      hold_age_q      <= (hold_age == HoldSettle) ? HoldSettle : hold_age + 2'd1;
      hold_pres_q     <= (hold_qual && (hold_pres != 2'd3)) ? hold_pres + 2'd1 : hold_pres;
      hold_turn_q     <= (hold_turn_lost && (hold_turn != 2'd3)) ? hold_turn + 2'd1 : hold_turn;
      cnt_ref_q       <= cnt_d;
      for (int unsigned c = 0; c < NumCmp; c++) begin
        cand_q[c] <= cnt_d[c] >= limit;
      end
      cand_q[NumCmp] <= scrub_urgent_i && scrub_req && !gnt_o[NumReq-1];
      cand_pass_q <= cand_pass;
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
    end
  end

  // "A holder is granted at its first presentation that comes after its first two cycles as
  // holder ..., does not meet the owed turn and does not meet a busy cycle": the
  // HolderPresMax-th such presentation of a holding (hold_pres_nr, counted from 1) is granted.
  `IDSCP_ASSERT_EXPR(holder_granted_a, !(hold_qual && (hold_pres_nr >= HolderPresMax) && !hold_gnt))
  // "It meets the turn at most once".
  `IDSCP_ASSERT_EXPR(holder_turn_once_a, hold_turn_q <= HolderTurnMax)
  // "So ctrl_d loses at most one non-busy cycle in a row while it requests in a DTCM bank ...
  // and two in the ITCM".
  `IDSCP_ASSERT_EXPR(ctrl_d_lost_a, top_lost_q <= TopLostMax)

endmodule
