// Test emu_all_at_once: every input fires in the same cycle, four times with the banks
// cleared in between. Every correctable event is counted at once; the holds drain one record
// per cycle, fatal first, then uncorrectable, then correctable; with the banks full, further
// uncorrectable events overwrite correctable records and the rest are lost with OVERFLOW.
// Afterwards the banks must hold the events of the highest severities present (checked from
// the records read back), and the counters the number of correctable events of each group.
class test_emu_all_at_once extends emu_test_base;

  function new(emu_env env_e);
    super.new("emu_all_at_once", env_e);
  endfunction

  virtual task run();
    bit [31:0] v;
    bit [31:0] rec[6];
    int unsigned cnt_before[8];
    int unsigned ncorr[8];
    int unsigned nsev[3];
    env_e.reg_drv.idle_pct = 0;
    for (int round = 0; round < 4; round++) begin
      int unsigned fired0 = env_e.ev_drv.fired;
      int unsigned want_sev;
      int unsigned held_sev[3] = '{0, 0, 0};
      for (int g = 0; g < 8; g++) begin
        rd(OffCnt + 12'(8 * g), v);
        cnt_before[g] = v;
        ncorr[g] = 0;
      end
      env_e.ev_drv.burst_next = 1'b1;
      @(negedge vif.clk_i);
      #2;
      nsev = '{0, 0, 0};
      for (int i = 0; i < int'(ni); i++) begin
        idscp_pkg::idscp_err_event_t e = env_e.ev_drv.cur[i];
        if (!e.valid) continue;
        nsev[e.sev]++;
        if (e.sev == idscp_pkg::SevCorrectable) ncorr[env_e.model.group_of[e.src]]++;
      end
      drain();
      for (int g = 0; g < 8; g++) begin
        rd(OffCnt + 12'(8 * g), v);
        void'(check(
            v == cnt_before[g] + ncorr[g],
            $sformatf(
                "round %0d group %0d: count %0d, expected %0d + %0d",
                round,
                g,
                v,
                cnt_before[g],
                ncorr[g])
        ));
      end
      for (int b = 0; b < int'(nb); b++) begin
        read_rec(b, rec);
        void'(check(rec[0][31], $sformatf("round %0d: bank %0d empty after a burst", round, b)));
        held_sev[rec[0][9:8]]++;
      end
      // The banks hold the highest severities: fatal ones first, then uncorrectable.
      want_sev = (nsev[2] >= nb) ? nb : nsev[2];
      void'(check(
          held_sev[2] == want_sev,
          $sformatf(
              "round %0d: %0d fatal records of %0d fatal events, expected %0d",
              round,
              held_sev[2],
              nsev[2],
              want_sev)
      ));
      want_sev = (nsev[1] >= nb - held_sev[2]) ? nb - held_sev[2] : nsev[1];
      void'(check(
          held_sev[1] == want_sev,
          $sformatf(
              "round %0d: %0d uncorrectable records of %0d events, expected %0d",
              round,
              held_sev[1],
              nsev[1],
              want_sev)
      ));
      rd(OffStatus, v);
      void'(check(
          v[8] == (env_e.ev_drv.fired - fired0 > nb),
          $sformatf(
              "round %0d: OVERFLOW %0b after %0d events into %0d banks",
              round,
              v[8],
              env_e.ev_drv.fired - fired0,
              nb)
      ));
      idscp_dv_report::info(name, $sformatf(
                            {
                              "round %0d: %0d events (%0d fatal, %0d uncorrectable), banks hold ",
                              "%0d/%0d/%0d"
                            },
                            round,
                            env_e.ev_drv.fired - fired0,
                            nsev[2],
                            nsev[1],
                            held_sev[2],
                            held_sev[1],
                            held_sev[0]
                            ));
      clear_all();
      wait_cycles(3);
    end
  endtask

endclass
