// Test emu_latency: the unit's part of the 6-cycle target ("Meeting the 6-cycle target"). An
// uncorrectable DTCM event at the input in cycle E: ferr is low in E + 1 and high in E + 2;
// a STATUS read accepted in E + 2 shows no record and one accepted in E + 3 shows it valid,
// with REC_SOURCE read in E + 3 giving its source and severity; the uncorrectable SoC output
// follows from the registered banks. The same for a fatal event. Prints one line.
class test_emu_latency extends emu_test_base;

  function new(emu_env env_e);
    super.new("emu_latency", env_e);
  endfunction

  task one(int i, idscp_pkg::idscp_err_src_e src, idscp_pkg::idscp_err_sev_e sev);
    idscp_reg_txn t2;
    idscp_reg_txn t3;
    idscp_reg_txn t4;
    longint unsigned e_cyc;
    longint unsigned soc_cyc = 0;
    clear_all();
    wait_cycles(4);
    e_cyc = env_e.cyc + 5;
    event_at(5, i, src, sev);
    t2 = new(idscp_pkg::SrcCtrl, 2'd0, 16'(OffStatus), 1'b0, '0);
    t2.not_before = e_cyc + 2;
    t3 = new(idscp_pkg::SrcCtrl, 2'd0, 16'(OffStatus), 1'b0, '0);
    t3.not_before = e_cyc + 3;
    t4 = new(idscp_pkg::SrcCtrl, 2'd0, 16'(OffRec), 1'b0, '0);
    t4.not_before = e_cyc + 4;
    env_e.reg_drv.add(t2);
    env_e.reg_drv.add(t3);
    env_e.reg_drv.add(t4);
    while (env_e.cyc <= e_cyc + 8) begin
      @(negedge vif.clk_i);
      if (env_e.cyc == e_cyc + 1) void'(check(vif.irq.ferr === 1'b0, "ferr high at E + 1"));
      if (env_e.cyc == e_cyc + 2) void'(check(vif.irq.ferr === 1'b1, "ferr low at E + 2"));
      if (soc_cyc == 0 && (sev == idscp_pkg::SevFatal ? vif.err_fatal : vif.err_unc) === 1'b1) begin
        soc_cyc = env_e.cyc;
      end
    end
    while (!t4.done) @(posedge vif.clk_i);
    void'(check(t2.acc_cycle == e_cyc + 2 && t3.acc_cycle == e_cyc + 3, "reads not at E + 2/3"));
    void'(check(t2.rdata[0] == 1'b0, "record valid at E + 2"));
    void'(check(t3.rdata[0] == 1'b1, "record not valid at E + 3"));
    void'(check(
        t4.rdata == ((32'(1) << 31) | (32'(sev) << 8) | 32'(src)),
        $sformatf(
            "REC_SOURCE %08h", t4.rdata)
    ));
    void'(check(soc_cyc != 0, "SoC output never rose"));
    idscp_dv_report::info(name, $sformatf(
                          {
                            "%s event at input %0d in cycle E: ferr at E + %0d, record readable ",
                            "at E + 3, SoC output at E + %0d"
                          },
                          sev.name(),
                          i,
                          env_e.ferr_rise - e_cyc,
                          soc_cyc - e_cyc
                          ));
  endtask

  virtual task run();
    env_e.reg_drv.idle_pct = 0;
    one(1, idscp_pkg::ErrSrcDtcm, idscp_pkg::SevUncorrectable);
    one(int'(ni) - 1, idscp_pkg::ErrSrcWatchdog, idscp_pkg::SevFatal);
  endtask

endclass
