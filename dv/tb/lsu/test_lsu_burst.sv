// Directed test lsu_burst, written from doc/units/lsu.rst ("Miss handling", "Uncached
// accesses") and the AXI4 manager's page ("RUSER poison"): R beats from the SoC that carry the
// RUSER poison bit, and refill bursts whose RLAST comes early or is missing.
//   poison on a refill beat: the load that waited for the refill takes a precise access fault
//     with poison, the line is not kept (the next load refetches it and gets memory data), and
//     the manager reports one uncorrectable ErrSrcBusRead event with syndrome bit 2;
//   poison on a device-window read: the load faults with poison, the same manager event;
//   a refill burst ending on its second beat, or running to a fifth: the load faults without
//     poison, the line is not kept, the load-store unit reports one uncorrectable ErrSrcBusRead
//     event (syndrome bit 0 short, bit 1 long) with the line address; the next load refetches.
// Only hart 0 runs, on the last line of a page (no prefetch runs past it).
task automatic burst_case(mg_mode_e mode, axi_id_class_e cls, bit [31:0] a, string what);
  idscp_err_expect x;
  if (mode == MgPoison) begin
    x = err_sb.expect_event(ErrSrcBusRead, SevUncorrectable, '0, 800, {what, " (manager)"});
    x.addr_mask = '0;
    x.check_syndrome = 1'b1;
    x.syndrome = 8'h04;
  end else begin
    x = err_sb.expect_event(ErrSrcBusRead, SevUncorrectable, 40'({a[31:5], 5'b0}), 800, what);
    x.check_syndrome = 1'b1;
    x.syndrome = (mode == MgShort) ? 8'h01 : 8'h02;
  end
  @(negedge clk);
  mg_poison_beat  = (cls == IdClassDcacheRefill) ? $urandom_range(3) : 0;  // one-beat reads
  mg_class        = cls;
  mg_mode         = mode;
  force_fault[0]  = 1'b1;
  force_poison[0] = (mode == MgPoison);
  hart_op[0].push_back(mk(0, LsuLoad, a, LsuSizeWord, '0));
  wait_hart_done(0);
  void'(tb_check(!force_fault[0], {what, ": the load did not complete"}));
  void'(tb_check(mg_mode == MgNone, {what, ": the burst was not modified"}));
  // The line (or the device word) is read again and gives memory data.
  hart_op[0].push_back(mk(0, LsuLoad, a, LsuSizeWord, '0));
  hart_op[0].push_back(mk(0, LsuLoad, a, LsuSizeWord, '0));
  wait_hart_done(0);
  repeat (20) @(posedge clk);
endtask

task automatic test_lsu_burst();
  mem_agent.cfg.read_latency  = 10;
  mem_agent.cfg.write_latency = 6;
  for (int k = 0; k < 12; k++) begin
    bit [31:0] line = 32'h800A_0FE0 + 32'(k * 32'h1000) + 32'($urandom_range(7) * 4);
    mg_mode_e mode = mg_mode_e'(1 + (k % 3));
    burst_case(mode, IdClassDcacheRefill, line, $sformatf("refill %s %0d", mode.name(), k));
  end
  for (int k = 0; k < 4; k++) begin
    burst_case(MgPoison, IdClassCmpUncached, 32'h4000_0200 + 32'(k * 8), $sformatf(
               "device read poison %0d", k));
  end
  void'(tb_check(mg_done == 16, $sformatf("%0d bursts modified, 16 expected", mg_done)));
  drain_and_compare();
endtask
