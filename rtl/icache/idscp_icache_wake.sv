// Instruction cache wake: one ic_wake pulse per not-served response, once the hart may retry.
//
// not_served_i[h] (C1, the response cycle) sets the hart's wait, with its line and whether the
// fetch was of the memory window (not_served_mem_i). An ITCM wait ends in the first cycle after
// the response in which the hart's ITCM entry does not wait (itcm_wait_i). A memory-window wait
// ends when the hart's refill engine is free, no refill fetches the line, a way of the line's
// set is free of refills and no invalidation walk runs: the retry can then hit or allocate.
// wake_o comes at the earliest one cycle after the response, never in it, and is combinational
// from registered state and the engine state. hart_cancel_i[h] (level) drops the wait and holds
// wake_o[h] low. wake_pend_o[h]: a wake of the hart is pending (for the hart's idle flag).
module idscp_icache_wake
  import idscp_icache_pkg::*;
#(
    parameter int unsigned NumHarts = 4,
    parameter int unsigned Ways = 2,
    parameter int unsigned Sets = 256,
    // Derived, do not override
    parameter int unsigned IdxW = $clog2(Sets),
    parameter int unsigned WayW = (Ways > 1) ? $clog2(Ways) : 1
) (
    input logic clk_i,
    input logic rst_ni,
    // Lookup, C1: responses with hit = 0
    input logic [NumHarts-1:0] not_served_i,  // one-hot or zero: the response's hart
    input logic not_served_mem_i,  // the fetch was of the memory window
    input logic [31:LineOffW] c1_line_i,
    // Blocking state
    input logic walk_i,  // invalidation walk runs
    input logic [NumHarts-1:0] eng_busy_i,
    input logic [NumHarts-1:0][31:LineOffW] eng_line_i,
    input logic [NumHarts-1:0][WayW-1:0] eng_way_i,
    // Hart control and front end
    input logic [NumHarts-1:0] hart_cancel_i,  // level: drop the hart's wait
    input logic [NumHarts-1:0] itcm_wait_i,  // the hart's ITCM entry waits for the TCM
    output logic [NumHarts-1:0] wake_o,  // the hart may retry
    output logic [NumHarts-1:0] wake_pend_o
);

  `include "idscp_assert.svh"

  `IDSCP_PARAM_CHECK(gen_ways_check, (Ways == 1) || (Ways == 2),
                     "idscp_icache_wake: Ways must be 1 or 2")
  `IDSCP_PARAM_CHECK(gen_harts_check, (NumHarts >= 1) && (NumHarts <= 4),
                     "idscp_icache_wake: NumHarts must be 1 to 4")

  logic [NumHarts-1:0]              wake_pend_q;
  logic [NumHarts-1:0]              wake_mem_q;  // blocked by a refill or the walk
  logic [NumHarts-1:0][31:LineOffW] wake_line_q;
  logic [NumHarts-1:0]              wake_ready;
  logic [NumHarts-1:0][   Ways-1:0] wake_filling;  // ways of the waiting line's set refilling

  always_comb begin
    for (int unsigned h = 0; h < NumHarts; h++) begin
      wake_ready[h]   = !eng_busy_i[h] && !walk_i;
      wake_filling[h] = '0;
      for (int unsigned k = 0; k < NumHarts; k++) begin
        if (eng_busy_i[k] && (eng_line_i[k] == wake_line_q[h])) begin
          wake_ready[h] = 1'b0;
        end
        if (eng_busy_i[k] && (eng_line_i[k][LineOffW+:IdxW] == wake_line_q[h][LineOffW+:IdxW]))
        begin
          wake_filling[h] = wake_filling[h] | (Ways'(1) << eng_way_i[k]);
        end
      end
      if (&wake_filling[h]) begin
        wake_ready[h] = 1'b0;
      end
      wake_o[h] = wake_pend_q[h] && (wake_mem_q[h] ? wake_ready[h] : !itcm_wait_i[h]) &&
                  !hart_cancel_i[h];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wake_pend_q <= '0;
      wake_mem_q  <= '0;
    end else begin
      for (int unsigned h = 0; h < NumHarts; h++) begin
        if (hart_cancel_i[h]) begin
          wake_pend_q[h] <= 1'b0;
        end else if (not_served_i[h]) begin
          wake_pend_q[h] <= 1'b1;
          wake_mem_q[h]  <= not_served_mem_i;
        end else if (wake_o[h]) begin
          wake_pend_q[h] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned h = 0; h < NumHarts; h++) begin
      if (not_served_i[h]) begin
        wake_line_q[h] <= c1_line_i;
      end
    end
  end

  assign wake_pend_o = wake_pend_q;

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
  `IDSCP_ASSERT(NotServedOneHot, $onehot0(not_served_i))
  `IDSCP_ASSERT(NoWakeWhileCancelled, (wake_o & hart_cancel_i) == '0)
  `IDSCP_ASSERT_KNOWN(WakeKnown, wake_o)
  `IDSCP_ASSERT_KNOWN(WakePendKnown, wake_pend_o)

  // Every not-served answer leaves a wake pending, even when an older wake fires with it.
  for (genvar gh = 0; gh < NumHarts; gh++) begin : gen_wake_assert
    `IDSCP_ASSERT(WakePendsAfterNotServed,
                  (not_served_i[gh] && !hart_cancel_i[gh]) |=> wake_pend_q[gh])
  end

endmodule
