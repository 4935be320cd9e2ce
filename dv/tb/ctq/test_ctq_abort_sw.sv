// Test ctq_abort_sw: the corner case "an abort mid-broadcast after one hart has consumed half
// the context", with software delivery. The control core pushes a 32-word broadcast to every
// hart; hart 0's handler pops 16 words while the other harts leave their interrupt pending;
// then ABORT, and a new 8-word broadcast hand-over configured in the very next cycle. Hart 0's
// next pop answers err and its HART_AVAIL reads ABORTED = 1 and WORDS = 0 although the new
// hand-over's words are pushed and its PENDING is set again; every other hart's first
// interrupt fell at the abort. After HART_ACK each hart pops exactly the new words.
class test_ctq_abort_sw extends ctq_test_base;

  function new(ctq_env env_c);
    super.new("ctq_abort_sw", env_c);
  endfunction

  virtual task run();
    bit [31:0] words[$];
    bit [31:0] words2[$];
    idscp_reg_txn t;
    idscp_reg_txn ta;
    idscp_reg_txn tc;
    longint unsigned acc;
    bit [3:0] all = 4'((1 << nh) - 1);
    bit others_done;
    env_c.reg_drv.idle_pct = 0;
    rand_words(32, words);
    rand_words(8, words2);
    start(all, 32, 1'b1, 1'b0, 1'b0, '0, acc);
    fork
      push_words(words, 0);
    join_none
    // With fewer than 16 entries the other harts must read too for hart 0 to get 16 words.
    others_done = (ne >= 16);
    if (ne < 16) begin
      fork
        begin
          handlers(all & ~4'b0001, 16 - ne, 1'b0, 2000, 3);
          others_done = 1'b1;
        end
      join_none
    end
    while (vif.irq[0].handover !== 1'b1) @(posedge vif.clk_i);
    access (idscp_pkg::SrcHart, 2'd0, OffAck, 1'b1, 32'h1, t);
    while (got[0].size() < 16) begin
      access (idscp_pkg::SrcHart, 2'd0, OffPop, 1'b0, '0, t);
      if (!t.err) got[0].push_back(t.rdata);
    end
    for (int i = 0; i < 16; i++) begin
      void'(check(
          got[0][i] == words[i],
          $sformatf(
              "hart 0 word %0d: %08h, sent %08h", i, got[0][i], words[i])
      ));
    end
    stop_push = 1'b1;
    while (pushing) @(posedge vif.clk_i);
    stop_push = 1'b0;
    while (!others_done) @(posedge vif.clk_i);
    // ABORT and the next CONFIG back to back from the control core.
    ta = new(idscp_pkg::SrcCtrl, 2'd0, 16'(OffAbort), 1'b1, 32'h1);
    tc = new(idscp_pkg::SrcCtrl, 2'd0, 16'(OffConfig), 1'b1, cfg_word(all, 8, 1'b1, 1'b0, 1'b0));
    env_c.reg_drv.add(ta);
    env_c.reg_drv.add(tc);
    while (!tc.done) @(posedge vif.clk_i);
    void'(check(
        tc.acc_cycle == ta.acc_cycle + 1 && !ta.err && !tc.err,
        $sformatf(
            "ABORT at %0d, CONFIG at %0d (err %0b %0b)", ta.acc_cycle, tc.acc_cycle, ta.err, tc.err)
    ));
    void'(check(env_c.model.busy && env_c.model.aborted[0], "new hand-over not started"));
    wait_cycles(2);
    for (int h = 0; h < int'(nh); h++) got[h].delete();
    fork
      push_words(words2, 0);
    join_none
    // Hart 0: pops fail, HART_AVAIL shows ABORTED and no words, until it acknowledges.
    access (idscp_pkg::SrcHart, 2'd0, OffPop, 1'b0, '0, t);
    void'(check(t.err && t.rdata == 0, "hart 0 pop after the abort not refused"));
    wait_cycles(20);
    access (idscp_pkg::SrcHart, 2'd0, OffAvail, 1'b0, '0, t);
    void'(check(
        t.rdata[9] && t.rdata[5:0] == 0,
        $sformatf(
            "hart 0 HART_AVAIL %08h after the abort, expected ABORTED = 1, WORDS = 0", t.rdata)
    ));
    void'(check(t.rdata[8], "hart 0: the new hand-over's PENDING not set"));
    handlers(all, 8, 1'b0, 500, 2);
    wait_not_busy();
    for (int h = 0; h < int'(nh); h++) begin
      void'(check(
          got[h].size() == 8,
          $sformatf(
              "hart %0d popped %0d words of the new hand-over", h, got[h].size())
      ));
      foreach (got[h][i]) begin
        void'(check(
            got[h][i] == words2[i],
            $sformatf(
                "hart %0d new word %0d: %08h, sent %08h", h, i, got[h][i], words2[i])
        ));
      end
    end
  endtask

endclass
