// Test intc_glitch: sources faster than the synchronizer, as the page states them. Edge
// sources: a pulse between two rising edges (never sampled) is missed; a pulse shorter than a
// cycle that spans one rising edge is seen once and counts as one interrupt; two pulses closer
// than the synchronizer resolves (high, low, high on three successive samples) are two
// edges, and a third while in service merges into one deferred interrupt. A level source
// pulsing between edges never becomes pending. The model follows the sampled pins exactly.
class test_intc_glitch extends intc_test_base;

  function new(intc_env env_i);
    super.new("intc_glitch", env_i);
  endfunction

  virtual task run();
    bit [31:0] v;
    int unsigned e = 5;  // edge source
    int unsigned l = 6;  // level source
    set_prio(e, 3);
    set_prio(l, 3);
    set_trigger(64'd1 << e);
    enable(0, (64'd1 << e) | (64'd1 << l));
    // Between two edges: 300 ps to 1500 ps after a rising edge
    for (int i = 0; i < 10; i++) begin
      env_i.glitch.pulse(e, 300, 1200);
      env_i.glitch.pulse(l, 200, 1900);
    end
    wait_cycles(10);
    void'(check(
        vif.irq[0].meip === 1'b0 && model.pending[e] == 0 && model.pending[l] == 0,
        "a pulse between two edges became pending"
    ));
    claim(0, v);
    void'(check(v == 0, $sformatf("claim after missed pulses %08h", v)));
    // Spanning one edge: 2000 ps after an edge for 1000 ps
    env_i.glitch.pulse(e, 2000, 1000);
    wait_meip(0, 1'b1, "pulse spanning an edge");
    claim(0, v);
    void'(check(v == (32'h8000_0000 | 32'(e)), $sformatf("claim %08h", v)));
    wait_cycles(8);
    void'(check(vif.irq[0].meip === 1'b0, "one sub-cycle pulse gave two interrupts"));
    // While in service: two sampled pulses one cycle apart, merged into one deferred edge
    env_i.glitch.pulse(e, 2000, 1000);
    env_i.glitch.pulse(e, 2000, 1000);
    wait_cycles(6);
    void'(check(model.deferred[e], "edge while in service not deferred"));
    complete(0, e);
    wait_meip(0, 1'b1, "deferred edge");
    claim(0, v);
    void'(check(v == (32'h8000_0000 | 32'(e)), $sformatf("claim of the deferred edge %08h", v)));
    complete(0, e);
    wait_cycles(8);
    void'(check(vif.irq[0].meip === 1'b0, "merged edges gave more than one interrupt"));
    // A level source sampled high for one cycle is pending only while its sample is high
    env_i.glitch.pulse(l, 2000, 1000);
    wait_cycles(10);
    void'(check(
        vif.irq[0].meip === 1'b0 && !model.pending[l], "a one-sample level pulse stayed pending"
    ));
    void'(check(env_i.meip_rise[0] >= 3, "the one-sample level pulse raised no meip"));
  endtask

endclass
