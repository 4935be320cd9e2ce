// Top-level testbench, included in module tb_top after tb_top_irq_dbg.svh (whose debugger tasks
// it uses): the debugger of top_devcnt_dbg (dv/tests/cases/top_devcnt_dbg_cmp.c). Compute hart 0
// reads its counter register of top_devcnt (tb_top_devcnt.svh) through one load instruction;
// the debugger halts it at random times, and a halt whose dpc is that load is resumed past it
// with the load's destination register a5 set to 0 (the instruction skipped, as a debugger
// that resumes elsewhere does). A bus read performed for the skipped instruction would leave
// its counter value unseen by the program and make the bus reads exceed the hart's count
// (devcnt_end_checks). Written from the load-store unit page ("Uncached accesses") and the
// compute pipeline page ("Hart control and debug"): a halt lands only between architectural
// accesses. End checks: at least DevDbgMinHalts halts, and at least DevDbgMinOnBus of them
// requested while hart 0's counter read was on the bus (the case the rule is about; the list
// lines lengthen the AXI4 latency so that most of the hart's time is spent there).
localparam logic [31:0] DevDbgMark = 32'h8004_0620;  // DEVDBG_MARK(0)
localparam int unsigned DevDbgRegA5 = 15;
localparam int unsigned DevDbgMinHalts = 12;
localparam int unsigned DevDbgMaxHalts = 80;
localparam int unsigned DevDbgMinOnBus = 4;

logic        [31:0] devdbg_load_pc;
bit                 devdbg_known = 1'b0;
bit                 devdbg_done = 1'b0;
int unsigned        devdbg_halts = 0;
int unsigned        devdbg_skips = 0;
int unsigned        devdbg_on_bus = 0;  // halts requested while the read was on the bus
bit                 devdbg_inflight = 1'b0;
logic        [ 7:0] devdbg_ar_id;

// The load's address, stored by hart 0 at its start.
always @(posedge clk_core) begin
  if (running && (test_name == "top_devcnt_dbg") && cmp_tr.valid && (cmp_hart == '0) && is_store(
          cmp_tr
      ) && (cmp_tr.mem_addr == DevDbgMark)) begin
    devdbg_load_pc = cmp_tr.mem_wdata;
    devdbg_known   = 1'b1;
  end
end

// Hart 0's counter read on the SoC port: from its AR to its R.
always @(posedge clk_core) begin
  if (rst_core_n && (test_name == "top_devcnt_dbg")) begin
    if (m_if.ar_valid && m_if.ar_ready && (m_if.ar_addr[39:3] == 37'(DevCntSocBase >> 3))) begin
      devdbg_inflight = 1'b1;
      devdbg_ar_id    = m_if.ar_id;
    end else if (devdbg_inflight && m_if.r_valid && m_rready && (m_if.r_id == devdbg_ar_id)) begin
      devdbg_inflight = 1'b0;
    end
  end
end

initial begin
  logic [31:0] pc;
  wait (apb_agent != null && running);
  if (test_name == "top_devcnt_dbg") begin
    while (!devdbg_known) @(posedge clk_core);
    while (!hart_reported[0] && (devdbg_halts < DevDbgMaxHalts)) begin
      repeat ($urandom_range(150, 0)) @(posedge clk_core);
      if (hart_reported[0]) break;
      if (devdbg_inflight) devdbg_on_bus++;
      dbg_halt(1);
      devdbg_halts++;
      dbg_rdreg(1, DbgRegDpc, pc);
      if (pc == devdbg_load_pc) begin
        dbg_wrreg(1, DevDbgRegA5, 32'h0);
        dbg_wrreg(1, DbgRegDpc, pc + 32'd4);
        devdbg_skips++;
      end
      dbg_resume(1, 1'b0);
    end
    devdbg_done = 1'b1;
  end
end

function automatic void devcnt_dbg_end_checks();
  if (test_name != "top_devcnt_dbg") return;
  checks++;
  if (!devdbg_done) begin
    idscp_dv_report::error("top", "devcnt_dbg: the debugger's sequence did not end");
  end
  checks++;
  if (devdbg_halts < DevDbgMinHalts || devdbg_on_bus < DevDbgMinOnBus) begin
    idscp_dv_report::error("top", $sformatf(
                           "devcnt_dbg: %0d halts, %0d with the read on the bus (want %0d and %0d)",
                           devdbg_halts,
                           devdbg_on_bus,
                           DevDbgMinHalts,
                           DevDbgMinOnBus
                           ));
  end else begin
    idscp_dv_report::info("top", $sformatf(
                          "devcnt_dbg: %0d halts, %0d with the read on the bus, %0d skips",
                          devdbg_halts,
                          devdbg_on_bus,
                          devdbg_skips
                          ));
  end
endfunction
