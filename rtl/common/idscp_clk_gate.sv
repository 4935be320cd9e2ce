// Integrated clock gate, behavioural model of a latch-based cell.
//
// The enable (en_i or test_en_i) is captured by a latch that is transparent while clk_i is
// low and holds while clk_i is high, so clk_o = clk_i & latched enable cannot glitch when the
// enable changes during the high phase. en_i must meet setup to the rising edge of clk_i, as
// for a flop. test_en_i forces the clock on during scan. No latency: clk_o is clk_i gated.
// The asap7 flow replaces this model with the library's clock-gating cell.
module idscp_clk_gate (
    input  logic clk_i,      // clock in
    input  logic en_i,       // functional enable, sampled while clk_i is low
    input  logic test_en_i,  // scan enable: clock always on
    output logic clk_o       // gated clock
);

  `include "idscp_assert.svh"

  logic en_latch;

  always_latch begin
    if (!clk_i) begin
      en_latch = en_i || test_en_i;
    end
  end

  assign clk_o = clk_i && en_latch;

  `IDSCP_ASSERT_KNOWN(EnKnown, en_i, clk_i, 1'b1)
  `IDSCP_ASSERT_KNOWN(TestEnKnown, test_en_i, clk_i, 1'b1)

endmodule
