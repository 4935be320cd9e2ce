// Test wdt_hart_timeout: each hart in turn stops its heartbeat while the others keep beating;
// only that hart times out: STATUS.HART_TIMEOUT[h], hart_timeout_o[h], one err_o[h] event and
// ferr. Clearing the bit reloads the counter (a full period before the next expiry), and a
// disabled hart's counter holds.
class test_wdt_hart_timeout extends wdt_test_base;

  function new(wdt_env env_w);
    super.new("wdt_hart_timeout", env_w);
  endfunction

  virtual task run();
    wdt_cross_txn t;
    bit [31:0] v;
    setup(32'd90, 32'd100, hart_en_bits(4'hF));
    for (int unsigned h = 0; h < nh; h++) begin
      int unsigned ev0 = env_w.n_hart_ev;
      int unsigned guard = 0;
      // Beat every other hart until hart h expires
      while (!model.hto[h] && guard < 200) begin
        for (int unsigned g = 0; g < nh; g++) if (g != h) beat(g, t);
        if (nh == 2) wait_aon(10);
        guard++;
      end
      void'(check(
          model.hto == 4'(1 << h),
          $sformatf(
              "hart %0d: model timeouts %04b, expected only this hart", h, model.hto)
      ));
      wait_core(12);
      void'(check(
          vif.hart_timeout[h] === 1'b1 && vif.irq.ferr === 1'b1,
          $sformatf(
              "hart %0d: hart_timeout_o or ferr not high after the expiry", h)
      ));
      rd(OffStatus, v);
      void'(check(v[3:0] == 4'(1 << h), $sformatf("hart %0d: STATUS %08h", h, v)));
      void'(check(
          env_w.n_hart_ev == ev0 + 1,
          $sformatf(
              "hart %0d: %0d timeout events, expected 1", h, env_w.n_hart_ev - ev0)
      ));
      // Clear: reloads the counter
      wr_ok(OffStatus, 32'(1 << h));
      void'(check(
          model.hto == 0 && model.hcnt[h] > 32'd70,
          $sformatf(
              "hart %0d: clear did not reload (count %0d)", h, model.hcnt[h])
      ));
      for (int unsigned g = 0; g < nh; g++) beat(g, t);
      wr_ok(OffStatus, 32'h000F_0000);
    end
    // A disabled hart holds its count: no expiry over two periods
    wr_ok(OffCtrl, 32'h0);
    wait_aon(200);
    void'(check(model.hto == 0, "a disabled hart timed out"));
    rd(OffStatus, v);
    void'(check(v[3:0] == 0, $sformatf("STATUS %08h with monitoring off", v)));
  endtask

endclass
