// APB4 requester driver: setup phase (PSEL), access phase (PENABLE) held until PREADY, then
// the transfer's read data and PSLVERR are stored in the transaction. Idle cycles between
// transfers come from the transaction.
class idscp_apb_driver extends idscp_dv_driver #(idscp_apb_txn);

  virtual idscp_apb_if     vif;
  mailbox #(idscp_apb_txn) done_mbx;
  int unsigned             max_wait  = 1000;

  function new(string name, virtual idscp_apb_if vif);
    super.new(name);
    this.vif = vif;
    done_mbx = new();
  endfunction

  task drive_idle();
    vif.psel    <= 1'b0;
    vif.penable <= 1'b0;
    vif.pwrite  <= 1'b0;
    vif.paddr   <= '0;
    vif.pwdata  <= '0;
    vif.pstrb   <= '0;
    vif.pprot   <= '0;
  endtask

  // Performs one transfer; returns after the access phase completed.
  task do_txn(idscp_apb_txn t);
    repeat (t.idle_cycles) @(posedge vif.clk_i);
    vif.psel    <= 1'b1;
    vif.penable <= 1'b0;
    vif.pwrite  <= t.write;
    vif.paddr   <= t.addr;
    vif.pwdata  <= t.wdata;
    vif.pstrb   <= t.strb;
    vif.pprot   <= t.prot;
    @(posedge vif.clk_i);
    vif.penable <= 1'b1;
    t.wait_states = 0;
    forever begin
      @(posedge vif.clk_i);
      if (!vif.rst_ni) break;
      if (vif.pready) break;
      t.wait_states++;
      if (t.wait_states > max_wait) begin
        idscp_dv_report::error(name, $sformatf("PREADY never came: %s", t.convert2string()));
        break;
      end
    end
    t.rdata  = vif.prdata;
    t.slverr = vif.pslverr;
    drive_idle();
    void'(done_mbx.try_put(t));
  endtask

  virtual task run();
    idscp_apb_txn t;
    drive_idle();
    forever begin
      seq_mbx.get(t);
      do_txn(t);
    end
  endtask

endclass
