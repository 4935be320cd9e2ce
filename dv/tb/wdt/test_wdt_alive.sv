// Test wdt_alive: the reference scheme's supervision loop keeps the watchdog alive. With a
// timeout of 400 aon cycles and every hart monitored, each round beats every hart, reads
// STATUS (every BEAT flag set), clears the flags and kicks; nothing may expire over 25 rounds,
// so STATUS stays free of timeouts and ferr never rises.
class test_wdt_alive extends wdt_test_base;

  function new(wdt_env env_w);
    super.new("wdt_alive", env_w);
  endfunction

  virtual task run();
    wdt_cross_txn t;
    bit [31:0] v;
    bit [31:0] beats = 32'(model.hmask) << 16;
    setup(32'd400, 32'd100, CtrlEn | CtrlRstEn | hart_en_bits(4'hF));
    for (int r = 0; r < 25; r++) begin
      for (int unsigned h = 0; h < nh; h++) begin
        beat(h, t);
        void'(check(!t.err, $sformatf("heartbeat of hart %0d answered with err", h)));
      end
      rd(OffStatus, v);
      void'(check(v == beats, $sformatf("round %0d: STATUS %08h, expected %08h", r, v, beats)));
      wr_ok(OffStatus, beats);
      kick(t);
      void'(check(!t.err, "kick answered with err"));
      rd(OffCount, v);
      void'(check(v > 32'd300 && v <= 32'd400, $sformatf("COUNT %0d after a kick", v)));
    end
    rd(OffStatus, v);
    void'(check(v == 0, $sformatf("STATUS %08h at the end, expected 0", v)));
    void'(check(
        env_w.n_ferr_rise == 0 && model.n_stage1_set == 0 && model.n_hto_set == 0,
        "an expiry happened although every hart beat and the core kicked"
    ));
    void'(check(vif.sys_reset_req === 1'b0, "system reset requested"));
  endtask

endclass
