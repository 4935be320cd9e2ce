// Test intc_prio: priorities, tie order and threshold. Level sources with known priorities
// are raised together for context 0; successive claims return them highest priority first,
// the lowest index on a tie; a source at or below the threshold never raises meip or is
// claimed; priority 0 never interrupts while PENDING still shows it. The pin-to-meip latency
// is the page's: the pin changes in cycle 0, meip is high in cycle 5.
class test_intc_prio extends intc_test_base;

  function new(intc_env env_i);
    super.new("intc_prio", env_i);
  endfunction

  virtual task run();
    bit [31:0] v;
    int unsigned s[5];
    int unsigned p[5] = '{3, 6, 6, 1, 0};
    int unsigned order[$];
    bit [63:0] m = '0;
    longint unsigned c0;
    // Five sources spread over the configuration: priorities 3, 6, 6, 1, 0
    s = '{ns - 1, 2, ns / 2, 1, 0};
    for (int i = 0; i < 5; i++) begin
      set_prio(s[i], p[i]);
      m[s[i]] = 1'b1;
    end
    enable(0, m);
    thresh(0, 1);
    // Latency: one source alone
    wait_cycles(3);
    @(negedge vif.clk_i);
    c0 = env_i.cyc;
    raise(s[1]);
    wait_meip(0, 1'b1, "latency");
    void'(check(
        env_i.meip_rise_cyc[0] - c0 == 5,
        $sformatf(
            "meip %0d cycles after the pin, expected 5", env_i.meip_rise_cyc[0] - c0)
    ));
    for (int i = 0; i < 5; i++) if (i != 1) raise(s[i]);
    wait_cycles(10);
    rd(OffPendLo, v);
    void'(check(
        (v & m[31:0]) == m[31:0], $sformatf("PENDING_LO %08h, expected %08h set", v, m[31:0])
    ));
    // Expected order: priority 6 (lower index first), then 3; 1 is at the threshold, 0 never
    order = (s[1] < s[2]) ? '{s[1], s[2], s[0]} : '{s[2], s[1], s[0]};
    foreach (order[i]) begin
      claim(0, v);
      void'(check(
          v == (32'h8000_0000 | 32'(order[i])),
          $sformatf(
              "claim %0d returned %08h, expected source %0d", i, v, order[i])
      ));
      // The device drops its level before the completion, and the selection settles
      ack(order[i]);
      wait_cycles(6);
      complete(0, order[i]);
      wait_cycles(4);
    end
    wait_cycles(6);
    void'(check(vif.irq[0].meip === 1'b0, "meip high with only sources at the threshold"));
    claim(0, v);
    void'(check(v == 0, $sformatf("claim at the threshold returned %08h", v)));
    // Threshold 0: the priority-1 source interrupts, the priority-0 one never
    thresh(0, 0);
    wait_meip(0, 1'b1, "threshold 0");
    claim(0, v);
    void'(check(
        v == (32'h8000_0000 | 32'(s[3])), $sformatf("claim returned %08h, expected %0d", v, s[3])
    ));
    ack(s[3]);
    complete(0, s[3]);
    wait_cycles(6);
    void'(check(vif.irq[0].meip === 1'b0 && model.pending[s[4]], "priority 0 interrupts"));
    ack(s[4]);
  endtask

endclass
