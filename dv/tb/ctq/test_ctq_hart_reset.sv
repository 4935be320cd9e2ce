// Test ctq_hart_reset: hart resets during hand-overs. (1) A 32-word register-load broadcast to
// every hart from the source reader; the last hart is reset (rising rst_req) after its first
// registers are written: its loader drops every request at once, its reader bits are cleared,
// and the other harts complete with every register loaded. (2) A 32-word software broadcast:
// hart 0 is reset after popping 5 words; its interrupt falls, the queue is not held by it
// and the others receive all words. (3) A register-load hand-over to a hart held in reset:
// the halt request is presented through the reset, the hart halts once released and is
// loaded and resumed.
class test_ctq_hart_reset extends ctq_test_base;

  function new(ctq_env env_c);
    super.new("ctq_hart_reset", env_c);
  endfunction

  virtual task run();
    bit [31:0] words[$];
    idscp_reg_txn t;
    longint unsigned acc;
    bit [3:0] all = 4'((1 << nh) - 1);
    int unsigned last = nh - 1;
    env_c.reg_drv.idle_pct = 10;
    env_c.tcm.ready_pct = 70;
    // (1) register loader
    for (int h = 0; h < int'(nh); h++) env_c.harts[h].clear_log();
    fill_buffer(32'h0010_0400, 32, words);
    start(all, 32, 1'b1, 1'b1, 1'b1, 32'h0010_0400, acc);
    while (env_c.harts[last].n_writes < 3) @(posedge vif.clk_i);
    env_c.rst.pulse(last, 5);
    wait_not_busy();
    for (int h = 0; h < int'(nh) - 1; h++) check_loaded(h, words, "reset during register load");
    void'(check(env_c.harts[last].n_writes < 32, "reset hart still loaded completely"));
    wait_cycles(10);
    // (2) software delivery
    rand_words(32, words);
    start(all, 32, 1'b1, 1'b0, 1'b0, '0, acc);
    fork
      push_words(words, 1);
      begin
        while (vif.irq[0].handover !== 1'b1) @(posedge vif.clk_i);
        access (idscp_pkg::SrcHart, 2'd0, OffAck, 1'b1, 32'h1, t);
        repeat (5) begin
          access (idscp_pkg::SrcHart, 2'd0, OffPop, 1'b0, '0, t);
          if (!t.err) got[0].push_back(t.rdata);
        end
        env_c.rst.pulse(0, 4);
        wait_cycles(2);
        access (idscp_pkg::SrcHart, 2'd0, OffPop, 1'b0, '0, t);
        void'(check(t.err, "pop by a hart removed by reset not refused"));
      end
      handlers(all & ~4'b0001, 32, 1'b0, 3000, 2);
    join
    wait_not_busy();
    for (int h = 1; h < int'(nh); h++) begin
      void'(check(
          got[h].size() == 32, $sformatf("hart %0d popped %0d of 32 words", h, got[h].size())
      ));
      foreach (got[h][i]) begin
        void'(check(
            got[h][i] == words[i],
            $sformatf(
                "hart %0d word %0d: %08h, sent %08h", h, i, got[h][i], words[i])
        ));
      end
    end
    // (3) hand-over to a hart held in reset
    env_c.rst.hold(last, 1'b1);
    wait_cycles(3);
    env_c.harts[last].clear_log();
    fill_buffer(32'h0010_0600, 12, words);
    start(4'(1 << last), 12, 1'b1, 1'b1, 1'b1, 32'h0010_0600, acc);
    wait_cycles(30);
    void'(check(vif.dbg_req[last].halt_req === 1'b1, "halt_req not presented through the reset"));
    env_c.rst.hold(last, 1'b0);
    wait_not_busy();
    check_loaded(last, words, "hand-over to a hart held in reset");
    void'(check(env_c.harts[last].pc == words[11], "hart released from reset: wrong resume pc"));
  endtask

endclass
