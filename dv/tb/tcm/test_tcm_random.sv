// Test tcm_random / tcm_reset: the traffic windows are initialised with full-word writes; a
// directed cycle sends one request to each of the ITCM and the two DTCM banks (all three must
// be granted together); then random traffic on all five ports with random valid patterns
// (reads, full and partial writes, AMOs, firewall violations, erroring addresses and strobes),
// random ECC injections (single and double bit) into idle words and starve_limit changes, all
// checked by the engine against the model. tcm_reset adds resets under traffic, each followed
// by the zero fill of every bank (no request accepted meanwhile, all words zero afterwards).
// Partial writes by ctrl_d and sub over injected double errors repair the words.
task automatic test_tcm_random(input int unsigned cycles, input bit with_reset);
  int unsigned par_before;
  bit [7:0]    limits[5] = '{8'd0, 8'd1, 8'd3, 8'd8, 8'd20};
  init_windows();
  // Bank parallelism: ITCM, DTCM bank 0 and DTCM bank 1 in one cycle.
  par_before = par3;
  dir_q[0].push_back(mk_req(0, itcm_lo + 8, 1'b0, 8'hFF, '0, AmoNone));
  dir_q[2].push_back(mk_req(2, dtcm_lo + 8, 1'b0, 8'h0F, '0, AmoNone));
  dir_q[3].push_back(mk_req(3, priv_end + 4, 1'b0, 8'hF0, '0, AmoNone));
  drain();
  void'(tb_check(par3 == par_before + 1, "ITCM, DTCM bank 0 and bank 1 not granted together"));
  random_on  = 1'b1;
  inject_pct = 6;
  for (int unsigned c = 0; c < cycles; c++) begin
    if (c % 250 == 0) begin
      for (int p = 0; p < 5; p++) valid_pct[p] = $urandom_range(100, 0);
    end
    if (c % 2000 == 1000) begin
      starve_limit_next = limits[$urandom_range(4)];
      idscp_dv_report::info("tb_tcm", $sformatf(
                            "cycle %0d: starve_limit %0d", cyc, starve_limit_next));
    end
    if (with_reset && c % 3000 == 1500) request_reset();
    @(posedge clk);
  end
  inject_pct = 0;
  drain();
  for (int p = 0; p < 5; p++) begin
    void'(tb_check(grants[p] > 100, $sformatf("port %0d granted only %0d times", p, grants[p])));
  end
  void'(tb_check(injected > 10, $sformatf("only %0d ECC injections", injected)));
  void'(tb_check(model.repairs > 0, "no repair of an uncorrectable word"));
  for (int b = 0; b < 3; b++) begin
    idscp_dv_report::info("tb_tcm", $sformatf(
                          {
                            "bank %0d: reservations cmp_d %0d, cmp_if %0d, scrubber %0d, ",
                            "time-outs %0d; cmp_d waits checked %0d (longest %0d), cmp_if %0d ",
                            "(longest %0d)"
                          },
                          b,
                          model.arb.holdings[b][0],
                          model.arb.holdings[b][1],
                          model.arb.holdings[b][2],
                          model.arb.timeouts[b],
                          mon.w_checked[b][0],
                          mon.w_max[b][0],
                          mon.w_checked[b][1],
                          mon.w_max[b][1]
                          ));
  end
  idscp_dv_report::info("tb_tcm", $sformatf(
                        {
                          "grants %0d/%0d/%0d/%0d/%0d, %0d injections, %0d repairs, %0d error ",
                          "events, longest compute denial %0d, longest ctrl_d wait %0d, %0d ",
                          "starvation grants"
                        },
                        grants[0],
                        grants[1],
                        grants[2],
                        grants[3],
                        grants[4],
                        injected,
                        model.repairs,
                        err_sb.seen,
                        max_deny_cmp,
                        mon.max_deny_ctrl,
                        mon.starve_grants
                        ));
endtask
