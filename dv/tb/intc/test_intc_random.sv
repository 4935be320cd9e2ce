// Test intc_random: random sources through the interrupt agent (level and edge, pulse widths
// of one to three cycles, random delays) with a handler per context that claims while its
// meip is high and completes after a random service time; devices withdraw level requests
// that wait too long; random register traffic from every requester kind (priorities,
// thresholds, enables, trigger changes, MSIP, MTIMECMP, reads and refused accesses), hart
// resets in the middle of a handler, and sub-cycle pulses on random sources. The environment
// checks every answer and line.
class test_intc_random extends intc_test_base;

  int unsigned n;

  function new(intc_env env_i, int unsigned n);
    super.new("intc_random", env_i);
    this.n = n;
  endfunction

  function bit [63:0] rand64();
    return {$urandom, $urandom};
  endfunction

  function idscp_pkg::idscp_src_kind_e rand_kind();
    int unsigned r = $urandom_range(99);
    if (r < 40) return idscp_pkg::SrcCtrl;
    if (r < 75) return idscp_pkg::SrcHart;
    if (r < 85) return idscp_pkg::SrcAxiSub;
    if (r < 95) return idscp_pkg::SrcDebug;
    return (r < 97) ? idscp_pkg::SrcScrub : idscp_pkg::SrcCache;
  endfunction

  function idscp_reg_txn rand_access();
    idscp_pkg::idscp_src_kind_e k = rand_kind();
    bit [1:0] h = 2'($urandom_range(3));
    int unsigned r = $urandom_range(99);
    int unsigned c = $urandom_range(4);
    bit [14:0] off;
    idscp_reg_txn t;
    bit we = ($urandom_range(1) == 1);
    bit [31:0] wd = $urandom;
    bit [3:0] be = ($urandom_range(3) == 0) ? 4'($urandom_range(15)) : 4'hF;
    if (k != idscp_pkg::SrcHart) h = 2'd0;
    if (r < 25) begin
      off = 15'(4 * $urandom_range(63));
      wd  = 32'($urandom_range(7));
    end else if (r < 35) begin
      off = ctx_off(c, 2);
      wd  = 32'($urandom_range(3));
    end else if (r < 45) begin
      off = ctx_off(c, $urandom_range(1));
    end else if (r < 50) begin
      off = ($urandom_range(1) == 0) ? OffTrigLo : OffTrigHi;
      we  = 1'b0;
    end else if (r < 62) begin
      off = ($urandom_range(1) == 0) ? OffPendLo : OffPendHi;
    end else if (r < 70) begin
      off = tmr_off(c, 2);
      wd  = 32'($urandom_range(1));
    end else if (r < 78) begin
      off = tmr_off(c, $urandom_range(1));
      // Compare values near the running mtime
      wd = we ? (($urandom_range(1) == 0) ? model.mtime_lo + 32'($urandom_range(300)) : 32'd0) : '0;
    end else if (r < 86) begin
      off = ($urandom_range(1) == 0) ? OffMtimeLo : OffMtimeHi;
      we  = 1'b0;
    end else if (r < 92) begin
      // Mostly completions of random IDs (a claim outside a handler stays in service)
      off = ctx_off(c, 3);
      we  = ($urandom_range(4) != 0);
      wd  = 32'($urandom_range(63));
    end else begin
      bit [14:0] bad[6] = '{15'h110, 15'h0FFE, 15'h1010, 15'h1500, 15'h410C, 15'h7FFC};
      off = bad[$urandom_range(5)];
    end
    t = new(k, h, 16'(off), we, wd, be);
    return t;
  endfunction

  task sources();
    for (int unsigned i = 0; i < n / 12; i++) begin
      idscp_dv_pkg::idscp_irq_txn t = new();
      // Half of the interrupts on four busy sources, so that edges arrive while in service
      t.src   = ($urandom_range(1) == 0) ? $urandom_range(ns - 1) : $urandom_range(3) * (ns / 4);
      t.delay = $urandom_range(12);
      t.width = 1 + $urandom_range(2);
      void'(env_i.irq.driver.seq_mbx.try_put(t));
      wait_cycles($urandom_range(10));
    end
  endtask

  // Pulses shorter than a cycle or spanning an edge, on random sources; each starts and ends
  // outside the 100 ps before a rising edge where the environment samples the pins.
  task glitches();
    forever begin
      int unsigned st = 100 + $urandom_range(2200);
      int unsigned en = 100 + $urandom_range(2200);
      int unsigned w = (en > st && $urandom_range(1) == 0) ? en - st : 2500 + en - st;
      wait_cycles($urandom_range(40));
      env_i.glitch.pulse($urandom_range(ns - 1), st, w);
    end
  endtask

  // A device withdraws a level request that waited 150 cycles.
  task withdraw();
    int unsigned held[64];
    foreach (held[s]) held[s] = 0;
    forever begin
      wait_cycles(1);
      for (int unsigned s = 0; s < ns; s++) begin
        held[s] = env_i.irq.driver.level_q[s] ? held[s] + 1 : 0;
        if (held[s] % 150 == 149) env_i.ack_next[s] = 1'b1;
      end
    end
  endtask

  task hart_resets();
    forever begin
      int unsigned c;
      wait_cycles(200 + $urandom_range(400));
      c = 1 + $urandom_range(nh - 1);
      if (env_i.handler[c].wait_n != 0) begin
        env_i.handler[c].enabled = 1'b0;
        env_i.handler[c].abort();
        @(negedge vif.clk_i);
        vif.hart_rst[c-1] = 1'b1;
        repeat (1 + $urandom_range(2)) @(negedge vif.clk_i);
        vif.hart_rst[c-1] = 1'b0;
        env_i.handler[c].enabled = 1'b1;
      end
    end
  endtask

  virtual task run();
    bit [63:0] hot = '0;
    bit [63:0] edges;
    for (int unsigned i = 0; i < 4; i++) hot[i*(ns/4)] = 1'b1;
    // The busy sources are edge sources that some context always takes
    edges = (rand64() & rand64()) | hot;
    for (int unsigned s = 0; s < ns; s++)
      set_prio(s, hot[s] ? 3 + $urandom_range(4) : $urandom_range(7));
    set_trigger(edges);
    for (int unsigned c = 0; c < nc; c++) begin
      enable(c, rand64() | ((c == 0) ? hot : rand64()));
      thresh(c, $urandom_range(2));
    end
    env_i.handlers_on = 1'b1;
    fork
      sources();
      withdraw();
      hart_resets();
      glitches();
    join_none
    for (int unsigned i = 0; i < n / 8; i++) begin
      env_i.reg_drv.add(rand_access());
      wait_cycles(2 + $urandom_range(10));
      if (i % 200 == 199) begin
        // Trigger change now and then
        edges = edges ^ (64'd1 << $urandom_range(ns - 1));
        set_trigger(edges);
      end
    end
    disable fork;
    env_i.handlers_on = 1'b0;
    wait_cycles(50);
    begin
      int unsigned claimed = 0;
      int unsigned zero = 0;
      for (int unsigned c = 0; c < nc; c++) begin
        claimed += env_i.handler[c].n_claimed;
        zero += env_i.handler[c].n_zero;
      end
      idscp_dv_report::info(name, $sformatf(
                            {
                              "%0d accesses (%0d err), %0d claims, %0d empty, ",
                              "%0d completions, %0d ignored, ",
                              "%0d by hart reset, %0d deferred edges, %0d pulses, ",
                              "%0d claim retries, %0d cycles a request waited"
                            },
                            env_i.reg_drv.n_acc,
                            env_i.reg_drv.n_err,
                            model.n_claims,
                            model.n_empty,
                            model.n_completes,
                            model.n_ignored,
                            model.n_rst_comp,
                            model.n_defer_edges,
                            env_i.glitch.n_pulses,
                            model.n_retries,
                            env_i.reg_drv.n_held
                            ));
      void'(check(
          claimed > 20 && model.n_completes > 10 && env_i.reg_drv.n_err > 5,
          "random run too thin: few claims, completions or refusals"
      ));
    end
  endtask

endclass
