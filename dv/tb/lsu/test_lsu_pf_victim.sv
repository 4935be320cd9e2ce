// Directed test lsu_pf_victim, written from doc/units/lsu.rst ("Miss handling (MSHRs)": no
// refill, demand or prefetch, chooses the victim way of another active MSHR of the same set).
// Hart 0 misses line X, which loads its prefetch stream with X + 1; hart 1 misses a line Y of the
// set of X + 1 (another tag) a few cycles later, the gap swept so that its allocation falls in
// the cycle in which the prefetch of X + 1 is allocated. Both pick a victim in the same set in
// one cycle. Checks: the MSHR assertion that two active refills of one set never target the same
// way, every load against lsu_model (X, X + 1, Y and the lines again after the refills), and that
// every hart is woken.
task automatic test_lsu_pf_victim();
  int unsigned sets = Cfg.DcacheBytes / (Cfg.DcacheWays * Cfg.LineBytes);
  int unsigned way_bytes = sets * Cfg.LineBytes;
  issue_pct                  = 100;
  mem_agent.cfg.read_latency = 12;
  for (int i = 0; i < 48; i++) begin
    int unsigned g = i % 8;
    // X on a line whose next three lines stay in the page; Y aliases X + 1 in another way.
    bit [31:0] x = 32'h8020_0000 + 32'((i * 32'h100) % way_bytes) + 32'(i / 8 * 32'h1_0000);
    bit [31:0] y = x + 32'h20 + 32'(way_bytes * (1 + i % 3)) + 32'h40_0000;
    hart_op[0].push_back(mk(0, LsuLoad, x + 32'(4 * $urandom_range(7)), LsuSizeWord, '0));
    repeat (g) @(negedge clk);
    hart_op[1].push_back(mk(1, LsuLoad, y + 32'(4 * $urandom_range(7)), LsuSizeWord, '0));
    wait_hart_done(0);
    wait_hart_done(1);
    repeat (40) @(posedge clk);
    hart_op[0].push_back(mk(0, LsuLoad, x + 32'h20, LsuSizeWord, '0));
    hart_op[1].push_back(mk(1, LsuLoad, y, LsuSizeWord, '0));
    hart_op[0].push_back(mk(0, LsuLoad, x, LsuSizeWord, '0));
    wait_hart_done(0);
    wait_hart_done(1);
  end
  drain_and_compare();
endtask
