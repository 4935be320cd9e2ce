// Signals of the interrupt controller testbench: reset, the register target, sub-cycle source
// pulses (ORed with the interrupt agent's sources), the compute harts' resets and the
// interrupt lines of five contexts (the testbench connects NumCtx of them).
interface tb_intc_if (
    input logic clk_i
);

  import idscp_pkg::*;

  logic                  rst_n;
  logic                  req_valid;
  idscp_reg_req_t        req;
  logic                  req_ready;
  logic                  rsp_valid;
  idscp_reg_rsp_t        rsp;
  logic           [63:0] glitch;  // sub-cycle pulses
  logic           [63:0] pins;  // irq_src_i as driven: agent sources | glitch
  logic           [ 3:0] hart_rst;
  idscp_irq_t            irq                                                  [5];

endinterface
