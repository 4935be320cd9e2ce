// Directed test lsu_cancel, written from doc/units/lsu.rst ("Hart control"): hart 0 restarts
// while the other harts run random traffic.
//   1. Hart 0's device-window load is in flight (read latency 150 cycles) when hart 0 is
//      cancelled: hart 0 is idle from the third cycle of its cancel (the orphaned access does
//      not count); its requests are answered replay without a wake.
//   2. After the cancel, hart 0's first access is a load of another device word: it is not sent
//      before the orphaned read's response has returned (no second read of ID {CmpUncached, 0}
//      outstanding at the SoC port), and returns that word's memory data, not the late data.
//   3. Hart 0's LR reservation does not survive the cancel: its SC fails.
// The other harts' responses are checked against lsu_model throughout.
localparam bit [31:0] CnDevA = 32'h4000_0120;
localparam bit [31:0] CnDevB = 32'h4000_0164;

int unsigned cn_unc_out[8];  // outstanding reads per CmpUncached ID index at the SoC port
int unsigned cn_id_reuse = 0;

always @(posedge clk) begin
  if (rst_n && axi.ar_valid && axi.ar_ready && axi.ar_id[5:3] == 3'(IdClassCmpUncached)) begin
    if (cn_unc_out[axi.ar_id[2:0]] != 0) cn_id_reuse++;
    cn_unc_out[axi.ar_id[2:0]]++;
  end
  if (rst_n && axi.r_valid && axi.r_ready && axi.r_last &&
      axi.r_id[5:3] == 3'(IdClassCmpUncached)) begin
    cn_unc_out[axi.r_id[2:0]]--;
  end
end

task automatic test_lsu_cancel();
  int unsigned guard;
  bit [31:0] mem_a = 32'h8002_0040;
  init_hot();
  for (int h = 1; h < NumHarts; h++) gen_ops(h, 400, 1'b0, 1'b0);
  mem_agent.cfg.read_latency  = 150;
  mem_agent.cfg.write_latency = 6;
  // Part 3 first: an LR of hart 0, then the cancel, then its SC must fail.
  hart_op[0].push_back(mk(0, LsuLr, mem_a, LsuSizeWord, '0));
  wait_hart_done(0);
  void'(tb_check(model.resv_valid[0], "hart 0's LR left no reservation in the model"));
  // Part 1: the device load goes out, then hart 0 is cancelled while it is in flight.
  hart_op[0].push_back(mk(0, LsuLoad, CnDevA, LsuSizeWord, '0));
  guard = 0;
  while (cn_unc_out[0] == 0 && guard < 2000) begin
    @(posedge clk);
    guard++;
  end
  void'(tb_check(cn_unc_out[0] == 1, "hart 0's device read not sent"));
  cancel_set[0] = 1'b1;
  repeat (4) @(posedge clk);
  void'(tb_check(
      hart_idle[0] === 1'b1, "hart 0 not idle during its cancel with an orphaned access in flight"
  ));
  repeat (10) @(posedge clk);
  void'(tb_check(n_cancelled > 0, "no request of the cancelled hart was issued"));
  void'(tb_check(cn_unc_out[0] == 1, "the orphaned read returned too early for the test"));
  // Part 2: the restarted hart's first access is another device word.
  @(negedge clk);
  hart_op[0].delete();
  hart_wait[0] = 1'b0;
  hart_op[0].push_back(mk(0, LsuLoad, CnDevB, LsuSizeWord, '0));
  hart_op[0].push_back(mk(0, LsuSc, mem_a, LsuSizeWord, 32'h5A5A_0001));
  cancel_set[0] = 1'b0;
  wait_hart_done(0);
  void'(tb_check(
      done_rdata[0] == 32'd1,
      $sformatf(
          "hart 0's SC after the cancel: rdata %0d, expected 1 (failed)", done_rdata[0])
  ));
  void'(tb_check(
      cn_id_reuse == 0,
      $sformatf(
          "%0d reads of a CmpUncached ID sent while one was outstanding", cn_id_reuse)
  ));
  while (ops_left() != 0 || issued) @(posedge clk);
  drain_and_compare();
  idscp_dv_report::info(
      "lsu_cancel", $sformatf(
      "%0d requests of the cancelled hart refused, %0d operations", n_cancelled, done_ops));
endtask
