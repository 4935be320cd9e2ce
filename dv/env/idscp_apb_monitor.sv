// Passive APB4 monitor: publishes every completed transfer (PSEL, PENABLE and PREADY high)
// with its read data and error flag.
class idscp_apb_monitor extends idscp_dv_monitor #(idscp_apb_txn);

  virtual idscp_apb_if vif;
  int unsigned         waits = 0;

  function new(string name, virtual idscp_apb_if vif);
    super.new(name);
    this.vif = vif;
  endfunction

  virtual task run();
    forever begin
      @(posedge vif.clk_i);
      if (!vif.rst_ni) continue;
      if (vif.psel && vif.penable && !vif.pready) waits++;
      if (vif.psel && vif.penable && vif.pready) begin
        idscp_apb_txn t = new();
        t.write       = vif.pwrite;
        t.addr        = vif.paddr;
        t.wdata       = vif.pwdata;
        t.strb        = vif.pstrb;
        t.prot        = vif.pprot;
        t.rdata       = vif.prdata;
        t.slverr      = vif.pslverr;
        t.wait_states = waits;
        waits         = 0;
        publish(t);
      end
    end
  endtask

endclass
