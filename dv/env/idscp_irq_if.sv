// Interrupt source lines into the interrupt controller, and per-source acknowledgements from
// whatever services them in the testbench (a level source drops after its acknowledgement).
interface idscp_irq_if (
    input logic clk_i,
    input logic rst_ni
);

  `include "idscp_assert.svh"

  logic [63:0] src;  // interrupt sources, driven by the agent
  logic [63:0] ack;  // one-cycle acknowledgement per source, driven by the servicing side

  `IDSCP_ASSERT_KNOWN(a_src_known, src)

endinterface
