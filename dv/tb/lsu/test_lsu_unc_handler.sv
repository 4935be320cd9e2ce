// Directed test lsu_unc_handler, written from the load-store unit page ("Uncached accesses"): a device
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

// A handler of device and register loads and stores to other words; the interrupted load and
// its checks are unc_interrupted_load of lsu_unc_irq.
task automatic unc_handler_round(bit on_axi, int unsigned handler_ops);
  bit [31:0] a = on_axi ? HdlDev : HdlReg;
  lsu_req_t handler[$];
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
  unc_interrupted_load(a, on_axi, handler, $sformatf(
                       "%s load, handler with %0d device and register accesses",
                       on_axi ? "device" : "register",
                       handler_ops
                       ));
endtask

task automatic test_lsu_unc_handler();
  mem_agent.cfg.read_latency = 8;
  mem_agent.cfg.write_latency = 8;
  issue_pct = 100;
  for (int k = 0; k < 8; k++) unc_handler_round(k[0], 1 + k);
  drain_and_compare();
endtask
