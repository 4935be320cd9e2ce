// fe_rate: fetch-rate and redirect-latency bounds derived from the front end's unit page
// (test plan, "Compute front end bounds"), with the cache always hitting and ready, the
// pipeline model popping a valid head in every cycle and resolving each instruction in the
// next cycle, and no trap, so every figure is deterministic. (1) Hart 0 alone on a
// straight-line kernel of +len=<n> instructions closed by a JAL back: per pass at most two
// bubbles (hart 0 poppable, head not valid), for the taken JAL (a taken prediction made in IF2
// costs two slots, one made in IF1 none); a 32-bit instruction that starts in parcel 3 costs
// none, since a hart alone keeps three words queued or in flight; so one buffer entry per
// cycle otherwise. (2) Every hart on its own straight-line kernel: no cycle without a poppable
// valid head (the pipeline takes one instruction per cycle in all). (3) The redirect latency
// of every mispredict and trap whose target fits in its fetch word is at most 4 cycles.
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
