// Test intc_complete_unclaimed: a completion of a source not in service, of a source claimed
// by another context, of an ID past NumIrqSrc and without byte 0 is ignored without err: a
// level source claimed by context 1 and still high stays in service (no new meip) until its
// own context completes it, after which it is pending again in the next cycle.
class test_intc_complete_unclaimed extends intc_test_base;

  function new(intc_env env_i);
    super.new("intc_complete_unclaimed", env_i);
  endfunction

  virtual task run();
    bit [31:0] v;
    idscp_reg_txn t;
    int unsigned s = 3;
    set_prio(s, 4);
    enable(0, 64'd1 << s);
    enable(1, 64'd1 << s);
    complete(0, s);
    complete(1, 5);
    raise(s);
    wait_meip(1, 1'b1, "source");
    claim(1, v);
    void'(check(v == (32'h8000_0000 | 32'(s)), $sformatf("claim returned %08h", v)));
    // The level stays high: wrong completions must not make it pending again
    complete(0, s);
    complete(1, s + 1);
    complete(1, ns);
    access (idscp_pkg::SrcHart, 2'd0, ctx_off(1, 3), 1'b1, 32'(s), t, 4'hE);
    void'(check(!t.err, "completion without byte 0 answered with err"));
    wait_cycles(8);
    void'(check(
        vif.irq[0].meip === 1'b0 && vif.irq[1].meip === 1'b0 && model.in_service[s],
        "a wrong completion ended the service"
    ));
    rd(OffPendLo, v);
    void'(check(!v[s], $sformatf("PENDING_LO %08h: source pending while in service", v)));
    complete(1, s);
    wait_meip(0, 1'b1, "after the right completion");
    claim(0, v);
    void'(check(v == (32'h8000_0000 | 32'(s)), $sformatf("claim after completion %08h", v)));
    ack(s);
    complete(0, s);
  endtask

endclass
