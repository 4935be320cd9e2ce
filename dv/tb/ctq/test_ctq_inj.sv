// Test ctq_inj: queue-entry injection through inj_i, driven as the error management unit's
// INJ_CTRL register drives it (arm held until inj_done, then dropped). For pushes by the
// control core and by the source reader, single and double inversions and bit indices past
// 31: inj_done pulses in the push cycle, a bit inside the word gives exactly one
// ErrSrcCtqVoter event (correctable, block base address, an entry index as syndrome) and
// STATUS.VOTE_ERR, an index past 31 gives none, and every word still reaches the harts
// unchanged (the model checks every pop and register write).
class test_ctq_inj extends ctq_test_base;

  int unsigned n_rounds;

  function new(ctq_env env_c, int unsigned n_rounds);
    super.new("ctq_inj", env_c);
    this.n_rounds = n_rounds;
  endfunction

  virtual task run();
    bit [31:0] words[$];
    bit [31:0] s;
    idscp_reg_txn t;
    longint unsigned acc;
    int unsigned expected = 0;
    int unsigned dones0 = env_c.inj_dones;
    int unsigned events0 = env_c.vote_events;
    bit [3:0] all = 4'((1 << nh) - 1);
    for (int unsigned n = 0; n < n_rounds; n++) begin
      bit src = n[0];
      bit load = n[1];
      int unsigned count = $urandom_range(20, 4);
      bit [6:0] a = ($urandom_range(4) == 0) ? 7'($urandom_range(127, 32)) : 7'($urandom_range(31));
      bit [6:0] b = 7'($urandom_range(40));
      bit dbl = 1'($urandom);
      int unsigned ev_r = env_c.vote_events;
      for (int h = 0; h < int'(nh); h++) env_c.harts[h].clear_log();
      if (src) fill_buffer(32'h0010_0800, count, words);
      else rand_words(count, words);
      start(all, count, 1'b1, load, src, 32'h0010_0800, acc);
      env_c.arm_inj(a, b, dbl);
      if (a < 32 || (dbl && b < 32)) expected++;
      fork
        if (!src) push_words(words, 2);
        if (!load) begin
          for (int h = 0; h < int'(nh); h++) begin
            fork
              automatic int hh = h;
              sw_handler(hh, count, 1'b0, 3000, 3);
            join_none
          end
          wait fork;
        end
      join
      wait_not_busy();
      wait_cycles(6);
      if (load) for (int h = 0; h < int'(nh); h++) check_loaded(h, words, "injection");
      else
        for (int h = 0; h < int'(nh); h++) begin
          void'(check(
              got[h].size() == count,
              $sformatf(
                  "hart %0d popped %0d of %0d", h, got[h].size(), count)
          ));
          foreach (got[h][i]) begin
            void'(check(
                got[h][i] == words[i],
                $sformatf(
                    "hart %0d word %0d: %08h, sent %08h", h, i, got[h][i], words[i])
            ));
          end
        end
      ctrl_rd(OffStatus, s);
      void'(check(
          s[16] == (env_c.vote_events > ev_r),
          $sformatf(
              "STATUS.VOTE_ERR %0b after %0d voter events", s[16], env_c.vote_events - ev_r)
      ));
      ctrl_wr(OffStatus, 32'h0001_0000, t);
      ctrl_rd(OffStatus, s);
      void'(check(!s[16], "STATUS.VOTE_ERR not cleared by writing 1"));
    end
    void'(check(
        env_c.inj_dones - dones0 == n_rounds,
        $sformatf(
            "%0d inj_done pulses, expected %0d", env_c.inj_dones - dones0, n_rounds)
    ));
    void'(check(
        env_c.vote_events - events0 == expected,
        $sformatf(
            "%0d voter events, expected %0d", env_c.vote_events - events0, expected)
    ));
    idscp_dv_report::info(
        name, $sformatf("%0d injections, %0d voter events", n_rounds, env_c.vote_events - events0));
  endtask

endclass
