// Random interrupts on random sources of the first num_src, with random delays and widths.
class idscp_irq_rand_seq extends idscp_dv_sequence #(idscp_irq_txn);

  int unsigned num_src = 64;

  function new(string name, mailbox#(idscp_irq_txn) out_mbx, int unsigned num_src);
    super.new(name, out_mbx);
    this.num_src = num_src;
  endfunction

  virtual task body();
    for (int unsigned n = 0; n < num_items; n++) begin
      idscp_irq_txn t = new();
      t.num_src = num_src;
      if (t.randomize() == 0) idscp_dv_report::error(name, "randomize() failed");
      send(t);
    end
  endtask

endclass
