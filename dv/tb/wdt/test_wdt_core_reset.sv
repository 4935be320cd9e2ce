// Test wdt_core_reset: a core-domain reset under traffic. The aon state is untouched by it:
// counters keep counting and a set STATUS.HART_TIMEOUT survives it and raises its event once
// more after the release. An access handed to the request handshake (on the edge after its
// acceptance) before the reset is still performed in the aon domain (its write is read back)
// and its late answer is dropped (no response without request); a kick whose hand-over edge
// comes after the reset is withdrawn and never performed; req_ready stays low until the
// request handshake is idle, and accesses after the release are answered normally.
class test_wdt_core_reset extends wdt_test_base;

  function new(wdt_env env_w);
    super.new("wdt_core_reset", env_w);
  endfunction

  task core_reset(int unsigned n);
    @(negedge vif.clk_core_i);
    vif.rst_core_n = 1'b0;
    repeat (n) @(negedge vif.clk_core_i);
    vif.rst_core_n = 1'b1;
  endtask

  virtual task run();
    wdt_cross_txn t;
    bit [31:0] v;
    int unsigned ev0;
    setup(32'd40, 32'd100000, CtrlEn | hart_en_bits(4'h1));
    while (!model.hto[0]) begin
      kick(t);
    end
    kick(t);
    ev0 = env_w.n_hart_ev;
    void'(check(ev0 == 1, $sformatf("%0d timeout events before the reset", ev0)));
    // Reset while idle: the status survives and its event comes once more
    core_reset(6);
    wait_core(10);
    void'(check(
        env_w.n_hart_ev == ev0 + 1 && vif.hart_timeout[0] === 1'b1,
        "timeout event not raised again after the core reset"
    ));
    // Reset in the middle of a crossing write
    t = new(idscp_pkg::SrcCtrl, 2'd0, OffTimeout, 1'b1, 32'd12345);
    env_w.reg_drv.add(t);
    while (env_w.reg_drv.out_txn() != t) @(posedge vif.clk_core_i);
    wait_core(3);
    core_reset(4);
    while (!t.performed) @(posedge vif.clk_core_i);
    wait_core(40);
    rd(OffTimeout, v);
    void'(check(v == 32'd12345, $sformatf("TIMEOUT %0d: access cut by the core reset", v)));
    void'(check(
        model.stage == wdt_model::StFirst && vif.sys_reset_req === 1'b0,
        "core reset disturbed the system stage"
    ));
    // Reset in the cycle after acceptance of a kick, before its hand-over edge: withdrawn
    kick(t);
    t = new(idscp_pkg::SrcCtrl, 2'd0, OffKick, 1'b1, KickKey);
    env_w.reg_drv.add(t);
    while (env_w.reg_drv.out_txn() != t) @(posedge vif.clk_core_i);
    core_reset(2);
    wait_aon(8);
    void'(check(!t.performed, "kick withdrawn before its hand-over performed"));
    rd(OffCount, v);
    // Reset in the cycle after the hand-over edge of a kick: performed
    t = new(idscp_pkg::SrcCtrl, 2'd0, OffKick, 1'b1, KickKey);
    env_w.reg_drv.add(t);
    while (env_w.reg_drv.out_txn() != t) @(posedge vif.clk_core_i);
    @(posedge vif.clk_core_i);
    core_reset(2);
    while (!t.performed) @(posedge vif.clk_core_i);
    void'(check(model.last_kick, "kick handed over before the core reset not performed"));
    wr_ok(OffStatus, 32'h000F_010F);
    rd(OffStatus, v);
    void'(check(v == 0, $sformatf("STATUS %08h after the clear", v)));
    void'(check(env_w.n_ferr_fall_checks > 0, "ferr fall after the clear not checked"));
  endtask

endclass
