// Test wdt_window: with CTRL.WIN_EN a kick while COUNT is above WINDOW is early: answered
// with err (code 6), changes nothing; a kick once the count has fallen to the window is taken;
// the window does not apply in the second stage; with WIN_EN clear the same early kick is
// taken.
class test_wdt_window extends wdt_test_base;

  function new(wdt_env env_w);
    super.new("wdt_window", env_w);
  endfunction

  virtual task run();
    wdt_cross_txn t;
    bit [31:0] c0;
    int unsigned e0;
    wr_ok(OffWindow, 32'd40);
    setup(32'd150, 32'd200, CtrlEn | CtrlWinEn);
    c0 = model.count;
    e0 = model.edges;
    kick(t);
    void'(check(t.err, "early kick not refused"));
    void'(check(
        model.count + 32'(model.edges - e0) == c0,
        $sformatf(
            "early kick changed the counter (%0d, %0d edges after %0d)",
            model.count,
            model.edges - e0,
            c0)
    ));
    // Wait until the count is inside the window, with margin for the crossing
    while (model.count > 32'd30) wait_aon(1);
    kick(t);
    void'(check(!t.err && model.count > 32'd140, "kick inside the window refused"));
    // Second stage: the window does not apply
    while (model.stage != wdt_model::StSecond) wait_aon(1);
    wr_ok(OffStatus, 32'h100);
    kick(t);
    void'(check(!t.err && model.stage == wdt_model::StFirst, "second-stage kick refused"));
    // Window off: the early kick is taken
    wr_ok(OffCtrl, CtrlEn);
    c0 = model.count;
    kick(t);
    void'(check(!t.err && model.count > c0, "kick with the window off refused"));
    // Window 0 is taken as 1: only a kick at count 1 would be inside it
    wr_ok(OffWindow, 32'd0);
    wr_ok(OffCtrl, CtrlEn | CtrlWinEn);
    kick(t);
    void'(check(t.err, "kick above a window of 0 not refused"));
  endtask

endclass
