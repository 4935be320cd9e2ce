// icache_cancel: hart cancel (unit page, "Hart cancel"). Directed: a refill of hart 0 is in
// flight (long read latency) into a set whose other lines hart 1 keeps fetching; hart 0 is
// cancelled, released and misses a new line before the late beats of the cancelled refill
// return. Expected: hart 1's answers that hit carry memory data; hart 0's new line is not
// requested before the cancelled burst has ended (the AR checker flags a second refill of one
// ID); the cancelled line is not validated (its next fetch misses and refills); hart 0's new line
// arrives with memory data. Random: traffic of every hart while random harts are cancelled for
// random windows; cancelled fetches are answered hit = 0 without a wake, the hart is idle from
// the second cycle of its cancel.
// Shared with the forked fetch loop of hart 1 (module scope: a forked process does not see later
// writes to the task's automatic variables in Verilator).
bit cancel_stop_h1 = 1'b0;
bit cancel_h1_stopped = 1'b0;
int unsigned cancel_h1_fetches = 0;

task automatic test_icache_cancel();
  bit                 fh;
  bit                 err;
  int unsigned        nm;
  int unsigned        set = 9;
  bit          [31:0] line_h = 32'h8050_0000 + 32'(set * 32);
  bit          [31:0] line_h2 = line_h + 32'(2 * WaySpan);
  bit          [31:0] line_a = line_h + 32'(WaySpan);
  bit          [31:0] line_b = 32'h8060_0000 + 32'(((set + 7) % Sets) * 32);
  int unsigned        a_refills;
  for (int h = 0; h < 4; h++) active[h] = (h < 2);
  for (int h = 0; h < 4; h++) dir_mode[h] = 1'b1;
  ref_m.preload_line(line_h);
  ref_m.preload_line(line_h2);
  ref_m.preload_line(line_a);
  ref_m.preload_line(line_b);
  mem_agent.cfg.read_latency = 4;
  // Hart 1's lines fill the set.
  fetch(1, line_h, fh, err, nm);
  if (Ways > 1) fetch(1, line_h2 + 8, fh, err, nm);
  fetch(1, line_h + 16, fh, err, nm);
  void'(tb_check(fh && !err, "hart 1's line not cached before the cancel test"));
  mem_agent.cfg.read_latency = 300;
  // Hart 0 misses line A; its refill is requested, then hart 0 is cancelled.
  dq[0].delete();
  dq[0].push_back(line_a);
  dir_first[0] = 1'b1;
  dir_done[0]  = 1'b0;
  fork
    begin
      while (!cancel_stop_h1) begin
        automatic int unsigned n = cancel_h1_fetches;
        fetch(1, (Ways > 1 && n % 2 == 1) ? line_h2 : line_h + 32'(8 * (n % 4)), fh, err, nm);
        cancel_h1_fetches++;
      end
      cancel_h1_stopped = 1'b1;
    end
  join_none
  begin
    longint unsigned t0 = cyc;
    while (!ar_count.exists(line_a) && cyc - t0 < 2000) @(posedge clk);
    void'(tb_check(ar_count.exists(line_a), "hart 0's refill of line A not requested"));
  end
  wait_cycles(20);
  cancel_set[0] = 1'b1;
  wait_cycles(12);
  // The restarted hart's first fetch is line B.
  dq[0].delete();
  dq[0].push_back(line_b);
  cur_valid[0]  = 1'b0;
  dir_first[0]  = 1'b1;
  dir_done[0]   = 1'b0;
  dir_nmiss[0]  = 0;
  cancel_set[0] = 1'b0;
  begin
    longint unsigned t0 = cyc;
    while (!dir_done[0] && cyc - t0 < 5000) @(posedge clk);
    void'(tb_check(dir_done[0], "hart 0's first fetch after the cancel never answered"));
    void'(tb_check(
        !dir_first_hit[0] && !dir_err[0],
        $sformatf(
            "hart 0's line B after the cancel: first hit %0b err %0b", dir_first_hit[0], dir_err[0])
    ));
  end
  dq[0].delete();
  cur_valid[0]   = 1'b0;
  cancel_stop_h1 = 1'b1;
  while (!cancel_h1_stopped) @(posedge clk);
  wait_cycles(700);
  void'(tb_check(
      cancel_h1_fetches >= 2, $sformatf("hart 1 fetched only %0d times", cancel_h1_fetches)
  ));
  // The cancelled refill was not validated.
  mem_agent.cfg.read_latency = 4;
  a_refills = ar_count[line_a];
  fetch(1, line_a + 8, fh, err, nm);
  void'(tb_check(
      !fh && !err && ar_count[line_a] == a_refills + 1,
      $sformatf(
          "line A after its cancelled refill: first hit %0b err %0b refills %0d -> %0d",
          fh,
          err,
          a_refills,
          ar_count[line_a])
  ));
  idscp_dv_report::info(
      "icache_cancel", $sformatf(
      "directed part: hart 1 answered %0d fetches during the cancelled refill", cancel_h1_fetches));
  // Random traffic with cancels.
  for (int h = 0; h < 4; h++) dir_mode[h] = 1'b0;
  for (int h = 0; h < 4; h++) active[h] = (h < NumHarts);
  mem_agent.cfg.read_latency = 12;
  mem_agent.cfg.set_backpressure(70);
  spec_issue_pct = 10;
  begin
    int unsigned n_target;
    if (!$value$plusargs("reqs=%d", n_target)) n_target = 10000;
    n_target += n_rsp;
    while (n_rsp < n_target) begin
      int          h = $urandom_range(NumHarts - 1);
      int unsigned len = $urandom_range(40, 1);
      wait_cycles($urandom_range(300, 20));
      cancel_set[h] = 1'b1;
      wait_cycles(len);
      cancel_set[h] = 1'b0;
    end
  end
  void'(tb_check(
      n_cancelled_rsp > 0, $sformatf("%0d cancelled fetches answered", n_cancelled_rsp)
  ));
endtask
