// fe_accuracy: prediction-accuracy bounds derived from the front end's unit page (test plan,
// "Compute front end bounds"), with the deterministic set-up of fe_rate. Hart 0 alone on a
// loop kernel (a call and a return, an inner loop of +trip=<n> iterations closed by a
// conditional branch, a JAL back), trained for +train=<n> passes, then measured for +pops=<n>
// instructions: at most one mispredict per pass (the loop exit), none of them on the JAL, the
// call or the return, and at most 4 cycles per redirect. Then the BTB invalidation: after a
// reset of hart 0, and after a FENCE.I of hart 0 with its writeback redirect, the first call
// (a JAL that hit the BTB in every trained pass) is mispredicted.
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
