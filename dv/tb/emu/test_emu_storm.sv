// Test emu_storm: a control-core voter disagreement in every cycle (an upset storm on its
// input) for several thousand cycles while the other inputs fire at a low rate, and
// firmware reads and clears records all along. The voter group's counter must count every
// storm event, and every other input that fired must still get records (round-robin among
// equal severities: the storm cannot starve another correctable source), counted from the
// records firmware read back.
class test_emu_storm extends emu_test_base;

  int unsigned cycles;

  function new(emu_env env_e, int unsigned cycles);
    super.new("emu_storm", env_e);
    this.cycles = cycles;
  endfunction

  virtual task run();
    bit [31:0] v;
    bit [31:0] rec[6];
    bit stop = 1'b0;
    int unsigned seen_src[32];
    int unsigned storm_ev = 0;
    int unsigned other_srcs = 0;
    int unsigned cnt0;
    foreach (seen_src[s]) seen_src[s] = 0;
    env_e.reg_drv.idle_pct = 0;
    rd(OffCnt + 12'(8 * 5), v);
    cnt0 = v;
    env_e.ev_drv.storm_in = 5;
    env_e.ev_drv.rate_per_mille = 15;
    fork
      while (!stop) begin
        rd(OffStatus, v);
        for (int b = 0; b < int'(nb); b++) begin
          if (!v[b]) continue;
          rd(OffRec + 12'(32 * b), rec[0]);
          if (rec[0][31]) seen_src[rec[0][4:0]]++;
          wr(OffRec + 12'(32 * b + 24), 32'h1);
        end
      end
      begin
        for (int unsigned c = 0; c < cycles; c++) begin
          @(negedge vif.clk_i);
          #2;
          if (env_e.ev_drv.cur[5].valid && env_e.ev_drv.cur[5].sev == idscp_pkg::SevCorrectable)
            storm_ev++;
        end
      end
    join_any
    env_e.ev_drv.storm_in = -1;
    env_e.ev_drv.rate_per_mille = 0;
    stop = 1'b1;
    wait_cycles(40);
    drain();
    rd(OffCnt + 12'(8 * 5), v);
    void'(check(
        v >= cnt0 + storm_ev,
        $sformatf(
            "voter counter %0d, expected at least %0d + %0d storm events", v, cnt0, storm_ev)
    ));
    for (int s = 0; s < 32; s++) begin
      if (s != int'(idscp_pkg::ErrSrcCtrlVoter) && seen_src[s] > 0) other_srcs++;
    end
    void'(check(
        seen_src[idscp_pkg::ErrSrcCtrlVoter] > 0 && other_srcs >= 5,
        $sformatf(
            "records read: %0d of the storm source, %0d other sources",
            seen_src[idscp_pkg::ErrSrcCtrlVoter],
            other_srcs)
    ));
    for (int i = 0; i < int'(ni); i++) begin
      if (i == 5) continue;
      void'(check(env_e.model.recs_of_in[i] > 0, $sformatf("input %0d never got a record", i)));
    end
    idscp_dv_report::info(name, $sformatf(
                          {
                            "%0d storm events, %0d records of the storm source read, %0d other ",
                            "sources seen"
                          },
                          storm_ev,
                          seen_src[idscp_pkg::ErrSrcCtrlVoter],
                          other_srcs
                          ));
  endtask

endclass
