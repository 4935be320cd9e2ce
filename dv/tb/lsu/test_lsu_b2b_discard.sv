// Directed test lsu_b2b_discard, written from doc/units/lsu.rst ("Request after a replay or
// fault") and the compute pipeline page ("Back-to-back memory operations of one hart"). The
// test drives hart 0's requests itself, one cycle apart: the older one (R1) is answered with a
// replay (a memory-window miss), an access fault (an unmapped address) or the completion of a
// FENCE.I, and the younger one (R2) is presented in the cycle of that answer. R2 is an AMO add
// to a memory-window word, an AMO add to a DTCM word or a store to a device word. Expected: R2
// is answered with replay and has no side effect; after R1 completes, R2 is issued again and
// performed once (the AMO words hold one addition, checked by lsu_model and at the end against
// memory; the device word is written by exactly one AXI4 write, none before R2 is issued
// again).
localparam bit [31:0] B2bUnmapped = 32'h2000_0000;

// Presents r for hart 0 in the current cycle (after the engine's step of this negedge).
task automatic b2b_drive(lsu_req_t r);
  #1;
  lsu_req_valid = 1'b1;
  lsu_req       = r;
  issued        = 1'b1;
  issued_hart   = 0;
  issued_req    = r;
  issued_cancel = 1'b0;
endtask

task automatic b2b_round(int unsigned kind_r1, int unsigned kind_r2, int unsigned k);
  lsu_req_t r1;
  lsu_req_t r2;
  bit [31:0] dev = 32'h4000_0300 + 32'(8 * k);
  int unsigned n_dev;
  idscp_axi_txn q[$];
  string what;
  case (kind_r1)
    0: r1 = mk(0, LsuLoad, 32'h800E_0FE0 + 32'(k * 32'h1000), LsuSizeWord, '0);
    1: r1 = mk(0, LsuLoad, B2bUnmapped, LsuSizeWord, '0);
    default: r1 = mk(0, LsuFenceI, '0, LsuSizeWord, '0);
  endcase
  case (kind_r2)
    0: r2 = mk(0, LsuAmo, 32'h800F_0FE0 + 32'(4 * k), LsuSizeWord, 32'd1, AmoAdd);
    1:
    r2 = mk(0, LsuAmo, DtcmBase + Cfg.DtcmBytes / 4 + 32'h200 + 32'(4 * k), LsuSizeWord, 32'd1,
            AmoAdd);
    default: r2 = mk(0, LsuStore, dev, LsuSizeWord, $urandom);
  endcase
  what = $sformatf("R1 %s, R2 %s %08h", r1.op.name(), r2.op.name(), r2.addr);
  void'(unc_axi_ops(dev, 0, q));
  n_dev = q.size();
  // The AMO's line is cached first, so that R2 would hit and perform at once.
  if (kind_r2 == 0) begin
    hart_op[0].push_back(mk(0, LsuLoad, r2.addr, LsuSizeWord, '0));
    wait_hart_done(0);
  end
  hart_hold[0] = 1'b1;
  hart_op[0].push_back(r1);
  hart_op[0].push_back(r2);
  if (kind_r1 == 2) begin
    // The FENCE.I's first issue waits for the invalidation; its replay completes it.
    @(negedge clk);
    b2b_drive(r1);
    @(negedge clk);
    while (hart_wait[0]) @(negedge clk);
  end else begin
    @(negedge clk);
  end
  b2b_drive(r1);
  @(negedge clk);
  // The engine has checked R1's answer; R2 goes in this same cycle.
  b2b_drive(r2);
  @(negedge clk);
  #1;
  void'(tb_check(
      lsu_rsp_valid === 1'b1 && lsu_rsp.hart == '0 && lsu_rsp.replay === 1'b1,
      $sformatf(
          "%s: R2 answered replay %0b fault %0b, expected replay",
          what,
          lsu_rsp.replay,
          lsu_rsp.fault)
  ));
  // A discarded request has no wake of its own; R1's replay (a miss) has one.
  if (kind_r1 != 0) hart_wait[0] = 1'b0;
  else while (hart_wait[0]) @(posedge clk);
  // Nothing of R2 may have reached the bus before it is issued again.
  repeat (30) @(posedge clk);
  if (kind_r2 == 2) begin
    void'(unc_axi_ops(dev, 0, q));
    void'(tb_check(
        q.size() == n_dev, $sformatf("%s: the discarded R2 wrote the device word", what)
    ));
  end
  @(negedge clk);
  hart_hold[0] = 1'b0;
  wait_hart_done(0);
  hart_op[0].push_back(mk(0, LsuFence, '0, LsuSizeWord, '0));
  wait_hart_done(0);
  repeat (40) @(posedge clk);
  if (kind_r2 == 2) begin
    void'(unc_axi_ops(dev, 0, q));
    void'(tb_check(
        q.size() == n_dev + 1,
        $sformatf(
            "%s: %0d AXI4 writes of the device word, expected 1", what, q.size() - n_dev)
    ));
  end
endtask

task automatic test_lsu_b2b_discard();
  mem_agent.cfg.read_latency = 10;
  mem_agent.cfg.write_latency = 6;
  issue_pct = 100;
  for (int unsigned k = 0; k < 9; k++) b2b_round(k % 3, k / 3, k);
  // The AMO words are read back through the model's check.
  for (int unsigned k = 0; k < 3; k++) begin
    hart_op[0].push_back(mk(0, LsuLoad, 32'h800F_0FE0 + 32'(4 * k), LsuSizeWord, '0));
    hart_op[0].push_back(
        mk(0, LsuLoad, DtcmBase + Cfg.DtcmBytes / 4 + 32'h200 + 32'(4 * k), LsuSizeWord, '0));
  end
  wait_hart_done(0);
  drain_and_compare();
endtask
