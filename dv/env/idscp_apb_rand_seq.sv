// Random APB4 reads and writes in an address range, with random strobes and idle gaps.
class idscp_apb_rand_seq extends idscp_dv_sequence #(idscp_apb_txn);

  bit [31:0] addr_lo;
  bit [31:0] addr_hi;

  function new(string name, mailbox#(idscp_apb_txn) out_mbx, bit [31:0] addr_lo,
               bit [31:0] addr_hi);
    super.new(name, out_mbx);
    this.addr_lo = addr_lo;
    this.addr_hi = addr_hi;
  endfunction

  virtual task body();
    for (int unsigned n = 0; n < num_items; n++) begin
      idscp_apb_txn t = new();
      t.addr_lo = addr_lo;
      t.addr_hi = addr_hi;
      if (t.randomize() == 0) idscp_dv_report::error(name, "randomize() failed");
      send(t);
    end
  endtask

endclass
