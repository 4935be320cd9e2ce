// Test wdt_aon_stop: clk_aon stopped (both domains out of reset) at random points of register
// accesses, under the random traffic of wdt_random: mostly 0 to 15 core cycles into a crossing
// access, for 70 to 300 core cycles, longer than the register interface's time-out. Every
// access must be answered exactly once and within the page's bound: a crossing access whose
// wait the stop overlaps either normally, as the model performed it, or with err and code 7;
// an access answered so before its performing edge is performed on that edge once the clock
// runs again (its late answer dropped); while the request handshake cannot return to idle,
// crossing accesses are answered at once with err and code 7. After the clock runs again the
// interface answers normally.
class test_wdt_aon_stop extends test_wdt_random;

  int unsigned n_stops = 0;

  function new(wdt_env env_w, int unsigned n);
    super.new(env_w, n);
    name = "wdt_aon_stop";
  endfunction

  // Stops the clock while it is low, for 70 to 300 core cycles.
  virtual task disturb();
    @(negedge vif.aon_free);
    vif.aon_stop = 1'b1;
    n_stops++;
    wait_core(70 + $urandom_range(230));
    @(negedge vif.aon_free);
    vif.aon_stop = 1'b0;
  endtask

  virtual task run();
    bit [31:0] v;
    setup(32'd60, 32'd40, CtrlEn | CtrlRstEn | hart_en_bits(4'hF));
    fork
      disturber(40, 240, 15);
    join_none
    traffic(40);
    stop_disturb = 1'b1;
    while (vif.aon_stop === 1'b1) wait_core(1);
    wait_core(100);
    // Running again: a configuration write reads back
    wr_ok(OffWindow, 32'd77);
    rd(OffWindow, v);
    void'(check(v == 32'd77, $sformatf("WINDOW %0d after the last clock stop", v)));
    idscp_dv_report::info(name, $sformatf(
                          {
                            "%0d clock stops; %0d local, %0d crossing, %0d err answers, ",
                            "%0d unavailable (code 7), %0d near a stop answered normally, ",
                            "%0d performed after their answer"
                          },
                          n_stops,
                          env_w.reg_drv.n_local,
                          env_w.reg_drv.n_cross,
                          env_w.reg_drv.n_err,
                          env_w.reg_drv.n_no_answer,
                          env_w.reg_drv.n_rst_normal,
                          env_w.reg_drv.n_late
                          ));
    void'(check(n_stops >= 8, $sformatf("only %0d clock stops", n_stops)));
    void'(check(env_w.reg_drv.n_no_answer > 0, "no access answered as unavailable"));
    void'(check(env_w.reg_drv.n_late > 0, "no access timed out before its performing edge"));
  endtask

endclass
