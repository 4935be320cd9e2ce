// fe_rate and fe_accuracy: fetch-rate, redirect-latency and prediction-accuracy bounds
// derived from the front end's unit page (test plan, "Compute front end bounds"). The cache
// always hits and is always ready, the pipeline model pops a valid head in every cycle and
// resolves each instruction in the cycle after its pop, and nothing else redirects, so every
// figure is deterministic.
//
// fe_rate: (1) hart 0 alone on a straight-line kernel of +len=<n> instructions closed by a JAL
// back: per pass at most two bubbles (hart 0 poppable, head not valid), for the taken JAL (a
// taken prediction made in IF2 costs two slots, one made in IF1 none); a 32-bit instruction
// that starts in parcel 3 costs none, since a hart alone keeps three words queued or in
// flight; so one buffer entry per cycle otherwise; (2) every hart on its own straight-line kernel: no cycle
// without a poppable valid head (the pipeline takes one instruction per cycle in all); (3) the
// redirect latency of every mispredict and trap whose target fits in its fetch word is at
// most 4 cycles.
// fe_accuracy: hart 0 alone on a loop kernel (a call and a return, an inner loop of +trip=<n>
// iterations closed by a conditional branch, a JAL back), trained for +train=<n> passes, then
// measured for +pops=<n> instructions: at most one mispredict per pass (the loop exit), none
// of them on the JAL, the call or the return, and at most 4 cycles per redirect. Then the BTB
// invalidation: after a reset of hart 0, and after a FENCE.I of hart 0 with its writeback
// redirect, the first call (a JAL that hit the BTB in every trained pass) is mispredicted.
task automatic bound_setup();
  miss_pct       = 0;
  ready_pct      = 100;
  stale_wake_pct = 0;
  pop_pct        = 100;
  resolve_delay  = 0;
  trap_pm        = 0;
  toggles_on     = 1'b0;
endtask

// Resets the front end and starts the harts in mask at the first instruction of their
// program; the others stay disabled (their program is never fetched).
task automatic bound_start(bit [3:0] mask);
  pipe_run = 1'b0;
  @(negedge clk);
  rst_n = 1'b0;
  for (int h = 0; h < NumHarts; h++) begin
    hart_rst[h]      = 1'b1;
    hart_fetch_en[h] = mask[h];
    hart_sleep[h]    = 1'b0;
    hart_boot_pc[h]  = prog[h].starts[0];
    redirect_hart(h, hart_boot_pc[h]);
    cstack[h].delete();
    rst_left[h]    = 0;
    en_left[h]     = 0;
    sleep_left[h]  = 0;
    idle_cycles[h] = 0;
    lat_pending[h] = 1'b0;
  end
  repeat (3) @(negedge clk);
  rst_n = 1'b1;
  repeat (2) @(negedge clk);
  pipe_hart_mask = mask;
  hart_rst       = '0;
  pipe_run       = 1'b1;
endtask

function automatic void bound_clear();
  for (int h = 0; h < 4; h++) n_bubble[h] = 0;
  n_empty     = 0;
  acc_ctrl    = 0;
  acc_mispred = 0;
endfunction

task automatic test_fe_rate();
  int unsigned     len;
  int unsigned     passes;
  longint unsigned c0;
  int unsigned     p0;
  int unsigned     v0;
  if (!$value$plusargs("len=%d", len)) len = 60;
  bound_setup();
  for (int h = 0; h < NumHarts; h++) begin
    prog[h] = new();
    prog[h].gen_straight(32'h8000_0000 + 32'(h * 32'h1_0000) + 32'(h * 6), len);
  end
  // (1) hart 0 alone.
  bound_start(4'h1);
  run_pops(20 * len);
  bound_clear();
  v0 = visits[0].exists(prog[0].back_pc) ? visits[0][prog[0].back_pc] : 0;
  c0 = cyc;
  p0 = total_pops();
  run_pops(200 * len);
  passes = visits[0][prog[0].back_pc] - v0;
  idscp_dv_report::info("fe_rate", $sformatf(
                        "hart 0 alone: %0d instructions in %0d cycles, %0d passes, %0d bubbles",
                        total_pops() - p0,
                        cyc - c0,
                        passes,
                        n_bubble[0]
                        ));
  void'(tb_check(passes >= 150, $sformatf("hart 0 alone: only %0d passes of the kernel", passes)));
  idscp_dv_report::info("fe_rate", $sformatf(
                        "hart 0 alone: %0d instructions per pass, %0d of them straddle two words",
                        len,
                        prog[0].n_straddle
                        ));
  void'(tb_check(prog[0].n_straddle > 0, "hart 0 alone: no straddling instruction in the kernel"));
  void'(tb_check(
      n_bubble[0] <= 2 * (passes + 1),
      $sformatf(
          "hart 0 alone: %0d bubbles in %0d passes, bound 2 per pass", n_bubble[0], passes)
  ));
  void'(tb_check(n_mispred == 0 || lat_count > 0, "hart 0 alone: no redirect latency measured"));
  // (2) every hart.
  if (NumHarts > 1) begin
    bound_start(4'((1 << NumHarts) - 1));
    run_pops(20 * len * NumHarts);
    bound_clear();
    c0 = cyc;
    p0 = total_pops();
    run_pops(100 * len * NumHarts);
    idscp_dv_report::info("fe_rate", $sformatf(
                          "%0d harts: %0d instructions in %0d cycles, %0d empty cycles",
                          NumHarts,
                          total_pops() - p0,
                          cyc - c0,
                          n_empty
                          ));
    void'(tb_check(
        n_empty == 0,
        $sformatf(
            "%0d harts: %0d cycles without a valid head, bound 0", NumHarts, n_empty)
    ));
    void'(tb_check(
        total_pops() - p0 >= cyc - c0 - 1,
        $sformatf(
            "%0d harts: %0d instructions in %0d cycles, bound one per cycle",
            NumHarts,
            total_pops() - p0,
            cyc - c0)
    ));
  end
  idscp_dv_report::info("fe_rate", $sformatf(
                        "redirect latency: %0d redirects, longest %0d cycles", lat_count, lat_max));
  void'(tb_check(lat_max <= 4, $sformatf("redirect latency %0d cycles, bound 4", lat_max)));
