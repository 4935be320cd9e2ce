// Directed test lsu_unc_irq, written from the load-store unit page ("Uncached accesses"): a device or
// peripheral access is performed exactly once, also when the hart takes an interrupt between the
// first issue (answered replay, the access sent) and its replay. Hart 0 issues a load of a device
// word (or a register-bus register) and is parked past its wake, as the pipeline does when an
// interrupt is taken; the handler then runs memory-window, DTCM and fence requests of hart 0,
// and returns; the load is issued again. The testbench counts the AXI4 reads of the device word
// (register-bus reads of the register) issued by hart 0: exactly one per load, and the load
// returns the word (lsu_model). Afterwards the same load is issued once more and must be
// performed again (a new access), and the word is stored and reloaded to show the new value.
localparam bit [31:0] IrqDev = 32'h4000_0084;
localparam bit [31:0] IrqReg = PeriphBase + 32'hC0;

// One interrupted uncached load of word a (an AXI4 device word, or a register-bus register when
// on_axi is 0), shared with lsu_unc_handler: hart 0 issues the load and is parked past its
// wake, as the pipeline does when an interrupt is taken after the access was sent; the
// handler's requests then run in front of the parked load, which is issued again. Checks:
// exactly one bus read of the word by hart 0, the value the word held (lsu_model), and one more
// bus read for the next load of the word (a new access).
task automatic unc_interrupted_load(bit [31:0] a, bit on_axi, lsu_req_t handler[$], string what);
  int unsigned n0 = unc_reads(0, a, on_axi);
  int unsigned guard = 0;
  bit [31:0] exp = model.read(a, 4);
  hold_on_replay[0] = 1'b1;
  hart_op[0].push_back(mk(0, LsuLoad, a, LsuSizeWord, '0));
  while (!hart_hold[0]) @(posedge clk);
  // The interrupt arrives after the access was sent: wait for its result to be held.
  while (hart_wait[0] && guard < 2000) begin
    @(posedge clk);
    guard++;
  end
  void'(tb_check(!hart_wait[0], {what, ": no wake after the first issue"}));
  // The handler: its requests go in front of the parked load.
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

// A handler of memory-window, DTCM and fence requests.
task automatic unc_irq_round(bit on_axi, int unsigned handler_ops);
  bit [31:0] a = on_axi ? IrqDev : IrqReg;
  lsu_req_t handler[$];
  for (int unsigned i = 0; i < handler_ops; i++) begin
    bit [31:0] ha;
    case (i % 4)
      0: ha = DtcmBase + Cfg.DtcmBytes / 4 + 32'h100 + 32'(4 * $urandom_range(15));
      1: ha = 32'h8010_0000 + 32'(4 * $urandom_range(255));
      default: ha = 32'h8010_0400 + 32'(4 * $urandom_range(255));
    endcase
    if (i % 3 == 2) handler.push_back(mk(0, LsuFence, '0, LsuSizeWord, '0));
    else if (i % 2 == 0) handler.push_back(mk(0, LsuStore, ha, LsuSizeWord, $urandom));
    else handler.push_back(mk(0, LsuLoad, ha, LsuSizeWord, '0));
  end
  unc_interrupted_load(a, on_axi, handler, $sformatf(
                       "%s load, %0d handler requests", on_axi ? "device" : "register", handler_ops
                       ));
  // A store of a new value, then a load that must see it.
  hart_op[0].push_back(mk(0, LsuStore, a, LsuSizeWord, $urandom));
  hart_op[0].push_back(mk(0, LsuLoad, a, LsuSizeWord, '0));
  wait_hart_done(0);
endtask

task automatic test_lsu_unc_irq();
  mem_agent.cfg.read_latency = 8;
  mem_agent.cfg.write_latency = 8;
  issue_pct = 100;
  for (int k = 0; k < 8; k++) unc_irq_round(k[0], 1 + 2 * k);
  drain_and_compare();
endtask
