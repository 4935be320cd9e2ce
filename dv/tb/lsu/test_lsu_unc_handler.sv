// Directed test lsu_unc_handler, written from doc/units/lsu.rst ("Uncached accesses"): a device
// or peripheral access interrupted between its first issue and its replay is performed exactly
// once, also when the interrupt handler itself makes device and peripheral accesses. Hart 0
// issues a load of a device word (or of a register-bus register) and is parked past its wake,
// as the pipeline does when an interrupt is taken; the handler then loads other device words
// and registers, stores to another register and to the device window, and returns; the
// interrupted load is issued again. Expected: exactly one bus read of the interrupted word per
// load (AXI4 reads for the device window, register-bus reads for a register), the value the
// word held (lsu_model), every handler access performed once; the next load of the word is a
// new access (one more bus read).
localparam bit [31:0] HdlDev = 32'h4000_0184;
localparam bit [31:0] HdlReg = PeriphBase + 32'hB0;

task automatic unc_handler_round(bit on_axi, int unsigned handler_ops);
  bit [31:0] a = on_axi ? HdlDev : HdlReg;
  string what = $sformatf(
      "%s load, handler with %0d device and register accesses",
      on_axi ? "device" : "register",
      handler_ops
  );
  int unsigned n0 = unc_reads(0, a, on_axi);
  int unsigned guard = 0;
  bit [31:0] exp = model.read(a, 4);
  lsu_req_t handler[$];
  hold_on_replay[0] = 1'b1;
  hart_op[0].push_back(mk(0, LsuLoad, a, LsuSizeWord, '0));
  while (!hart_hold[0]) @(posedge clk);
  // The interrupt is taken after the access was sent: wait for its result to be held.
  while (hart_wait[0] && guard < 2000) begin
    @(posedge clk);
    guard++;
  end
  void'(tb_check(!hart_wait[0], {what, ": no wake after the first issue"}));
  // The handler's own uncached accesses, other words than the interrupted one.
  for (int unsigned i = 0; i < handler_ops; i++) begin
    bit [31:0] dev = 32'h4000_0200 + 32'(4 * $urandom_range(31));
    bit [31:0] rg = PeriphBase + 32'h40 + 32'(4 * $urandom_range(15));
    case (i % 4)
      0: handler.push_back(mk(0, LsuLoad, dev, LsuSizeWord, '0));
      1: handler.push_back(mk(0, LsuLoad, rg, LsuSizeWord, '0));
      2: handler.push_back(mk(0, LsuStore, rg, LsuSizeWord, $urandom));
      default: handler.push_back(mk(0, LsuStore, dev, LsuSizeWord, $urandom));
    endcase
  end
  for (int i = handler.size() - 1; i >= 0; i--) hart_op[0].push_front(handler[i]);
  hold_on_replay[0] = 1'b0;
  @(negedge clk);
  hart_hold[0] = 1'b0;
  wait_hart_done(0);
  repeat (30) @(posedge clk);
  void'(tb_check(
      unc_reads(
          0, a, on_axi
      ) == n0 + 1,
      $sformatf(
          "%s: %0d bus reads of the word, expected 1", what, unc_reads(0, a, on_axi) - n0)
  ));
  void'(tb_check(
      done_rdata[0] == exp,
      $sformatf(
          "%s: returned %08h, the word holds %08h", what, done_rdata[0], exp)
  ));
  // The next load of the word is a new access.
  hart_op[0].push_back(mk(0, LsuLoad, a, LsuSizeWord, '0));
  wait_hart_done(0);
  repeat (30) @(posedge clk);
  void'(tb_check(
      unc_reads(
          0, a, on_axi
      ) == n0 + 2,
      $sformatf(
          "%s: the next load made %0d bus reads, expected 1",
          what,
          unc_reads(
              0, a, on_axi
          ) - n0 - 1)
  ));
endtask

task automatic test_lsu_unc_handler();
  mem_agent.cfg.read_latency = 8;
  mem_agent.cfg.write_latency = 8;
  issue_pct = 100;
  for (int k = 0; k < 8; k++) unc_handler_round(k[0], 1 + k);
  drain_and_compare();
endtask