endtask

task automatic test_fe_accuracy();
  int unsigned n;
  int unsigned trip_n;
  int unsigned train;
  int unsigned passes;
  int unsigned v0;
  int unsigned mis0;
  if (!$value$plusargs("pops=%d", n)) n = 20000;
  if (!$value$plusargs("trip=%d", trip_n)) trip_n = 5;
  if (!$value$plusargs("train=%d", train)) train = 30;
  bound_setup();
  for (int h = 0; h < NumHarts; h++) begin
    prog[h] = new();
    prog[h].gen_loop(32'h8000_0000 + 32'(h * 32'h1_0000), 6, trip_n);
  end
  bound_start(4'h1);
  while ((visits[0].exists(
      prog[0].back_pc
  ) ? visits[0][prog[0].back_pc] : 0) < train) begin
    @(posedge clk);
  end
  bound_clear();
  lat_max        = 0;
  n_exit_mispred = 0;
  v0             = visits[0][prog[0].back_pc];
  mis0           = n_mispred;
  run_pops(n);
  passes = visits[0][prog[0].back_pc] - v0;
  idscp_dv_report::info("fe_accuracy", $sformatf(
                        {
                          "hart 0, loop of %0d iterations: %0d passes, %0d control transfers, ",
                          "%0d mispredicts (%0d at the loop exit), %0d bubbles, longest ",
                          "redirect %0d cycles"
                        },
                        trip_n,
                        passes,
                        acc_ctrl,
                        acc_mispred,
                        n_exit_mispred,
                        n_bubble[0],
                        lat_max
                        ));
  void'(tb_check(passes * (trip_n + 3) > 100, $sformatf("only %0d passes measured", passes)));
  void'(tb_check(
      acc_mispred <= passes + 1,
      $sformatf(
          "%0d mispredicts in %0d passes of a loop of %0d iterations, bound 1 per pass",
          acc_mispred,
          passes,
          trip_n)
  ));
  void'(tb_check(
      acc_mispred == n_exit_mispred,
      $sformatf(
          "%0d mispredicts other than the loop exit (JAL, call, return), bound 0",
          acc_mispred - n_exit_mispred)
  ));
  void'(tb_check(lat_max <= 4, $sformatf("redirect latency %0d cycles, bound 4", lat_max)));
  void'(tb_check(n_mispred - mis0 == acc_mispred, "mispredict counters disagree"));
  // BTB invalidation by a hart reset, then by a FENCE.I.
  for (int ev = 0; ev < 2; ev++) begin
    bit [31:0] call_pc = prog[0].starts[1];
    run_pops(500);
    @(posedge clk);
    watch_pc[0]    = call_pc;
    watch_done[0]  = 1'b0;
    watch_armed[0] = 1'b1;
    if (ev == 0) begin
      rst_pc[0]  = prog[0].starts[0];
      rst_now[0] = 1'b1;
    end else begin
      fencei_pc[0]  = prog[0].starts[0];
      fencei_now[0] = 1'b1;
    end
    for (int w = 0; w < 200 && !watch_done[0]; w++) @(posedge clk);
    void'(tb_check(watch_done[0], "the call was not resolved after the event"));
    void'(tb_check(
        watch_mispred[0],
        $sformatf(
            "the first call after a %s was predicted from a BTB entry written before it",
            (ev == 0) ? "hart reset" : "FENCE.I")
    ));
    idscp_dv_report::info("fe_accuracy", $sformatf(
                          "first call after a %s: %s",
                          (ev == 0) ? "hart reset" : "FENCE.I",
                          watch_mispred[0] ? "mispredicted (no BTB entry)" : "predicted"
                          ));
  end
endtask
