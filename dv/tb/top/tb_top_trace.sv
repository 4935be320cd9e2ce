// Writer of trace.log for the top-level testbench: one line per retirement record of either
// core, in the format of doc/testplan.rst, section "Trace format" (core, decimal hart id, pc,
// instruction, then the register write, load address, store address and data masked to the
// access size, or the trap cause and value).
class tb_top_trace;

  int              fd;
  longint unsigned records = 0;

  function new(string path);
    fd = $fopen(path, "w");
    if (fd == 0) idscp_dv_report::error("trace", {"cannot open ", path});
  endfunction

  // Store size in bytes from the instruction encoding (compressed stores, SC and AMOs are
  // words).
  static function int unsigned store_bytes(logic [31:0] insn);
    if (insn[1:0] != 2'b11) return 4;
    if (insn[6:0] == 7'b0101111) return 4;
    if (insn[6:0] != 7'b0100011) return 4;
    if (insn[13:12] == 2'b00) return 1;
    if (insn[13:12] == 2'b01) return 2;
    return 4;
  endfunction

  static function logic [31:0] store_data(idscp_pkg::idscp_trace_t r);
    int unsigned n = store_bytes(r.insn);
    if (n == 1) return {24'h0, r.mem_wdata[7:0]};
    if (n == 2) return {16'h0, r.mem_wdata[15:0]};
    return r.mem_wdata;
  endfunction

  static function string line(string core, int unsigned hartid, idscp_pkg::idscp_trace_t r);
    string s;
    s = $sformatf("%s %0d %08h %08h", core, hartid, r.pc, r.insn);
    if (r.trap) return {s, $sformatf(" trap %08h %08h", r.cause, r.tval)};
    if (r.rd_we && (r.rd != 5'd0)) s = {s, $sformatf(" x%0d=%08h", r.rd, r.rd_wdata)};
    if (r.mem_valid && !r.mem_we) s = {s, $sformatf(" ld %08h", r.mem_addr)};
    if (r.mem_valid && r.mem_we) s = {s, $sformatf(" st %08h %08h", r.mem_addr, store_data(r))};
    return s;
  endfunction

  function void write(string core, int unsigned hartid, idscp_pkg::idscp_trace_t r);
    records++;
    if (fd != 0) $fdisplay(fd, "%s", line(core, hartid, r));
  endfunction

  function void close();
    if (fd != 0) $fclose(fd);
    fd = 0;
  endfunction

endclass
