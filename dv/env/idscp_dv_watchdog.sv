// Cycle watchdog of every testbench: prints the verdict line TEST FAILED and ends the
// simulation when the test has not finished within max_cycles cycles of clk_i (plusarg
// +max_cycles=<n> overrides the default).
module idscp_dv_watchdog #(
    parameter longint unsigned DefaultMaxCycles = 1_000_000
) (
    input logic clk_i
);

  longint unsigned max_cycles;
  longint unsigned cycles;

  initial begin
    max_cycles = DefaultMaxCycles;
    void'($value$plusargs("max_cycles=%d", max_cycles));
    cycles = 0;
  end

  always @(posedge clk_i) begin
    cycles <= cycles + 1;
    if (cycles >= max_cycles) begin
      $display("TEST FAILED: watchdog: no end of test after %0d cycles", cycles);
      $finish;
    end
  end

endmodule
