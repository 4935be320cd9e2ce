// TCM bank background scrubber: read request timer and bounded wait.
//
// While scrub_en_i is set and the bank's zero fill is done, req_o asks the bank's arbiter for
// one scrubber read; after each grant (gnt_i) the next request comes interval_i cycles later
// (0 counts as 1), so an idle bank is read once every interval_i cycles. The read address is
// the sweep counter of the bank (idscp_tcm_sweep), which the bank steps on the same grant. A
// request waits while higher-priority requesters use the bank; after MaxWait denied cycles
// urgent_o rises and the arbiter puts the scrubber first (idscp_tcm_arb), so streaming traffic
// cannot starve it. Clearing scrub_en_i withdraws a request that was not granted. Latency: the
// first request comes in the cycle after scrub_en_i is seen with the fill done. req_o and
// urgent_o are compares of registers only (req_o ANDs the enable, itself a register of system
// control), so they reach the arbiter early.
module idscp_tcm_scrub #(
    parameter int unsigned MaxWait = 16
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    // Configuration and state of the bank
    input  logic        scrub_en_i,   // scrubber on (system control)
    input  logic [15:0] interval_i,   // cycles between two scrubber reads
    input  logic        init_done_i,  // the bank's zero fill is done
    // Arbiter slot
    output logic        req_o,        // a scrubber read is requested
    output logic        urgent_o,     // the request waited MaxWait denied cycles: goes first
    input  logic        gnt_i         // the read is granted in this cycle
);

  `include "idscp_assert.svh"

  `IDSCP_PARAM_CHECK(gen_wait_check, (MaxWait >= 1) && (MaxWait <= 255),
                     "idscp_tcm_scrub: MaxWait must be 1 to 255")

  localparam int unsigned WaitW = $clog2(MaxWait + 1);
  localparam logic [WaitW-1:0] WaitMax = WaitW'(MaxWait);

  logic [     15:0] gap_d;
  logic [     15:0] gap_q;  // cycles left before the next request
  logic [     15:0] gap_load;
  logic [WaitW-1:0] wait_d;
  logic [WaitW-1:0] wait_q;  // denied cycles of the current request

  // Interval minus one, loaded on a grant: the next request comes interval_i cycles after it.
  assign gap_load = (interval_i == '0) ? '0 : (interval_i - 16'd1);

  always_comb begin
    gap_d = gap_q;
    if (!scrub_en_i) begin
      gap_d = '0;
    end else if (gnt_i) begin
      gap_d = gap_load;
    end else if (gap_q != '0) begin
      gap_d = gap_q - 16'd1;
    end
  end

  assign req_o = scrub_en_i && init_done_i && (gap_q == '0);

  // Bounded wait: counts denied cycles of a request, saturating at MaxWait.
  always_comb begin
    wait_d = wait_q;
    if (!req_o || gnt_i) begin
      wait_d = '0;
    end else if (wait_q != WaitMax) begin
      wait_d = wait_q + WaitW'(1);
    end
  end

  assign urgent_o = (wait_q == WaitMax);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gap_q  <= '0;
      wait_q <= '0;
    end else begin
      gap_q  <= gap_d;
      wait_q <= wait_d;
    end
  end

  `IDSCP_ASSERT_EXPR(gnt_needs_req_a, !gnt_i || req_o)
  `IDSCP_ASSERT_EXPR(wait_in_range_a, wait_q <= WaitMax)
  `IDSCP_ASSERT_EXPR(urgent_needs_wait_a, !urgent_o || (wait_q == WaitMax))
  `IDSCP_ASSERT(req_held_a, (req_o && !gnt_i) |=> (req_o || !scrub_en_i))
  `IDSCP_ASSERT_KNOWN(req_known_a, {req_o, urgent_o})
  `IDSCP_ASSERT_KNOWN(gnt_known_a, gnt_i)

endmodule
