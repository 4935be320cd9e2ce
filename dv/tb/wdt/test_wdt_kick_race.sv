// Test wdt_kick_race: the corner case of the watchdog page, a kick and a timeout on the same
// always-on edge, forced both ways. The kick is placed from the model's predicted expiry edge
// X (the driver presents it so that its performing edge, the third aon edge after acceptance,
// is the chosen one).
//   kick performed on X: the kick wins; no STAGE1, no event, answer without err.
//   kick performed on X + 1: STAGE1 is set and reported; the kick returns to the first stage.
//   second stage, kick performed on its expiry edge: back to the first stage, no reset request.
//   heartbeat performed on its hart's expiry edge: HART_TIMEOUT stays clear; on X + 1: set.
class test_wdt_kick_race extends wdt_test_base;

  function new(wdt_env env_w);
    super.new("wdt_kick_race", env_w);
  endfunction

  virtual task run();
    wdt_cross_txn t;
    bit [31:0] v;
    int unsigned x;
    int unsigned ev;
    setup(32'd60, 32'd60, CtrlEn | CtrlRstEn | hart_en_bits(4'h1));
    // Kick on the expiry edge
    kick(t);
    x  = model.sys_expiry_edge();
    ev = env_w.n_stage1_ev;
    kick(t, x);
    void'(check(
        t.perf_edge == x, $sformatf("kick performed on aon edge %0d, wanted %0d", t.perf_edge, x)
    ));
    void'(check(
        !t.err && !model.stage1 && model.stage == wdt_model::StFirst && model.n_stage1_set == 0,
        "kick on the expiry edge did not win"
    ));
    wait_core(20);
    rd(OffStatus, v);
    void'(check(
        !v[8] && env_w.n_stage1_ev == ev && vif.stage1 === 1'b0,
        $sformatf(
            "kick on the expiry edge: STATUS %08h, %0d stage events", v, env_w.n_stage1_ev - ev)
    ));
    // Kick one edge after the expiry
    x = model.sys_expiry_edge();
    kick(t, x + 1);
    void'(check(
        t.perf_edge == x + 1,
        $sformatf(
            "kick performed on aon edge %0d, wanted %0d", t.perf_edge, x + 1)
    ));
    void'(check(
        !t.err && model.stage1 && model.stage == wdt_model::StFirst && model.n_stage1_set == 1,
        "kick one edge late: STAGE1 not set or stage wrong"
    ));
    wait_core(20);
    rd(OffStatus, v);
    void'(check(
        v[8] && env_w.n_stage1_ev == ev + 1 && vif.stage1 === 1'b1,
        $sformatf(
            "kick one edge late: STATUS %08h, %0d stage events", v, env_w.n_stage1_ev - ev)
    ));
    wr_ok(OffStatus, 32'h100);
    // Second stage: kick on its expiry edge
    while (model.stage != wdt_model::StSecond) wait_aon(1);
    x = model.sys_expiry_edge();
    kick(t, x);
    void'(check(
        t.perf_edge == x && !t.err && model.stage == wdt_model::StFirst && !model.sysrst,
        "second-stage kick on the expiry edge did not win"
    ));
    wait_aon(3);
    void'(check(vif.sys_reset_req === 1'b0, "reset requested although the kick won"));
    wr_ok(OffStatus, 32'h100);
    kick(t);
    // Heartbeat of hart 0 on its expiry edge (its earlier timeouts cleared first)
    wr_ok(OffStatus, 32'h000F_010F);
    beat(0, t);
    x = model.hart_expiry_edge(0);
    beat(0, t, x);
    void'(check(
        t.perf_edge == x && !t.err && model.hto[0] == 1'b0,
        $sformatf(
            "heartbeat on the expiry edge did not win (performed on %0d, expiry %0d)",
            t.perf_edge,
            x)
    ));
    kick(t);
    rd(OffStatus, v);
    void'(check(!v[0], $sformatf("heartbeat on the expiry edge: STATUS %08h", v)));
    // Heartbeat one edge late
    x = model.hart_expiry_edge(0);
    beat(0, t, x + 1);
    void'(check(
        t.perf_edge == x + 1 && !t.err && model.hto[0] == 1'b1 && model.hcnt[0] > 32'd50,
        "heartbeat one edge late: timeout not set or no reload"
    ));
    rd(OffStatus, v);
    void'(check(v[0], $sformatf("heartbeat one edge late: STATUS %08h", v)));
    kick(t);
  endtask

endclass
