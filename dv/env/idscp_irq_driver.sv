// Interrupt source driver. Each transaction raises its source after its delay: an edge source
// pulses for 'width' cycles, a level source stays high until the source's acknowledgement.
// Transactions of one source are serialized (the next waits until the previous one was
// acknowledged, when wait_ack is set, so that no edge is merged with an earlier one); those of
// different sources run in parallel.
class idscp_irq_driver extends idscp_dv_driver #(idscp_irq_txn);

  virtual idscp_irq_if            vif;
  bit                      [63:0] edge_mask        = '0;
  bit                             wait_ack         = 1'b1;
  int unsigned                    ack_timeout      = 5000;
  bit                      [63:0] level_q          = '0;
  bit                      [63:0] busy             = '0;
  longint unsigned                cycle            = 0;
  int unsigned                    raised     [64];
  mailbox #(idscp_irq_txn)        done_mbx;

  function new(string name, virtual idscp_irq_if vif);
    super.new(name);
    this.vif = vif;
    done_mbx = new();
  endfunction

  task one(idscp_irq_txn t);
    int unsigned held = 0;
    bit          acked = 1'b0;
    bit          high = 1'b1;
    t.is_edge = edge_mask[t.src];
    repeat (t.delay) @(posedge vif.clk_i);
    level_q[t.src] = 1'b1;
    vif.src <= level_q;
    t.raise_cycle = cycle;
    raised[t.src]++;
    forever begin
      @(posedge vif.clk_i);
      held++;
      if (vif.ack[t.src] === 1'b1 && !acked) begin
        acked = 1'b1;
        t.ack_cycle = cycle;
      end
      // An edge source pulses for 'width' cycles; a level source holds until acknowledged.
      if (high && (t.is_edge ? (held >= t.width) : acked)) begin
        high = 1'b0;
        level_q[t.src] = 1'b0;
        vif.src <= level_q;
      end
      if (!high && (acked || (t.is_edge && !wait_ack))) break;
      if (held > ack_timeout) begin
        idscp_dv_report::error(name, $sformatf("no acknowledgement: %s", t.convert2string()));
        level_q[t.src] = 1'b0;
        vif.src <= level_q;
        break;
      end
    end
    busy[t.src] = 1'b0;
    void'(done_mbx.try_put(t));
  endtask

  task count_cycles();
    forever begin
      @(posedge vif.clk_i);
      cycle++;
    end
  endtask

  virtual task run();
    idscp_irq_txn t;
    vif.src <= '0;
    fork
      count_cycles();
    join_none
    forever begin
      seq_mbx.get(t);
      while (busy[t.src]) @(posedge vif.clk_i);
      busy[t.src] = 1'b1;
      fork
        automatic idscp_irq_txn tt = t;
        one(tt);
      join_none
    end
  endtask

  function bit idle();
    return (busy == '0) && (seq_mbx.num() == 0);
  endfunction

endclass
