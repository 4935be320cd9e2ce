// Directed test lsu_ecc_stuck, written from doc/units/lsu.rst ("Data cache", ECC: a double-bit
// error that stays in the RAM). Stuck cells are modelled by re-arming the data injection with
// the same two bits after each done pulse, so every refill of the line writes word 0 with the
// same double-bit error. Hart 0 loads word 0 of the line. Expected: the first lookup finds the
// error (one correctable ErrSrcDcacheData event), the line is refetched, the second lookup
// finds it again (one uncorrectable ErrSrcDcacheData event) and the load then completes with an
// access fault with poison, within a bound of cycles. Then the injection is removed; the load
// refetches and returns the word, and a load of another word of the line (no error there) is
// answered from memory. Lines on the last line of a page: no prefetch writes the array.
bit                stuck_arm = 1'b0;
bit          [6:0] stuck_bit_a;
bit          [6:0] stuck_bit_b;
int unsigned       stuck_fired = 0;

always @(posedge clk) begin
  if (rst_n && stuck_arm) begin
    if (lsu_inj_done[idscp_lsu_pkg::LsuInjData] === 1'b1) begin
      stuck_fired++;
      lsu_inj[idscp_lsu_pkg::LsuInjData].arm <= 1'b0;
    end else if (!lsu_inj[idscp_lsu_pkg::LsuInjData].arm) begin
      lsu_inj[idscp_lsu_pkg::LsuInjData] <= '{
          arm: 1'b1,
          double_err: 1'b1,
          bit_a: stuck_bit_a,
          bit_b: stuck_bit_b
      };
    end
  end
end

task automatic ecc_stuck_round(int unsigned k);
  bit [31:0] line = 32'h800A_0FE0 + 32'(k * 32'h1000);
  longint unsigned t0;
  idscp_err_expect x;
  string what = $sformatf("stuck double error, line %08h", line);
  stuck_bit_a = 7'($urandom_range(18));
  stuck_bit_b = 7'(19 + $urandom_range(19));
  @(negedge clk);
  stuck_arm = 1'b1;
  repeat (2) @(posedge clk);
  x = err_sb.expect_event(ErrSrcDcacheData, SevCorrectable, 40'(line), 800, {what, ": first"});
  x = err_sb.expect_event(ErrSrcDcacheData, SevUncorrectable, 40'(line), 800, {what, ": again"});
  force_fault[0] = 1'b1;
  force_poison[0] = 1'b1;
  t0 = cyc;
  hart_op[0].push_back(mk(0, LsuLoad, line, LsuSizeWord, '0));
  while (hart_op[0].size() != 0 && cyc - t0 < 2000) @(posedge clk);
  void'(tb_check(hart_op[0].size() == 0, {what, ": the load made no progress in 2000 cycles"}));
  if (hart_op[0].size() != 0) begin
    // Drop the load so that the rest of the test can run.
    hart_op[0].delete();
    force_fault[0] = 1'b0;
  end
  void'(tb_check(!force_fault[0], {what, ": the load did not fault"}));
  @(negedge clk);
  stuck_arm = 1'b0;
  lsu_inj[idscp_lsu_pkg::LsuInjData].arm = 1'b0;
  repeat (4) @(posedge clk);
  // Without the stuck cells the line is refetched clean.
  hart_op[0].push_back(mk(0, LsuLoad, line, LsuSizeWord, '0));
  hart_op[0].push_back(mk(0, LsuLoad, line + 12, LsuSizeWord, '0));
  wait_hart_done(0);
endtask

task automatic test_lsu_ecc_stuck();
  mem_agent.cfg.read_latency = 6;
  mem_agent.cfg.write_latency = 6;
  issue_pct = 100;
  for (int unsigned k = 0; k < 4; k++) ecc_stuck_round(k);
  drain_and_compare();
endtask
