// Test wdt_stages: the first-stage expiry sets STAGE1 (stage1_o, err_stage1_o, ferr) and
// starts the second stage; a CTRL write in it is refused (code 5); a kick in the second stage
// returns to the first stage and leaves STAGE1 set until it is cleared; a clear in the second
// stage does not leave it; the second-stage expiry with RST_EN raises sys_reset_req_o, which
// stays high, also after a later kick.
class test_wdt_stages extends wdt_test_base;

  function new(wdt_env env_w);
    super.new("wdt_stages", env_w);
  endfunction

  task wait_stage(wdt_model::stage_e s, string what);
    int unsigned guard = 0;
    while (model.stage != s && guard < 2000) begin
      wait_aon(1);
      guard++;
    end
    void'(check(model.stage == s, $sformatf("%s never reached", what)));
  endtask

  virtual task run();
    wdt_cross_txn        t;
    bit           [31:0] v;
    bit                  err;
    setup(32'd50, 32'd80, CtrlEn | CtrlRstEn);
    wait_stage(wdt_model::StSecond, "second stage");
    wait_core(12);
    void'(check(
        vif.stage1 === 1'b1 && vif.irq.ferr === 1'b1 && env_w.n_stage1_ev == 1,
        "first-stage expiry not reported on stage1_o, ferr and err_stage1_o"
    ));
    rd(OffStatus, v);
    void'(check(v[8], $sformatf("STATUS %08h without STAGE1 in the second stage", v)));
    wr(OffCtrl, CtrlEn | CtrlRstEn | CtrlWinEn, err);
    void'(check(err, "CTRL write while STAGE1 not refused"));
    // Clear in the second stage: answered without err, stays in the second stage
    wr_ok(OffStatus, 32'h100);
    void'(check(
        model.stage == wdt_model::StSecond && !model.stage1, "STAGE1 clear changed the stage"
    ));
    // Kick in the second stage: back to the first
    kick(t);
    void'(check(!t.err && model.stage == wdt_model::StFirst, "second-stage kick refused"));
    wait_stage(wdt_model::StSecond, "second stage again");
    kick(t);
    rd(OffStatus, v);
    void'(check(
        v[8] && model.stage == wdt_model::StFirst,
        $sformatf(
            "STATUS %08h after a second-stage kick: STAGE1 must stay set", v)
    ));
    wr_ok(OffStatus, 32'h100);
    // Now both expiries: reset request
    wait_stage(wdt_model::StExpired, "expiry");
    wait_aon(2);
    void'(check(vif.sys_reset_req === 1'b1, "no system reset request at the second expiry"));
    rd(OffCount, v);
    void'(check(v == 0, $sformatf("COUNT %0d after the expiry", v)));
    kick(t);
    void'(check(!t.err && model.stage == wdt_model::StFirst, "kick after the expiry refused"));
    wait_aon(10);
    void'(check(vif.sys_reset_req === 1'b1, "system reset request fell without reset"));
    void'(check(
        env_w.n_stage1_ev == 3, $sformatf("%0d stage events, expected 3", env_w.n_stage1_ev)
    ));
  endtask

endclass
