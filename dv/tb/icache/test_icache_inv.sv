// icache_inv: invalidation empties the cache (every line cached before inv_req_i misses
// afterwards), inv_busy_o and ready follow the walk timing while a hart keeps requesting, a
// refill in flight during the walk is not validated (the retry misses and refetches), then
// random traffic with an invalidation every 200 to 600 cycles.
task automatic test_icache_inv();
  bit                 fh;
  bit                 err;
  int unsigned        nm;
  bit          [31:0] lines[$];
  for (int h = 0; h < 4; h++) active[h] = (h < NumHarts);
  for (int h = 0; h < 4; h++) dir_mode[h] = 1'b1;
  for (int i = 0; i < 12; i++) lines.push_back(hot_lines[i] + 32'((i % 4) * 8));
  foreach (lines[i]) fetch(i % NumHarts, lines[i], fh, err, nm);
  foreach (lines[i]) begin
    fetch(i % NumHarts, lines[i], fh, err, nm);
    void'(tb_check(fh, $sformatf("line %08h not cached before the invalidation", lines[i])));
  end
  // Walk while hart 0 requests at random.
  dir_mode[0] = 1'b0;
  inv_pulse   = 1'b1;
  wait_cycles(Sets + 8);
  void'(tb_check(!inv_seen && !inv_pulse, "invalidation walk did not run"));
  active[0] = 1'b0;
  while (waiting[0] || refill_open[0]) @(posedge clk);
  wait_cycles(2);
  active[0]   = 1'b1;
  dir_mode[0] = 1'b1;
  foreach (lines[i]) begin
    fetch(i % NumHarts, lines[i], fh, err, nm);
    void'(tb_check(!fh, $sformatf("line %08h still cached after the invalidation", lines[i])));
  end
  // A refill in flight when the invalidation arrives is not validated.
  mem_agent.cfg.read_latency = 40;
  for (int k = 0; k < 3; k++) begin
    bit [31:0] a = big_lines[k*7] + 8;
    int unsigned n_before = ar_count.exists({a[31:5], 5'b0}) ? ar_count[{a[31:5], 5'b0}] : 0;
    fork
      fetch(0, a, fh, err, nm);
      begin
        while (!refill_open[0]) @(posedge clk);
        wait_cycles(k * 10);
        inv_pulse = 1'b1;
      end
    join
    void'(tb_check(
        !fh && nm >= 2 && ar_count[{a[31:5], 5'b0}] == n_before + 2,
        $sformatf(
            "refill of %08h during the walk: %0d answers hit = 0, %0d refills (expected 2 and 2)",
            a,
            nm,
            ar_count[{a[31:5], 5'b0}] - n_before)
    ));
  end
  mem_agent.cfg.read_latency = 3;
  // Random traffic with invalidations.
  for (int h = 0; h < 4; h++) dir_mode[h] = 1'b0;
  mem_agent.cfg.set_backpressure(80);
  spec_issue_pct = 10;
  begin
    int unsigned     n_target;
    longint unsigned next_inv = cyc + 300;
    if (!$value$plusargs("reqs=%d", n_target)) n_target = 10000;
    n_target += n_rsp;
    while (n_rsp < n_target) begin
      @(posedge clk);
      if (cyc >= next_inv) begin
        inv_pulse = 1'b1;
        next_inv  = cyc + $urandom_range(600, 200);
      end
    end
  end
endtask
