// Top-level testbench, included in module tb_top: the counter registers of top_devcnt
// (dv/tests/cases/top_devcnt.h), a device with a read side effect behind the AXI4 memory agent,
// and the test's end checks (test plan, "Top level").
// Each hart's counter is one 8-byte word of the device window, DEVCNT(h) = 0x4000_0800 + 8h
// (SoC address: the device window's base 0x10_4000_0000 plus the offset). Every AR of that word
// accepted at the SoC port increments the hart's count and writes it into the agent's memory
// before the agent takes the read data (its read latency), so each bus read returns a new
// value. End checks for top_devcnt and top_devcnt_dbg: every hart reported DEVCNT_PASS with
// its last value equal to the bus reads of its counter (every architectural read performed on
// the bus exactly once, none answered from an older access); the control core's part checks
// the interrupts of top_devcnt, tb_top_devcnt_dbg.svh the debugger's halts of top_devcnt_dbg.
localparam logic [31:0] DevCntBase = 32'h4000_0800;
localparam longint unsigned DevCntSocBase = 64'h10_4000_0800;

int unsigned devcnt_reads[4];

function automatic bit devcnt_test();
  return (test_name == "top_devcnt") || (test_name == "top_devcnt_dbg");
endfunction

always @(posedge clk_core) begin
  if (rst_core_n && devcnt_test() && m_if.ar_valid && m_if.ar_ready) begin
    for (int unsigned h = 0; h < NumHarts; h++) begin
      if (m_if.ar_addr[39:3] == 37'((DevCntSocBase + 64'(8 * h)) >> 3)) begin
        devcnt_reads[h]++;
        for (int unsigned b = 0; b < 8; b++) begin
          mem_agent.mem.write_byte(DevCntSocBase + 64'(8 * h + b),
                                   (b < 4) ? 8'(devcnt_reads[h] >> (8 * b)) : 8'h00);
        end
      end
    end
  end
end

function automatic void devcnt_end_checks();
  if (!devcnt_test()) return;
  for (int unsigned h = 0; h < NumHarts; h++) begin
    checks++;
    if (!hart_reported[h]) begin
      idscp_dv_report::error("top", $sformatf("devcnt: hart %0d reported no result", h));
    end else if (hart_result[h][31:16] != 16'h600D) begin
      idscp_dv_report::error(
          "top", $sformatf(
          "devcnt: hart %0d result %08h (values read twice or never)", h, hart_result[h]));
    end else if (32'(hart_result[h][15:0]) != devcnt_reads[h]) begin
      idscp_dv_report::error("top", $sformatf(
                             "devcnt: hart %0d read up to %0d, the counter saw %0d bus reads",
                             h,
                             hart_result[h][15:0],
                             devcnt_reads[h]
                             ));
    end else begin
      idscp_dv_report::info(
          "top", $sformatf("devcnt: hart %0d: %0d reads, each performed once", h, devcnt_reads[h]));
    end
  end
endfunction
