// Directed test lsu_unc_halt, written from the load-store unit page ("Uncached accesses",
// "Hart control"): an uncached access is performed only for an instruction that retires it.
// While the pipeline halts a hart (hart_unc_hold_i), a first issue of a device or peripheral
// access is answered replay with a wake in the next cycle and is not performed, so the
// debugger may resume the hart elsewhere; an access already performed stays pending
// (hart_unc_pend_o) until its re-issue takes the result, which the re-issue does with the hold
// raised (the pipeline lets it retire before it halts).
//   round A  with the hold raised before the first issue: a load of AbnCnt (the device register
//            with a read side effect of lsu_unc_abandon), a store to a device word and a load of
//            a register-bus register, each issued several times while held: no bus access, no
//            pending access; then abandoned (the pipeline resumes elsewhere), the hold dropped,
//            and a load of AbnCnt performed once;
//   round B  a load of AbnCnt whose first issue is performed, the hold raised while it is in
//            flight: pending from its replay until its re-issue (with the hold still raised)
//            takes the result; one bus read;
//   round C  the same for a device store and a register-bus load.
// Checks: every response against lsu_model (the AbnCnt values give a load no result of another
// access); the bus accesses of each word per round; hart_unc_pend_o.
localparam bit [31:0] HaltDevWord = 32'h4000_0a08;
localparam bit [31:0] HaltReg = PeriphBase + 32'h84;

function automatic int unsigned halt_bus_ops(bit [31:0] a, bit on_axi);
  idscp_reg_req_t rq[$];
  idscp_axi_txn   aq[$];
  return on_axi ? unc_axi_ops(a, 0, aq) : unc_reg_ops(0, a, 0, rq);
endfunction

// Issues r on hart 0 with the hold raised: answered replay, woken, re-issued after the wake
// (the testbench's pipeline does not halt), never performed. Then abandoned.
task automatic halt_refused(lsu_req_t r, bit on_axi, string what);
  int unsigned n0 = halt_bus_ops(r.addr, on_axi);
  int unsigned guard = 0;
  int unsigned replays = 0;
  unc_hold[0] = 1'b1;
  hold_on_replay[0] = 1'b1;
  hart_op[0].push_back(r);
  // Three replays, each woken by the unit (the wait of a refused start is one cycle).
  while (replays < 3 && guard < 400) begin
    while (!hart_hold[0] && guard < 400) begin
      @(posedge clk);
      guard++;
    end
    while (hart_wait[0] && guard < 400) begin
      @(posedge clk);
      guard++;
    end
    @(negedge clk);
    void'(tb_check(unc_pend[0] === 1'b0, {what, ": pending while refused"}));
    replays++;
    if (replays < 3) hart_hold[0] = 1'b0;
  end
  void'(tb_check(replays == 3 && guard < 400, {what, ": not answered replay with a wake"}));
  repeat (30) @(posedge clk);
  void'(tb_check(
      halt_bus_ops(
          r.addr, on_axi
      ) == n0,
      $sformatf(
          "%s: %0d bus accesses while the hart halts, expected 0",
          what,
          halt_bus_ops(
              r.addr, on_axi
          ) - n0)
  ));
  void'(tb_check(unc_pend[0] === 1'b0, {what, ": pending after the refusals"}));
  // The debugger resumes elsewhere: the instruction is not executed.
  @(negedge clk);
  void'(hart_op[0].pop_front());
  rp_forget(0, r);
  hold_on_replay[0] = 1'b0;
  hart_hold[0] = 1'b0;
  unc_hold[0] = 1'b0;
endtask

// Issues r on hart 0 without the hold; the hold rises once the access is in flight. The access
// stays pending until the re-issue, made with the hold raised, takes its result.
task automatic halt_after_start(lsu_req_t r, bit on_axi, string what);
  int unsigned n0 = halt_bus_ops(r.addr, on_axi);
  int unsigned guard = 0;
  hold_on_replay[0] = 1'b1;
  hart_op[0].push_back(r);
  while (!hart_hold[0] && guard < 400) begin
    @(posedge clk);
    guard++;
  end
  void'(tb_check(hart_hold[0], {what, ": the first issue was not answered replay"}));
  // Sampled between edges.
  @(negedge clk);
  unc_hold[0] = 1'b1;
  void'(tb_check(unc_pend[0] === 1'b1, {what, ": not pending after its first issue"}));
  while (hart_wait[0] && guard < 2000) begin
    @(negedge clk);
    void'(tb_check(unc_pend[0] === 1'b1, {what, ": not pending while in flight"}));
    guard++;
  end
  void'(tb_check(!hart_wait[0], {what, ": no wake after the first issue"}));
  repeat (5) @(negedge clk);
  void'(tb_check(unc_pend[0] === 1'b1, {what, ": not pending while its result is held"}));
  hold_on_replay[0] = 1'b0;
  hart_hold[0] = 1'b0;
  wait_hart_done(0);
  repeat (2) @(negedge clk);
  void'(tb_check(unc_pend[0] === 1'b0, {what, ": still pending after its re-issue"}));
  unc_hold[0] = 1'b0;
  repeat (30) @(posedge clk);
  void'(tb_check(
      halt_bus_ops(
          r.addr, on_axi
      ) == n0 + 1,
      $sformatf(
          "%s: %0d bus accesses, expected 1", what, halt_bus_ops(r.addr, on_axi) - n0)
  ));
endtask

task automatic test_lsu_unc_halt();
  int unsigned n0;
  mem_agent.cfg.read_latency = 12;
  mem_agent.cfg.write_latency = 12;
  issue_pct = 100;
  for (int k = 0; k < 3; k++) begin
    // Round A.
    halt_refused(mk(0, LsuLoad, AbnCnt, LsuSizeWord, '0), 1'b1, $sformatf("round A %0d load", k));
    halt_refused(mk(0, LsuStore, HaltDevWord, LsuSizeWord, 32'h5EED_0000 + 32'(k)), 1'b1, $sformatf(
                 "round A %0d store", k));
    halt_refused(mk(0, LsuLoad, HaltReg, LsuSizeWord, '0), 1'b0, $sformatf(
                 "round A %0d register load", k));
    n0 = abn_reads(AbnCnt);
    hart_op[0].push_back(mk(0, LsuLoad, AbnCnt, LsuSizeWord, '0));
    wait_hart_done(0);
    abn_expect_reads(AbnCnt, n0, 1, $sformatf("round A %0d after the hold", k));
    // Round B.
    halt_after_start(mk(0, LsuLoad, AbnCnt, LsuSizeWord, '0), 1'b1, $sformatf("round B %0d", k));
    // Round C.
    halt_after_start(mk(0, LsuStore, HaltDevWord, LsuSizeWord, 32'hD00D_0000 + 32'(k)), 1'b1,
                     $sformatf("round C %0d store", k));
    halt_after_start(mk(0, LsuLoad, HaltReg, LsuSizeWord, '0), 1'b0, $sformatf(
                     "round C %0d register load", k));
  end
  drain_and_compare();
endtask
