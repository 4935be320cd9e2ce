// Idaho-SCP reference model: retirement records, their comparison and their trace.log line.
//
// compare() checks a DUT record against the model's: pc, trap, cause and tval of a trap, the
// instruction encoding (not for an interrupt, which has no instruction), the register write
// and the memory access (address, direction and store data within the access size), with the
// second register write of a Zilsd LD (rd_pair_we, rd_wdata_hi) and the upper store word of an
// SD (mem_wdata_hi). The instruction field is not compared on interrupts and instruction
// access faults. line() writes one record in the trace format of the test plan, section
// "Trace format".
class idscp_model_retire;

  // Store size in bytes from an instruction encoding (0: not a store).
  static function int unsigned store_bytes(logic [31:0] insn);
    if (insn[1:0] != 2'b11) return 4;  // C.SW, C.SWSP
    if (insn[6:0] == 7'b0101111) return 4;  // SC, AMO
    if (insn[6:0] != 7'b0100011) return 0;
    unique case (insn[13:12])
      2'b00:   return 1;
      2'b01:   return 2;
      default: return 4;
    endcase
  endfunction

  // Zilsd SD: STORE opcode, funct3 3 (8 bytes; the upper word is in mem_wdata_hi).
  static function bit is_store_pair(logic [31:0] insn);
    return (insn[6:0] == 7'b0100011) && (insn[14:12] == 3'b011);
  endfunction

  static function logic [31:0] store_data(idscp_pkg::idscp_trace_t r);
    int unsigned n;
    n = store_bytes(r.insn);
    if (n == 0) n = 4;
    return r.mem_wdata & idscp_model_hart::store_mask(n);
  endfunction

  static function bit is_failed_sc(idscp_pkg::idscp_trace_t r);
    return (r.insn[6:0] == 7'b0101111) && (r.insn[31:27] == 5'b00011) && r.rd_we &&
           (r.rd_wdata != 32'h0);
  endfunction

  static function bit compare(idscp_pkg::idscp_trace_t dut, idscp_pkg::idscp_trace_t exp,
                              output string why);
    why = "";
    if (dut.pc != exp.pc) why = {why, $sformatf(" pc %08h/%08h", dut.pc, exp.pc)};
    if (dut.trap != exp.trap) why = {why, $sformatf(" trap %0d/%0d", dut.trap, exp.trap)};
    if (exp.trap) begin
      if (dut.cause != exp.cause) why = {why, $sformatf(" cause %08h/%08h", dut.cause, exp.cause)};
      if (dut.tval != exp.tval) why = {why, $sformatf(" tval %08h/%08h", dut.tval, exp.tval)};
    end
    // An interrupt has no instruction; an instruction access fault has none that was fetched.
    if (!(exp.trap && (exp.cause[31] || (exp.cause == 32'd1))) && (dut.insn != exp.insn)) begin
      why = {why, $sformatf(" insn %08h/%08h", dut.insn, exp.insn)};
    end
    if (!exp.trap && !dut.trap) begin
      if (dut.rd_we != exp.rd_we) why = {why, $sformatf(" rd_we %0d/%0d", dut.rd_we, exp.rd_we)};
      else if (exp.rd_we && ((dut.rd != exp.rd) || (dut.rd_wdata != exp.rd_wdata))) begin
        why = {why, $sformatf(" x%0d=%08h/x%0d=%08h", dut.rd, dut.rd_wdata, exp.rd, exp.rd_wdata)};
      end
      if (dut.rd_pair_we != exp.rd_pair_we) begin
        why = {why, $sformatf(" rd_pair_we %0d/%0d", dut.rd_pair_we, exp.rd_pair_we)};
      end else if (exp.rd_pair_we && (dut.rd_wdata_hi != exp.rd_wdata_hi)) begin
        why = {
          why,
          $sformatf(
              " x%0d=%08h/x%0d=%08h", dut.rd + 1, dut.rd_wdata_hi, exp.rd + 1, exp.rd_wdata_hi
          )
        };
      end
      if (is_failed_sc(exp)) begin
        // A failed SC accessed no memory; a DUT may still report the attempt.
        if (dut.mem_we) why = {why, " failed SC reported as a store"};
      end else if ((dut.mem_valid != exp.mem_valid) ||
                   (exp.mem_valid && (dut.mem_we != exp.mem_we))) begin
        why = {
          why, $sformatf(" mem %0d%0d/%0d%0d", dut.mem_valid, dut.mem_we, exp.mem_valid, exp.mem_we)
        };
      end else if (exp.mem_valid) begin
        if (dut.mem_addr != exp.mem_addr)
          why = {why, $sformatf(" addr %08h/%08h", dut.mem_addr, exp.mem_addr)};
        if (exp.mem_we && (store_data(dut) != store_data(exp))) begin
          why = {why, $sformatf(" data %08h/%08h", store_data(dut), store_data(exp))};
        end
        if (exp.mem_we && is_store_pair(exp.insn) && (dut.mem_wdata_hi != exp.mem_wdata_hi)) begin
          why = {why, $sformatf(" data_hi %08h/%08h", dut.mem_wdata_hi, exp.mem_wdata_hi)};
        end
      end
    end
    return why == "";
  endfunction

  static function string line(string core, int unsigned hartid, idscp_pkg::idscp_trace_t r);
    string s;
    s = $sformatf("%s %0d %08h %08h", core, hartid, r.pc, r.insn);
    if (r.trap) return {s, $sformatf(" trap %08h %08h", r.cause, r.tval)};
    if (r.rd_we && (r.rd != 0)) s = {s, $sformatf(" x%0d=%08h", r.rd, r.rd_wdata)};
    if (r.rd_we && r.rd_pair_we && (r.rd != 0)) begin
      s = {s, $sformatf(" x%0d=%08h", r.rd + 5'd1, r.rd_wdata_hi)};
    end
    if (r.mem_valid && !r.mem_we) s = {s, $sformatf(" ld %08h", r.mem_addr)};
    if (r.mem_valid && r.mem_we) s = {s, $sformatf(" st %08h %08h", r.mem_addr, store_data(r))};
    if (r.mem_valid && r.mem_we && is_store_pair(r.insn)) begin
      s = {s, $sformatf(" %08h", r.mem_wdata_hi)};
    end
    return s;
  endfunction

endclass
