// Test wdt_lock: EN, RST_EN and LOCK are set-only (a write of 0 is ignored without err); a
// write that sets LOCK is performed; afterwards CTRL, TIMEOUT, SECOND_STAGE and WINDOW writes
// are refused with code 4 and leave the registers unchanged, while STATUS writes, kicks and
// heartbeats still work.
class test_wdt_lock extends wdt_test_base;

  function new(wdt_env env_w);
    super.new("wdt_lock", env_w);
  endfunction

  virtual task run();
    wdt_cross_txn        t;
    bit           [31:0] v;
    bit                  err;
    setup(32'd300, 32'd200, CtrlEn | CtrlRstEn | hart_en_bits(4'h1));
    wr_ok(OffCtrl, hart_en_bits(4'h1));
    rd(OffCtrl, v);
    void'(check(v[0] && v[8], $sformatf("CTRL %08h: EN or RST_EN cleared by a write of 0", v)));
    wr_ok(OffWindow, 32'd250);
    wr_ok(OffCtrl, CtrlEn | CtrlWinEn | CtrlLock | hart_en_bits(4'h3));
    rd(OffCtrl, v);
    void'(check(v[12] && v[9] && v[4], $sformatf("CTRL %08h: locking write not performed", v)));
    wr(OffCtrl, CtrlEn, err);
    void'(check(err, "CTRL write after lock not refused"));
    wr(OffTimeout, 32'd7, err);
    void'(check(err, "TIMEOUT write after lock not refused"));
    wr(OffSecond, 32'd7, err);
    void'(check(err, "SECOND_STAGE write after lock not refused"));
    wr(OffWindow, 32'd7, err);
    void'(check(err, "WINDOW write after lock not refused"));
    rd(OffTimeout, v);
    void'(check(v == 32'd300, $sformatf("TIMEOUT %0d after refused write", v)));
    rd(OffSecond, v);
    void'(check(v == 32'd200, $sformatf("SECOND_STAGE %0d after refused write", v)));
    rd(OffWindow, v);
    void'(check(v == 32'd250, $sformatf("WINDOW %0d after refused write", v)));
    rd(OffCtrl, v);
    void'(check(
        v[12:0] == (13'h1301 | 13'(hart_en_bits(
            4'h3
        ))),
        $sformatf(
            "CTRL %08h after refused write", v)
    ));
    beat(0, t);
    void'(check(!t.err, "heartbeat refused after lock"));
    wr_ok(OffStatus, 32'h000F_0000);
    while (model.count > 32'd200) wait_aon(1);
    kick(t);
    void'(check(!t.err, "kick refused after lock"));
  endtask

endclass
