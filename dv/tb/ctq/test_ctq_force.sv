// Test ctq_force: upsets of one copy of a voted flop, by hierarchical force for one cycle (the
// testbench module applies the force named by the environment between two edges and releases
// it before the next, so the upset copy holds its value for one cycle and is scrubbed by the
// next edge). Targets: copy A, B or C of the data word of queue entries 0 to 3 while a software
// hand-over holds words there, a copy of the queue's pointer and count state, and a copy of
// the register block's control state. Each upset must give exactly one ErrSrcCtqVoter event
// (syndrome: the entry index, or 0xFF for control state) and STATUS.VOTE_ERR, and no data
// change: every word popped afterwards is the one pushed (checked by the model and here).
class test_ctq_force extends ctq_test_base;

  function new(ctq_env env_c);
    super.new("ctq_force", env_c);
  endfunction

  // Upsets one copy of target t (0 to 3: data of entry t; 4: store state; 5: control state).
  task upset(int t, int unsigned copy, bit [31:0] mask);
    idscp_err_expect x;
    int unsigned ev0 = env_c.vote_events;
    env_c.force_entry = (t < 4) ? t : 255;
    x = env_c.err_sb.expect_event(
        idscp_pkg::ErrSrcCtqVoter,
        idscp_pkg::SevCorrectable,
        40'(idscp_pkg::PeriphBase | 32'(idscp_pkg::PeriphCtqOffs)),
        4,
        $sformatf(
            "upset of target %0d copy %0d", t, copy)
    );
    x.check_requester = 1'b1;
    x.requester = '{kind: idscp_pkg::SrcCtrl, hart: 2'd0};
    x.check_syndrome = 1'b1;
    x.syndrome = (t < 4) ? 8'(t) : 8'hFF;
    env_c.model.vote_dc_until = env_c.model.cycle + 5;
    env_c.force_target = t;
    env_c.force_copy = copy;
    env_c.force_mask = mask;
    env_c.force_req = 1'b1;
    while (env_c.force_req) @(posedge vif.clk_i);
    wait_cycles(6);
    void'(check(
        env_c.vote_events == ev0 + 1,
        $sformatf(
            "upset of target %0d copy %0d: %0d voter events, expected 1",
            t,
            copy,
            env_c.vote_events - ev0)
    ));
    env_c.force_entry = -2;
  endtask

  virtual task run();
    bit [31:0] words[$];
    bit [31:0] s;
    idscp_reg_txn t;
    longint unsigned acc;
    bit [3:0] all = 4'((1 << nh) - 1);
    env_c.reg_drv.idle_pct = 0;
    for (int round = 0; round < 3; round++) begin
      // Four words in the queue, not yet read: entries 0 to 3 hold them.
      rand_words(8, words);
      start(all, 8, 1'b1, 1'b0, 1'b0, '0, acc);
      push_words(words[0:3], 0);
      for (int e = 0; e < 4; e++) upset(e, $urandom_range(2), 32'h1 << $urandom_range(31));
      upset(4, $urandom_range(2), 32'h1);
      upset(5, $urandom_range(2), 32'h1);
      ctrl_rd(OffStatus, s);
      void'(check(s[16], "STATUS.VOTE_ERR clear after upsets"));
      ctrl_wr(OffStatus, 32'h0001_0000, t);
      fork
        push_words(words[4:7], 0);
        handlers(all, 8, 1'b0, 2000, 2);
      join
      wait_not_busy();
      for (int h = 0; h < int'(nh); h++) begin
        void'(check(got[h].size() == 8, $sformatf("hart %0d popped %0d of 8", h, got[h].size())));
        foreach (got[h][i]) begin
          void'(check(
              got[h][i] == words[i],
              $sformatf(
                  "hart %0d word %0d: %08h, sent %08h", h, i, got[h][i], words[i])
          ));
        end
      end
    end
  endtask

endclass
