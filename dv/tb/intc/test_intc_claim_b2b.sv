// Test intc_claim_b2b: claims that follow a claim or a completion of the same context at once.
// Five level sources of distinct indices and priorities 7, 5, 5, 3, 2 are pending for one
// context (threshold 1, and one more source at the threshold). Back-to-back claims, each
// presented in the cycle its predecessor is answered, return the sources in the order of the
// page's priority rule (highest priority, lowest index on a tie), computed here from the
// sources the test holds pending, then 0. A completion followed by a claim in the next cycle
// returns the completed source again while its level is high, and the next eligible source, or
// 0, once it is low. The same runs with edge sources, where a completed source is pending again
// only after a new edge. Every context is exercised in turn; each claim is answered three
// cycles after acceptance and the port takes the next request in that cycle.
class test_intc_claim_b2b extends intc_test_base;

  localparam int unsigned N = 5;
  localparam int unsigned ClaimLat = 3;

  int unsigned src [N + 1];
  int unsigned prio[N + 1];
  bit          pend[N + 1];  // the test's own view: pending at the device and not in service

  function new(intc_env env_i);
    super.new("intc_claim_b2b", env_i);
  endfunction

  // The page's rule over the test's own view of the pending sources above the threshold 1.
  function int best();
    int b = -1;
    for (int i = 0; i < int'(N) + 1; i++) begin
      if (pend[i] && prio[i] > 1 &&
          (b < 0 || prio[i] > prio[b] || (prio[i] == prio[b] && src[i] < src[b])))
        b = i;
    end
    return b;
  endfunction

  function idscp_reg_txn q_claim(int unsigned c);
    idscp_reg_txn t = new(own_kind(c), own_hart(c), 16'(ctx_off(c, 3)), 1'b0, '0);
    env_i.reg_drv.add(t);
    return t;
  endfunction

  function idscp_reg_txn q_complete(int unsigned c, int unsigned i);
    idscp_reg_txn t = new(own_kind(c), own_hart(c), 16'(ctx_off(c, 3)), 1'b1, 32'(src[i]));
    env_i.reg_drv.add(t);
    return t;
  endfunction

  task wait_txn(idscp_reg_txn t);
    while (!t.done) @(posedge vif.clk_i);
  endtask

  // Checks a claim's answer against the rule, and updates the view.
  function void check_claim(idscp_reg_txn t, string what);
    int        b = best();
    bit [31:0] e = (b < 0) ? 32'h0 : (32'h8000_0000 | 32'(src[b]));
    void'(check(
        !t.err && t.rdata == e,
        $sformatf(
            "%s: claim returned %08h (err %0b), expected %08h", what, t.rdata, t.err, e)
    ));
    if (b >= 0) pend[b] = 1'b0;
  endfunction

  // A completion of source i and a claim in the next cycle; again: source i is pending again
  // after its completion (its level still high, or a request remembered during service).
  task complete_claim(int unsigned c, int unsigned i, bit again, string what);
    idscp_reg_txn tc = q_complete(c, i);
    idscp_reg_txn tq = q_claim(c);
    wait_txn(tq);
    void'(check(
        tq.acc_cycle == tc.acc_cycle + 1,
        $sformatf(
            "%s: claim accepted %0d cycles after the completion", what, tq.acc_cycle - tc.acc_cycle)
    ));
    if (again) pend[i] = 1'b1;
    check_claim(tq, what);
  endtask

  task run_ctx(int unsigned c, bit edge_mode);
    idscp_reg_txn        t                                                                  [$];
    idscp_reg_txn        tc;
    idscp_reg_txn        tq;
    bit           [63:0] m = '0;
    string               tag = $sformatf("context %0d %s", c, edge_mode ? "edge" : "level");
    // Distinct sources spread over the configuration; the last one sits at the threshold
    src  = '{1, ns - 1, ns / 2, ns / 2 + 1, 3, 2};
    prio = '{7, 5, 5, 3, 2, 1};
    for (int i = 0; i <= int'(N); i++) begin
      set_prio(src[i], prio[i]);
      m[src[i]] = 1'b1;
    end
    set_trigger(edge_mode ? m : '0);
    enable(c, m);
    thresh(c, 1);
    for (int i = 0; i <= int'(N); i++) begin
      raise(src[i]);
      pend[i] = 1'b1;
    end
    wait_cycles(12);
    wait_meip(c, 1'b1, tag);
    // Back-to-back claims: all queued at once, so each is presented as soon as the port takes it
    env_i.reg_drv.idle_pct = 0;
    for (int i = 0; i <= int'(N); i++) t.push_back(q_claim(c));
    foreach (t[i]) begin
      wait_txn(t[i]);
      check_claim(t[i], $sformatf("%s, claim %0d", tag, i));
      if (i > 0)
        void'(check(
            t[i].acc_cycle == t[i-1].acc_cycle + longint'(ClaimLat),
            $sformatf(
                "%s: claim %0d accepted %0d cycles after the one before, expected %0d",
                tag,
                i,
                t[i].acc_cycle - t[i-1].acc_cycle,
                ClaimLat)
        ));
    end
    // Completion and claim in consecutive cycles: the completed source is pending again while
    // its level is high (a level source) and not after an edge source's completion
    for (int k = 0; k < 2; k++)
      complete_claim(c, k, !edge_mode, $sformatf("%s, complete %0d + claim", tag, k));
    // The device drops every level; completion of the first two and a claim: the next sources
    // are still in service, so nothing is eligible
    for (int i = 0; i <= int'(N); i++) ack(src[i]);
    wait_cycles(6);
    tc = q_complete(c, 0);
    tq = q_complete(c, 1);
    tq = q_claim(c);
    wait_txn(tq);
    check_claim(tq, $sformatf("%s, two completions + claim", tag));
    // A new request of two sources still in service (a level high, or an edge remembered
    // during service) while the sources complete one by one: each completed one of them is
    // pending again, and every claim right after a completion returns the best of the view
    raise(src[3]);
    raise(src[4]);
    wait_cycles(10);
    for (int k = 2; k <= int'(N); k++)
      complete_claim(c, k, k == 3 || k == 4, $sformatf(
                     "%s, complete %0d + claim after new requests", tag, k));
    for (int i = 0; i <= int'(N); i++) ack(src[i]);
    wait_cycles(6);
    tc = q_complete(c, 3);
    tc = q_complete(c, 4);
    wait_txn(tc);
    env_i.reg_drv.idle_pct = 20;
    wait_cycles(8);
    enable(c, '0);
    set_trigger('0);
    wait_cycles(8);
    void'(check(vif.irq[c].meip === 1'b0, $sformatf("%s: meip high at the end", tag)));
  endtask

  virtual task run();
    for (int unsigned c = 0; c < nc; c++) begin
      run_ctx(c, 1'b0);
      run_ctx(c, 1'b1);
    end
    void'(check(model.n_claims >= 8 * nc, $sformatf("only %0d claims", model.n_claims)));
  endtask

endclass
