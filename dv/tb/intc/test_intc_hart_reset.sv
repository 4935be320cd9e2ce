// Test intc_hart_reset: a compute hart reset while its handler holds a source completes every
// source its context claimed (a level source still high is pending again and interrupts
// again); sources claimed by other contexts stay in service; the context's enables, threshold,
// MTIMECMP and MSIP are not changed by the reset.
class test_intc_hart_reset extends intc_test_base;

  function new(intc_env env_i);
    super.new("intc_hart_reset", env_i);
  endfunction

  virtual task run();
    bit [31:0] v;
    int unsigned c = nh;  // context of the last compute hart
    int unsigned h = nh - 1;
    int unsigned a = 4;
    int unsigned b = 9;
    int unsigned o = 12;
    set_prio(a, 2);
    set_prio(b, 3);
    set_prio(o, 5);
    enable(c, (64'd1 << a) | (64'd1 << b));
    enable(0, 64'd1 << o);
    thresh(c, 1);
    wr(tmr_off(c, 2), 32'h1);
    raise(a);
    raise(b);
    raise(o);
    wait_meip(c, 1'b1, "hart context");
    claim(c, v);
    void'(check(v == (32'h8000_0000 | 32'(b)), $sformatf("first claim %08h", v)));
    // The selection needs its two stages to move on to the next source
    wait_cycles(6);
    claim(c, v);
    void'(check(v == (32'h8000_0000 | 32'(a)), $sformatf("second claim %08h", v)));
    wait_meip(0, 1'b1, "control core context");
    claim(0, v);
    void'(check(v == (32'h8000_0000 | 32'(o)), $sformatf("context 0 claim %08h", v)));
    wait_cycles(8);
    void'(check(vif.irq[c].meip === 1'b0, "meip with both sources in service"));
    // Reset the hart for two cycles: both its sources are completed, still high, pending again
    @(negedge vif.clk_i);
    vif.hart_rst[h] = 1'b1;
    repeat (2) @(negedge vif.clk_i);
    vif.hart_rst[h] = 1'b0;
    void'(check(
        !model.in_service[a] && !model.in_service[b] && model.in_service[o],
        "hart reset did not complete exactly its context's sources"
    ));
    wait_meip(c, 1'b1, "after the hart reset");
    rd(ctx_off(c, 0), v);
    void'(check(v[a] && v[b], $sformatf("ENABLE_LO %08h after the hart reset", v)));
    rd(ctx_off(c, 2), v);
    void'(check(v == 1, $sformatf("THRESHOLD %0d after the hart reset", v)));
    rd(tmr_off(c, 2), v);
    void'(check(v == 1 && vif.irq[c].msip === 1'b1, "MSIP changed by the hart reset"));
    claim(c, v);
    void'(check(v == (32'h8000_0000 | 32'(b)), $sformatf("claim after reset %08h", v)));
    ack(b);
    ack(a);
    ack(o);
    complete(c, b);
    complete(0, o);
  endtask

endclass
