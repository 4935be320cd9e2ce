// Signals of the interrupt controller testbench (the register target has its own register-bus
// interface): reset, sub-cycle source
// pulses (ORed with the interrupt agent's sources), the compute harts' resets and the
// interrupt lines of five contexts (the testbench connects NumCtx of them).
interface tb_intc_if (
    input logic clk_i
);

  import idscp_pkg::*;

  logic              rst_n;
  logic       [63:0] glitch;  // sub-cycle pulses
  logic       [63:0] pins;  // irq_src_i as driven: agent sources | glitch
  logic       [ 3:0] hart_rst;
  idscp_irq_t        irq                                                  [5];

endinterface
