// fe_random: every hart runs its own random program (two fetch-error words each) with random
// cache misses, stalls and stale wakes, random traps, hart resets, fetch-enable and sleep
// changes. Then hart 0 alone runs a loop-heavy program (backward branches with trip counts 2-6,
// calls and returns) and the predictor's accuracy over its resolved control transfers is
// printed. +pops=<n> instructions (default 40000) for the first part.
task automatic test_fe_random();
  int unsigned n;
  tb_fe_prog   loop_prog;
  if (!$value$plusargs("pops=%d", n)) n = 40000;
  for (int h = 0; h < NumHarts; h++) begin
    prog[h] = new();
    prog[h].gen(32'h8000_0000 + 32'(h * 32'h1_0000), 700, 1'b0, 2);
  end
  fe_start();
  toggles_on = 1'b1;
  rst_pm     = 2;
  en_pm      = 3;
  sleep_pm   = 3;
  fencei_pm  = 5;
  trap_pm    = 4;
  run_pops(n);
  // Loop-heavy stream on hart 0 alone.
  toggles_on = 1'b0;
  trap_pm    = 0;
  repeat (60) @(posedge clk);
  // Nothing is popped or resolved while hart 0 changes program: the new program replaces the
  // old one only while the hart is held in reset, so no word of either is checked against the
  // other.
  pipe_hart_mask = 4'h0;
  miss_pct = 2;
  ready_pct = 100;
  loop_prog = new();
  loop_prog.gen(32'h8008_0000, 300, 1'b1, 0);
  @(negedge clk);
  for (int h = 1; h < NumHarts; h++) hart_fetch_en[h] = 1'b0;
  hart_boot_pc[0] = loop_prog.starts[0];
  rst_left[0]     = 3;
  hart_rst[0]     = 1'b1;
  redirect_hart(0, hart_boot_pc[0]);
  cstack[0].delete();
  @(posedge clk);
  prog[0] = loop_prog;
  visits[0].delete();
  pipe_hart_mask = 4'h1;
  run_pops(3000);
  acc_ctrl    = 0;
  acc_mispred = 0;
  begin
    longint unsigned c0 = cyc;
    int unsigned     p0 = total_pops();
    run_pops(20000);
    idscp_dv_report::info("fe_random", $sformatf(
                          {
                            "loop-heavy stream, hart 0 alone: %0d control transfers, %0d ",
                            "mispredicts, ",
                            "accuracy %0.2f%%, %0.3f instructions per cycle popped"
                          },
                          acc_ctrl,
                          acc_mispred,
                          100.0 * (acc_ctrl - acc_mispred) / (acc_ctrl == 0 ? 1 : acc_ctrl),
                          real'(total_pops() - p0) / real'(cyc - c0)
                          ));
    void'(tb_check(acc_ctrl > 1000, "loop-heavy stream resolved too few control transfers"));
  end
endtask
