// fe_redirect: every hart runs its own random program with frequent traps (redirect_i[1] in
// 6% of the cycles, sometimes in the cycle of a mispredict redirect of the same or another
// hart), a longer execute delay (more wrong-path instructions popped before the redirect),
// more misses and stale wakes. +pops=<n> (default 40000).
task automatic test_fe_redirect();
  int unsigned n;
  if (!$value$plusargs("pops=%d", n)) n = 40000;
  for (int h = 0; h < NumHarts; h++) begin
    prog[h] = new();
    prog[h].gen(32'h8000_0000 + 32'(h * 32'h1_0000), 600, 1'b0, 1);
  end
  miss_pct       = 12;
  stale_wake_pct = 60;
  resolve_delay  = 5;
  trap_pm        = 60;
  pop_pct        = 90;
  fe_start();
  run_pops(n);
  void'(tb_check(
      n_both_ports > 0 || NumHarts == 1, "no cycle with both redirect ports for one hart"
  ));
endtask
