// Test emu_bank_full: the banks filled with correctable records; an uncorrectable event then
// overwrites the lowest-index correctable record (STATUS.OVERFLOW set, the SoC output rises),
// a fatal event the next lowest record of lower severity, until every bank holds an
// uncorrectable or fatal record; a further uncorrectable event is lost and counts in
// REC_OVERFLOW of the lowest bank with its source, and a correctable event with full banks
// is lost the same way. Each step is checked on the records read back.
class test_emu_bank_full extends emu_test_base;

  function new(emu_env env_e);
    super.new("emu_bank_full", env_e);
  endfunction

  task expect_rec(int b, idscp_pkg::idscp_err_src_e src, idscp_pkg::idscp_err_sev_e sev,
                  int unsigned ovf, string what);
    bit [31:0] rec[6];
    read_rec(b, rec);
    void'(check(
        rec[0] == ((32'(1) << 31) | (32'(sev) << 8) | 32'(src)) && rec[5] == ovf,
        $sformatf(
            "%s: bank %0d source word %08h overflow %0d, expected %s %s %0d",
            what,
            b,
            rec[0],
            rec[5],
            src.name(),
            sev.name(),
            ovf)
    ));
  endtask

  virtual task run();
    bit [31:0] v;
    env_e.reg_drv.idle_pct = 0;
    // Correctable records in every bank (ITCM, input 0), one per cycle.
    for (int b = 0; b < int'(nb); b++)
      event_at(2 * b, 0, idscp_pkg::ErrSrcItcm, idscp_pkg::SevCorrectable);
    wait_cycles(2 * nb + 2);
    drain();
    rd(OffStatus, v);
    void'(check(
        v[7:0] == 8'((1 << nb) - 1) && !v[8] && !v[9],
        $sformatf(
            "STATUS %08h with every bank correctable", v)
    ));
    // Uncorrectable over the lowest correctable record.
    event_at(0, 12, idscp_pkg::ErrSrcBusRead, idscp_pkg::SevUncorrectable);
    drain();
    expect_rec(0, idscp_pkg::ErrSrcBusRead, idscp_pkg::SevUncorrectable, 0, "rule 2");
    rd(OffStatus, v);
    void'(check(
        v[8] && v[9] && vif.err_unc === 1'b1,
        $sformatf(
            "STATUS %08h / SoC output %0b after an overwrite", v, vif.err_unc)
    ));
    // Uncorrectable over the remaining correctable records, in bank order.
    for (int b = 1; b < int'(nb); b++) begin
      event_at(0, 3, idscp_pkg::ErrSrcFirewall, idscp_pkg::SevUncorrectable);
      drain();
      expect_rec(b, idscp_pkg::ErrSrcFirewall, idscp_pkg::SevUncorrectable, 0, "fill");
    end
    // Fatal over the lowest record of lower severity (the uncorrectable one in bank 0).
    event_at(0, int'(ni) - 1, idscp_pkg::ErrSrcWatchdog, idscp_pkg::SevFatal);
    drain();
    expect_rec(0, idscp_pkg::ErrSrcWatchdog, idscp_pkg::SevFatal, 0, "fatal over uncorrectable");
    void'(check(vif.err_fatal === 1'b1 && vif.err_unc === (nb > 1), "SoC outputs after fatal"));
    // Every bank uncorrectable or fatal: an uncorrectable event is lost and counts in the
    // lowest bank with its source, twice; a correctable event of that source as well.
    wr(OffStatus, 32'h100);
    event_at(0, 3, idscp_pkg::ErrSrcFirewall, idscp_pkg::SevUncorrectable);
    drain();
    rd(OffStatus, v);
    void'(check(v[8], "OVERFLOW not set by a lost uncorrectable event"));
    event_at(0, 3, idscp_pkg::ErrSrcFirewall, idscp_pkg::SevUncorrectable);
    drain();
    event_at(0, 4, idscp_pkg::ErrSrcFirewall, idscp_pkg::SevCorrectable);
    drain();
    expect_rec(1, idscp_pkg::ErrSrcFirewall, idscp_pkg::SevUncorrectable, 3, "lost events");
    for (int b = 2; b < int'(nb); b++) begin
      expect_rec(b, idscp_pkg::ErrSrcFirewall, idscp_pkg::SevUncorrectable, 0, "untouched");
    end
    // A lost event of a source no record holds counts nowhere.
    event_at(0, 5, idscp_pkg::ErrSrcCtrlVoter, idscp_pkg::SevCorrectable);
    drain();
    expect_rec(0, idscp_pkg::ErrSrcWatchdog, idscp_pkg::SevFatal, 0, "fatal kept");
    // Clearing: the outputs fall after the last such bank is freed.
    clear_all();
    wait_cycles(3);
    void'(check(vif.err_unc === 1'b0 && vif.err_fatal === 1'b0, "SoC outputs high after clear"));
  endtask

endclass
