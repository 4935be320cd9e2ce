// Self-test of the APB agent against the trivial completer: random reads and writes with
// strobes over the 16 registers and the error range; every read is checked against a
// reference copy of the registers, every PSLVERR against the address map, and the monitor
// must have seen every transfer.
class test_apb_selftest extends idscp_dv_pkg::idscp_dv_test;

  idscp_dv_pkg::idscp_apb_agent        apb;
  bit                           [31:0] model    [16];
  int unsigned                         num_txns;

  function new(virtual idscp_apb_if vif, int unsigned num_txns);
    super.new("test_apb_selftest");
    this.num_txns = num_txns;
    apb = new("apb", vif);
    env = new("env");
    env.add_agent(apb);
    foreach (model[i]) model[i] = '0;
  endfunction

  virtual task run();
    idscp_dv_pkg::idscp_apb_rand_seq seq;
    idscp_dv_pkg::idscp_apb_txn      t;
    env.start();
    seq = new("apb_seq", apb.driver.seq_mbx, 32'h0, 32'h4C);
    seq.num_items = num_txns;
    fork
      seq.body();
    join_none
    for (int unsigned n = 0; n < num_txns; n++) begin
      apb.driver.done_mbx.get(t);
      void'(check(
          t.slverr == (t.addr >= 32'h40), $sformatf("PSLVERR wrong: %s", t.convert2string())
      ));
      if (t.addr < 32'h40) begin
        if (t.write) begin
          for (int b = 0; b < 4; b++) begin
            if (t.strb[b]) model[t.addr[5:2]][8*b+:8] = t.wdata[8*b+:8];
          end
        end else begin
          void'(check(
              t.rdata == model[t.addr[5:2]],
              $sformatf(
                  "read %08h, expected %08h: %s", t.rdata, model[t.addr[5:2]], t.convert2string())
          ));
        end
      end
    end
    repeat (5) @(posedge apb.driver.vif.clk_i);
    void'(check(
        apb.monitor.published == num_txns,
        $sformatf(
            "monitor saw %0d of %0d", apb.monitor.published, num_txns)
    ));
  endtask

endclass
