// Interrupt controller best-source selection of one context, in two registered stages.
//
// Stage 1: eligibility of every source (pending, enabled for this context, priority above the
// context's threshold) and, per group of IntcGroupSize sources, the eligible source of highest
// priority, lowest index on a tie: a three-level tree of compare-select over (priority, index),
// registered per group. Stage 2: the same tree over the group winners, registered as best_o.
// best_o therefore describes the state of two cycles before; best_o.valid is the context's
// meip. An ineligible candidate carries priority 0, which no eligible source has.
module idscp_intc_best
  import idscp_intc_pkg::*;
#(
    parameter int unsigned NumSrc = 64
) (
    input  logic                                      clk_i,
    // verilator lint_off SYNCASYNCNET
    input  logic                                      rst_ni,     // also sampled by assertions
    // verilator lint_on SYNCASYNCNET
    input  logic       [   NumSrc-1:0]                pending_i,
    input  logic       [   NumSrc-1:0]                enable_i,   // this context's enables
    input  logic       [   NumSrc-1:0][IntcPrioW-1:0] prio_i,
    input  logic       [IntcPrioW-1:0]                thresh_i,   // this context's threshold
    output intc_best_t                                best_o
);

  `include "idscp_assert.svh"

  localparam int unsigned NumGroups = (NumSrc + IntcGroupSize - 1) / IntcGroupSize;

  `IDSCP_PARAM_CHECK(gen_src_check, (NumSrc >= 1) && (NumSrc <= IntcMaxSrc),
                     "idscp_intc_best: NumSrc must be 1 to 64")

  // Winner of up to eight candidates, index order preserved (lower index on the left).
  function automatic intc_cand_t tree8(intc_cand_t [IntcGroupSize-1:0] cand);
    intc_cand_t [3:0] lvl1;
    intc_cand_t [1:0] lvl2;
    for (int unsigned k = 0; k < 4; k++) begin
      lvl1[k] = intc_better(cand[2*k], cand[2*k+1]);
    end
    for (int unsigned k = 0; k < 2; k++) begin
      lvl2[k] = intc_better(lvl1[2*k], lvl1[2*k+1]);
    end
    return intc_better(lvl2[0], lvl2[1]);
  endfunction

  // ------------------------------------------------------------------------------------------
  // Stage 1: eligibility and group winners
  // ------------------------------------------------------------------------------------------
  intc_cand_t [NumGroups-1:0] group_q;

  for (genvar g = 0; g < NumGroups; g++) begin : gen_group
    intc_cand_t [IntcGroupSize-1:0] cand;

    always_comb begin
      for (int unsigned k = 0; k < IntcGroupSize; k++) begin
        cand[k] = '0;
        if (g * IntcGroupSize + k < NumSrc) begin
          if (pending_i[g*IntcGroupSize+k] && enable_i[g*IntcGroupSize+k] &&
              (prio_i[g*IntcGroupSize+k] > thresh_i)) begin
            cand[k].prio = prio_i[g*IntcGroupSize+k];
          end
          cand[k].idx = IntcSrcIdxW'(g * IntcGroupSize + k);
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        group_q[g] <= '0;
      end else begin
        group_q[g] <= tree8(cand);
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Stage 2: winner of the groups
  // ------------------------------------------------------------------------------------------
  intc_cand_t [IntcGroupSize-1:0] group_cand;
  intc_cand_t                     winner;
  intc_best_t                     best_q;

  always_comb begin
    group_cand = '0;
    for (int unsigned g = 0; g < NumGroups; g++) begin
      group_cand[g] = group_q[g];
    end
  end

  assign winner = tree8(group_cand);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      best_q <= '0;
    end else begin
      best_q.valid <= (winner.prio != '0);
      best_q.idx   <= winner.idx;
    end
  end

  assign best_o = best_q;

  // Any eligible source, for the check that meip follows eligibility two cycles later.
  logic any_eligible;

  always_comb begin
    any_eligible = 1'b0;
    for (int unsigned s = 0; s < NumSrc; s++) begin
      any_eligible |= pending_i[s] && enable_i[s] && (prio_i[s] > thresh_i);
    end
  end

  `IDSCP_ASSERT_KNOWN(BestKnown, best_o)
  `IDSCP_ASSERT(BestFromEligible, best_o.valid |-> $past(any_eligible, 2))
  `IDSCP_ASSERT(BestInRange, best_o.valid |-> (32'(best_o.idx) < NumSrc))

endmodule
