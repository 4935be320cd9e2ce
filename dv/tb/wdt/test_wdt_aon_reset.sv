// Test wdt_aon_reset: always-on resets alone (the core domain stays out of reset) at random
// points of register accesses, under the random traffic of wdt_random. A reset pulse is
// asserted at a random time, mostly a random number of core cycles into a crossing access,
// sometimes while the port is idle or the request handshake returns, and released just after a
// falling clk_aon edge one to three edges later. The model's always-on state is reset when the
// pulse is asserted (the flops reset asynchronously). Every access must be answered exactly
// once: a crossing access around a reset either with err and code 7 within the page's bound,
// or normally with the value of the access as the model performed it; every other access as
// the model says. After each reset the configuration is written again.
class test_wdt_aon_reset extends test_wdt_random;

  int unsigned n_pulses   = 0;
  bit          need_setup = 1'b0;

  function new(wdt_env env_w, int unsigned n);
    super.new(env_w, n);
    name = "wdt_aon_reset";
  endfunction

  // Asserts the always-on reset at least 300 ps away from every aon rising edge.
  virtual task disturb();
    int unsigned     edges = 1 + $urandom_range(2);
    longint unsigned nr;
    #(200 + $urandom_range(2000) * 1ps);
    nr = env_w.aon_clk.rise(env_w.ae + 1);
    if (nr > longint'($time) && nr - longint'($time) < 300) #600ps;
    vif.rst_aon_n = 1'b0;
    model.reset();
    n_pulses++;
    repeat (edges) @(posedge vif.clk_aon_i);
    @(negedge vif.clk_aon_i);
    vif.rst_aon_n = 1'b1;
    need_setup = 1'b1;
  endtask

  // Configuration after a reset; its answers may be err if another pulse hits it.
  task quiet_setup();
    wdt_cross_txn t;
    access (idscp_pkg::SrcCtrl, 2'd0, OffTimeout, 1'b1, 32'd60, t);
    access (idscp_pkg::SrcCtrl, 2'd0, OffSecond, 1'b1, 32'd40, t);
    access (idscp_pkg::SrcCtrl, 2'd0, OffCtrl, 1'b1, CtrlEn | CtrlRstEn | hart_en_bits(4'hF), t);
  endtask

  virtual task before_access();
    if (need_setup) begin
      need_setup = 1'b0;
      quiet_setup();
    end
  endtask

  virtual task run();
    bit [31:0] v;
    quiet_setup();
    fork
      disturber(30, 300, 24);
    join_none
    traffic(40);
    stop_disturb = 1'b1;
    while (vif.rst_aon_n !== 1'b1) wait_core(1);
    wait_aon(10);
    // After the last reset the interface works normally again
    quiet_setup();
    rd(OffTimeout, v);
    void'(check(v == 32'd60, $sformatf("TIMEOUT %0d after the last always-on reset", v)));
    idscp_dv_report::info(name, $sformatf(
                          {
                            "%0d always-on resets; %0d local, %0d crossing, %0d err answers, ",
                            "%0d unavailable (code 7), %0d near a reset answered normally"
                          },
                          n_pulses,
                          env_w.reg_drv.n_local,
                          env_w.reg_drv.n_cross,
                          env_w.reg_drv.n_err,
                          env_w.reg_drv.n_no_answer,
                          env_w.reg_drv.n_rst_normal
                          ));
    void'(check(n_pulses >= 10, $sformatf("only %0d always-on resets", n_pulses)));
    void'(check(env_w.reg_drv.n_no_answer > 0, "no access answered as unavailable"));
    void'(check(env_w.reg_drv.n_cross > 0, "no crossing access answered normally"));
  endtask

endclass
