// icache_random: every hart fetches random addresses (hot lines, a region three times the
// cache, lines of one set with more tags than ways, the top of the memory window, the ITCM with
// random grants, err and poison, and faulting regions), the front end's same-cycle requests,
// AXI4 latency and back-pressure changed every 500 cycles, invalidations, and two resets under
// traffic. +reqs=<n> responses (default 20000).
task automatic test_icache_random();
  int unsigned     n_target;
  int unsigned     resets_done = 0;
  longint unsigned last_change = 0;
  if (!$value$plusargs("reqs=%d", n_target)) n_target = 20000;
  mem_agent.cfg.set_backpressure(70);
  mem_agent.cfg.read_latency = 3;
  spec_issue_pct = 20;
  tcm_err_pct    = 10;
  while (n_rsp < n_target) begin
    @(posedge clk);
    if (cyc - last_change >= 500) begin
      last_change = cyc;
      mem_agent.cfg.read_latency = $urandom_range(30, 1);
      mem_agent.cfg.set_backpressure($urandom_range(100, 40));
      tcm_grant_pct = $urandom_range(100, 30);
      if ($urandom_range(5) == 0) inv_pulse = 1'b1;
    end
    if (resets_done < 2 && n_rsp > (resets_done + 1) * n_target / 3) begin
      resets_done++;
      do_reset($urandom_range(5, 1));
    end
  end
  if (NumHarts > 1) begin
    void'(tb_check(n_hum > 0, "no hit while another hart's refill was in flight"));
  end
endtask
