// icache_inv: invalidation empties the cache (every line cached before inv_req_i misses
// afterwards, unless the specification lets it be refilled after the walk), inv_busy_o and
// ready follow the walk timing while a hart keeps requesting, a refill in flight during the
// walk is not validated (the retry misses and refetches), then random traffic with an
// invalidation every 200 to 600 cycles.

// Lines that may be cached again after the walk (unit page, "Front-end port timing",
// "Invalidation", "Refill"): no fetch is accepted during the walk, a miss allocates no refill
// while the walk runs, and a refill in flight at inv_req_i is not validated. So only a line
// that missed (hit = 0) in a memory-window fetch accepted after the walk's last cycle, and
// whose refill AR was accepted after that answer, can be valid again; every other line that
// was cached before inv_req_i must miss, and no fetch after the walk hits another line.
bit inv_track = 1'b0;
longint unsigned inv_walk_last;  // last cycle of the walk
bit inv_acc_q = 1'b0;  // a memory-window fetch accepted after the walk
bit [31:0] inv_acc_line;
bit inv_post_miss[bit [31:0]];  // line: missed after the walk
bit inv_refilled[bit [31:0]];  // line: and its refill requested after

always @(posedge clk) begin
  if (!rst_n || !inv_track) begin
    inv_acc_q = 1'b0;
  end else begin
    if (axi_req.ar_valid && axi_rsp.ar_ready && inv_post_miss.exists(
            {axi_req.ar.addr[31:5], 5'b0}
        )) begin
      inv_refilled[{axi_req.ar.addr[31:5], 5'b0}] = 1'b1;
    end
    if (inv_acc_q && ic_rsp_valid && !ic_rsp.hit) inv_post_miss[inv_acc_line] = 1'b1;
    if (inv_acc_q && ic_rsp_valid && ic_rsp.hit) begin
      void'(tb_check(
          inv_refilled.exists(
              inv_acc_line
          ),
          $sformatf(
              "line %08h hit after the walk without a refill after it", inv_acc_line)
      ));
    end
    inv_acc_q = ic_req_valid && ic_req_ready && cyc > inv_walk_last &&
        ref_m.region(ic_req.addr) == tb_icache_ref::RegMem;
    inv_acc_line = {ic_req.addr[31:5], 5'b0};
  end
end

task automatic test_icache_inv();
  bit                 fh;
  bit                 err;
  int unsigned        nm;
  int unsigned        nm_refilled;
  int unsigned        nm_recached;
  int unsigned        n_wait;
  bit          [31:0] lines       [$];
  for (int h = 0; h < 4; h++) active[h] = (h < NumHarts);
  for (int h = 0; h < 4; h++) dir_mode[h] = 1'b1;
  for (int i = 0; i < 12; i++) lines.push_back(hot_lines[i] + 32'((i % 4) * 8));
  foreach (lines[i]) fetch(i % NumHarts, lines[i], fh, err, nm);
  foreach (lines[i]) begin
    fetch(i % NumHarts, lines[i], fh, err, nm);
    void'(tb_check(fh, $sformatf("line %08h not cached before the invalidation", lines[i])));
  end
  // Walk while hart 0 requests at random; its fetches after the walk may refill lines.
  dir_mode[0] = 1'b0;
  inv_pulse   = 1'b1;
  n_wait      = 0;
  while (inv_pulse) begin
    @(posedge clk);
    n_wait++;
  end
  inv_walk_last = inv_cycle + Sets;
  inv_track     = 1'b1;
  wait_cycles(Sets + 8 - n_wait);
  void'(tb_check(!inv_seen && !inv_pulse, "invalidation walk did not run"));
  active[0] = 1'b0;
  while (waiting[0] || refill_open[0]) @(posedge clk);
  wait_cycles(2);
  inv_track   = 1'b0;
  active[0]   = 1'b1;
  dir_mode[0] = 1'b1;
  nm_refilled = 0;
  nm_recached = 0;
  foreach (lines[i]) begin
    bit [31:0] line = {lines[i][31:5], 5'b0};
    fetch(i % NumHarts, lines[i], fh, err, nm);
    if (inv_refilled.exists(line)) begin
      nm_refilled++;
      if (fh) nm_recached++;
    end else begin
      void'(tb_check(!fh, $sformatf("line %08h still cached after the invalidation", lines[i])));
    end
  end
  idscp_dv_report::info("icache_inv", $sformatf(
                        "%0d of %0d checked lines refilled after the walk, %0d of them cached",
                        nm_refilled,
                        lines.size(),
                        nm_recached
                        ));
  void'(tb_check(
      nm_refilled <= lines.size() / 2,
      $sformatf(
          "%0d of %0d checked lines refilled after the walk, too few checked",
          nm_refilled,
          lines.size())
  ));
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
