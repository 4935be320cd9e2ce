// Interrupt monitor: publishes a transaction for every rising edge of a source line and
// counts the acknowledgements per source.
class idscp_irq_monitor extends idscp_dv_monitor #(idscp_irq_txn);

  virtual idscp_irq_if        vif;
  bit                  [63:0] prev       = '0;
  int unsigned                rises[64];
  int unsigned                acks [64];
  longint unsigned            cycle      = 0;

  function new(string name, virtual idscp_irq_if vif);
    super.new(name);
    this.vif = vif;
  endfunction

  virtual task run();
    forever begin
      @(posedge vif.clk_i);
      cycle++;
      if (!vif.rst_ni) begin
        prev = '0;
        continue;
      end
      for (int unsigned i = 0; i < 64; i++) begin
        if (vif.src[i] === 1'b1 && !prev[i]) begin
          idscp_irq_txn t = new();
          t.src = i;
          t.raise_cycle = cycle;
          rises[i]++;
          publish(t);
        end
        if (vif.ack[i] === 1'b1) acks[i]++;
      end
      prev = vif.src;
    end
  endtask

endclass
