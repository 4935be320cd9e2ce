// Directed test lsu_lru, written from doc/units/lsu.rst ("Data cache": replacement is least
// recently used, one bit per set for the two ways). Server-main only (two ways). For each round
// three lines A, B and C of one set (on the last line of a page, so no prefetch runs): hart 0
// loads A, then B (both ways filled), then A again (a hit, B becomes the LRU way), then C, which
// must replace B; A must then still hit (no refill read of A's line), and B must miss. A second
// pattern uses stores as the use of A (a store hit is a use too). Refill reads are counted on
// the SoC port (AXI4 reads of the line address).
// AXI4 reads of the line at address a so far.
function automatic int unsigned lru_reads(bit [31:0] a);
  idscp_axi_txn q[$];
  int unsigned n = 0;
  void'(unc_axi_ops(a, 0, q));
  foreach (q[i]) if (!q[i].is_write) n++;
  return n;
endfunction

task automatic lru_round(int unsigned k, bit use_store);
  bit [31:0] la = 32'h8020_0FE0 + 32'(k * 32'h2_0000);
  bit [31:0] lb = la + 32'h2000;
  bit [31:0] lc = la + 32'h4000;
  int unsigned na;
  int unsigned nb;
  string what = $sformatf("LRU round %0d (%s)", k, use_store ? "store use" : "load use");
  hart_op[0].push_back(mk(0, LsuLoad, la, LsuSizeWord, '0));
  hart_op[0].push_back(mk(0, LsuLoad, lb, LsuSizeWord, '0));
  if (use_store) hart_op[0].push_back(mk(0, LsuStore, la + 8, LsuSizeWord, $urandom));
  else hart_op[0].push_back(mk(0, LsuLoad, la + 4, LsuSizeWord, '0));
  hart_op[0].push_back(mk(0, LsuLoad, lc, LsuSizeWord, '0));
  wait_hart_done(0);
  repeat (30) @(posedge clk);
  na = lru_reads(la);
  nb = lru_reads(lb);
  hart_op[0].push_back(mk(0, LsuLoad, la + 12, LsuSizeWord, '0));
  hart_op[0].push_back(mk(0, LsuLoad, lb + 12, LsuSizeWord, '0));
  wait_hart_done(0);
  repeat (30) @(posedge clk);
  void'(tb_check(
      lru_reads(la) == na, $sformatf("%s: line A was refilled again (replaced instead of B)", what)
  ));
  void'(tb_check(lru_reads(lb) == nb + 1, $sformatf("%s: line B was not replaced by C", what)));
endtask

task automatic test_lsu_lru();
  mem_agent.cfg.read_latency = 6;
  mem_agent.cfg.write_latency = 6;
  issue_pct = 100;
  for (int unsigned k = 0; k < 8; k++) lru_round(k, k[0]);
  drain_and_compare();
endtask
