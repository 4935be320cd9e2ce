// Test ctq_abort_loader: the corner case "an abort mid-broadcast after one hart has consumed
// half the context", with the register loader. A 32-word broadcast to every hart from the
// source reader; hart 0 acknowledges every write after one cycle, the middle harts more
// slowly, and the last hart takes 60 cycles to halt. The control core aborts when hart 0 has
// 16 registers written. Afterwards no hart may have resumed with a partly written context:
// every hart with a register written stays halted and its STATUS.HELD bit is set; a hart
// with nothing written (the slow one halts after the abort and is then released) runs on at
// its own pc. Hart 0 is then recovered by a new hand-over to
// it alone (all 32 words written, resumed at the new pc, HELD[0] clear) and every other held
// hart by a hart reset (HELD clear).
class test_ctq_abort_loader extends ctq_test_base;

  function new(ctq_env env_c);
    super.new("ctq_abort_loader", env_c);
  endfunction

  virtual task run();
    bit [31:0] words[$];
    bit [31:0] words2[$];
    bit [31:0] s;
    idscp_reg_txn t;
    longint unsigned acc;
    bit [3:0] all = 4'((1 << nh) - 1);
    bit [31:0] pc0[4];
    int unsigned res0[4];
    int unsigned wr_at_abort[4];
    env_c.reg_drv.idle_pct = 0;
    env_c.tcm.ready_pct = 100;
    for (int h = 0; h < int'(nh); h++) begin
      env_c.harts[h].halt_min = 2;
      env_c.harts[h].halt_max = 4;
      env_c.harts[h].ack_min  = (h == 0) ? 1 : 3;
      env_c.harts[h].ack_max  = (h == 0) ? 1 : 5;
      env_c.harts[h].clear_log();
      pc0[h]  = env_c.harts[h].pc;
      res0[h] = env_c.harts[h].n_resumes;
    end
    if (nh > 1) begin
      env_c.harts[nh-1].halt_min = 60;
      env_c.harts[nh-1].halt_max = 60;
    end
    fill_buffer(32'h0010_0100, 32, words);
    start(all, 32, 1'b1, 1'b1, 1'b1, 32'h0010_0100, acc);
    while (env_c.harts[0].n_writes < 16) @(posedge vif.clk_i);
    // The ABORT write is accepted in the next cycle the driver presents it.
    ctrl_wr(OffAbort, 32'h1, t);
    for (int h = 0; h < int'(nh); h++) wr_at_abort[h] = env_c.harts[h].n_writes;
    // A hart still halting keeps its halt request until it halts, then it is released.
    wait_cycles(120);
    ctrl_rd(OffStatus, s);
    void'(check(!s[8], "BUSY still set after the abort"));
    for (int h = 0; h < int'(nh); h++) begin
      bit any = (env_c.harts[h].n_writes > 0);
      void'(check(
          env_c.harts[h].n_resumes == res0[h] + ((any || env_c.harts[h].n_halts == 0) ? 0 : 1),
          $sformatf(
              "hart %0d: %0d resumes after the abort with %0d registers written",
              h,
              env_c.harts[h].n_resumes - res0[h],
              env_c.harts[h].n_writes)
      ));
      void'(check(
          s[20+h] == any,
          $sformatf(
              "hart %0d: HELD %0b with %0d registers written", h, s[20+h], env_c.harts[h].n_writes)
      ));
      void'(check(
          env_c.harts[h].halted == any,
          $sformatf(
              "hart %0d: halted %0b with %0d registers written",
              h,
              env_c.harts[h].halted,
              env_c.harts[h].n_writes)
      ));
      if (!any) begin
        void'(check(env_c.harts[h].pc == pc0[h], $sformatf("hart %0d: pc changed", h)));
      end
      idscp_dv_report::info(name, $sformatf(
                            "hart %0d: %0d registers written at the abort, %0d in all, HELD %0b",
                            h,
                            wr_at_abort[h],
                            env_c.harts[h].n_writes,
                            s[20+h]
                            ));
    end
    void'(check(
        env_c.harts[0].n_writes >= 16 && env_c.harts[0].n_writes <= 17,
        $sformatf(
            "hart 0: %0d registers written", env_c.harts[0].n_writes)
    ));
    // Recovery: hart 0 by a new hand-over to it alone, the others by a hart reset.
    env_c.harts[0].clear_log();
    fill_buffer(32'h0010_0200, 32, words2);
    start(4'b0001, 32, 1'b1, 1'b1, 1'b1, 32'h0010_0200, acc);
    wait_not_busy();
    check_loaded(0, words2, "recovery hand-over");
    void'(check(
        env_c.harts[0].pc == words2[31] && !env_c.harts[0].halted,
        $sformatf(
            "hart 0 after recovery: pc %08h halted %0b", env_c.harts[0].pc, env_c.harts[0].halted)
    ));
    for (int h = 1; h < int'(nh); h++) if (s[20+h]) env_c.rst.pulse(h, 3);
    wait_cycles(10);
    ctrl_rd(OffStatus, s);
    void'(check(s[23:20] == 0, $sformatf("STATUS.HELD %0h after the recovery", s[23:20])));
  endtask

endclass
