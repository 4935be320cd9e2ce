// Trivial interrupt servicer for the interrupt agent's self-test: edge sources (edge_mask) are
// latched on their rising edge, level sources are pending while high; every few cycles the
// lowest pending source is claimed with a one-cycle acknowledgement, which clears a latched
// edge. claims[i] counts the claims of source i.
module tb_irq_responder (
    idscp_irq_if irq,
    input logic [63:0] edge_mask
);

  logic        [63:0] prev;
  logic        [63:0] edge_pend;
  logic        [63:0] pending;
  int unsigned        claims    [64];
  int unsigned        gap;
  logic               ack_busy;

  initial begin
    prev      = '0;
    edge_pend = '0;
    irq.ack   = '0;
    gap       = 0;
    ack_busy  = 1'b0;
    for (int i = 0; i < 64; i++) claims[i] = 0;
  end

  always_comb begin
    pending = edge_pend | (irq.src & ~edge_mask);
  end

  always @(posedge irq.clk_i) begin
    logic [63:0] ack_next;
    logic [63:0] edge_next;
    ack_next  = '0;
    edge_next = edge_pend | (irq.src & ~prev & edge_mask);
    prev <= irq.src;
    if (!irq.rst_ni) begin
      edge_next = '0;
    end else if (gap != 0) begin
      gap <= gap - 1;
    end else if (!ack_busy && pending != '0) begin
      for (int i = 0; i < 64; i++) begin
        if (pending[i]) begin
          ack_next[i]  = 1'b1;
          edge_next[i] = 1'b0;
          claims[i] <= claims[i] + 1;
          break;
        end
      end
      gap <= $urandom_range(5);
    end
    // A level source drops in the cycle after its acknowledgement: wait one cycle more before
    // the next claim so that it is not claimed twice.
    ack_busy  <= (ack_next != '0);
    irq.ack   <= ack_next;
    edge_pend <= edge_next;
  end

endmodule
