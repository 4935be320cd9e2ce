// Top-level testbench, included in module tb_top: probes, stimulus and checks of the tests of
// error injection, logging and the scrubber (programs top_err_*). errors_end_checks() runs at
// the end of every test and checks only the tests this file names.
// Testbench devices (control-core stores in the device window, seen in the retirement trace):
//   ERR_SUB_ADDR   address of the next subordinate write; bit 0 = 1 expects SLVERR, 0 OKAY
//   ERR_SUB_DATA   the requester agent writes this word at that address over s_axi (secure,
//                  privileged), checks the response, then writes the reply word
//                  0x5A00_0000 | (sequence << 8) | bresp into the public DTCM (ErrReplyAddr)
//   ERR_POISON     memory-window hart address: the AXI4 memory returns the beat holding it
//                  with RUSER bit 0 set, once, on the next read burst that covers it
//   ERR_BENCH      DTCM word address: the next acceptance of a control-core data read of that
//                  word starts the uncorrectable-error-to-interrupt measurement
// Read-only probes: the TCM's control-core data request handshake, the control core's mip
// bit 16 (u_csr.mip_q.ferr), the error management unit's bank valid bits, and the three copies
// of the control core's voted mscratch and mcause (voter self-test).
// End checks: top_err_lock (six subordinate writes, each with its expected response),
// top_err_poison (one poisoned beat), top_err_voter (copies disagreed, agree at the end),
// top_err_ue6_bench (prints BENCH ue_to_irq_cycles, the worse of the two end points; target 6).

localparam logic [31:0] ErrSubAddrDev = 32'h4000_0020;
localparam logic [31:0] ErrSubDataDev = 32'h4000_0024;
localparam logic [31:0] ErrPoisonDev = 32'h4000_0028;
localparam logic [31:0] ErrBenchDev = 32'h4000_002C;
localparam logic [31:0] ErrReplyAddr = MboxBase + 32'h100;

// Subordinate writes requested by the program.
logic        [31:0] err_sub_addr = '0;
int unsigned        err_sub_writes = 0;
int unsigned        err_sub_bad = 0;
int unsigned        err_sub_seq = 0;

task automatic err_sub_write(logic [31:0] addr, logic [31:0] data);
  bit    [ 1:0] resp;
  bit    [ 1:0] rresp;
  bit    [ 1:0] expected;
  logic  [31:0] word_addr;
  logic  [31:0] reply;
  string        kind;
  word_addr = {addr[31:2], 2'b00};
  expected  = addr[0] ? 2'b10 : 2'b00;
  kind      = addr[0] ? "locked window" : "open";
  sub_agent.write_word(64'(word_addr), 64'(data), 8'h0F, resp);
  // The retirement comparison's model memory takes the testbench's own write once it is
  // answered OKAY, before the reply word that the program waits for.
  if (resp == 2'b00 && rsb != null) rsb.cpx.mem.write(word_addr, 4, data);
  err_sub_writes++;
  checks++;
  if (resp != expected) begin
    err_sub_bad++;
    idscp_dv_report::error(
        "top", $sformatf(
        "subordinate write %08h: response %0d, expected %0d (%s)", word_addr, resp, expected, kind
        ));
  end else begin
    idscp_dv_report::info("top", $sformatf(
                          "subordinate write %08h: response %0d as expected", word_addr, resp));
  end
  err_sub_seq++;
  reply = 32'h5A00_0000 | (err_sub_seq << 8) | 32'(resp);
  sub_agent.write_word(64'(ErrReplyAddr), 64'(reply), 8'h0F, rresp);
  if (rresp != 2'b00) begin
    idscp_dv_report::error("top", $sformatf("reply write to %08h answered %0d", ErrReplyAddr, rresp
                           ));
  end
endtask

// RUSER poison of one beat.
bit                       err_poison_armed = 1'b0;
logic        [      31:0] err_poison_addr = '0;
bit                       err_poison_track = 1'b0;
logic        [MgrIdW-1:0] err_poison_id = '0;
int unsigned              err_poison_beat = 0;
int unsigned              err_poison_count = 0;
int unsigned              err_poison_beats = 0;

always_comb begin
  err_ruser = err_poison_track && m_if.r_valid && (m_if.r_id[MgrIdW-1:0] == err_poison_id) &&
      (err_poison_count == err_poison_beat);
end

always @(posedge clk_core) begin
  longint unsigned soc;
  longint unsigned base;
  longint unsigned bytes;
  if (running) begin
    if (err_poison_track && m_if.r_valid && m_rready &&
        m_if.r_id[MgrIdW-1:0] == err_poison_id) begin
      if (err_ruser) begin
        err_poison_beats++;
        err_poison_track = 1'b0;
        idscp_dv_report::info(
            "top", $sformatf(
            "RUSER poison on beat %0d of ID %0h at cycle %0d", err_poison_beat, err_poison_id, cycle
            ));
      end
      err_poison_count++;
    end
    if (err_poison_armed && m_arvalid && m_if.ar_ready) begin
      soc   = soc_addr(err_poison_addr);
      base  = longint'(m_araddr);
      bytes = (longint'(m_arlen) + 1) << m_arsize;
      if (soc >= base && soc < base + bytes) begin
        err_poison_armed = 1'b0;
        err_poison_track = 1'b1;
        err_poison_id    = m_arid;
        err_poison_beat  = int'((soc - base) >> m_arsize);
        err_poison_count = 0;
      end
    end
  end
end

// Uncorrectable-error-to-interrupt latency: from the TCM's acceptance of the control core's
// read of the injected word to mip bit 16 and to the first new valid record bank.
bit                                 err_bench_armed = 1'b0;
logic            [            31:0] err_bench_addr = '0;
longint unsigned                    err_bench_start = 0;
longint                             err_bench_mip = -1;
longint                             err_bench_rec = -1;
bit                                 err_bench_on = 1'b0;
logic            [Cfg.ErrBanks-1:0] err_bench_banks0 = '0;

always @(posedge clk_core) begin
  if (running) begin
    if (err_bench_on) begin
      if (err_bench_mip < 0 && u_dut.u_ctrl.u_csr.mip_q.ferr) begin
        err_bench_mip = longint'(cycle - err_bench_start);
      end
      if (err_bench_rec < 0 && ((u_dut.u_emu.u_alloc.bank_valid_q & ~err_bench_banks0) != 0)) begin
        err_bench_rec = longint'(cycle - err_bench_start);
      end
      if (err_bench_mip >= 0 && err_bench_rec >= 0) err_bench_on = 1'b0;
    end
    if (err_bench_armed && u_dut.ctrl_d_req_valid && u_dut.ctrl_d_req_ready &&
        !u_dut.ctrl_d_req.we && u_dut.ctrl_d_req.addr[31:2] == err_bench_addr[31:2]) begin
      err_bench_armed  = 1'b0;
      err_bench_on     = 1'b1;
      err_bench_start  = cycle;
      err_bench_banks0 = u_dut.u_emu.u_alloc.bank_valid_q;
    end
  end
end

// Voter self-test: cycles in which the copies of mscratch disagree (one copy flipped).
int unsigned err_voter_mm_cycles = 0;

always @(posedge clk_core) begin
  if (running && u_dut.u_ctrl.u_csr.u_mscratch_q.mismatch_o) err_voter_mm_cycles++;
end

function automatic bit err_copies_agree();
  return u_dut.u_ctrl.u_csr.u_mscratch_q.copy_a_q == u_dut.u_ctrl.u_csr.u_mscratch_q.copy_b_q &&
      u_dut.u_ctrl.u_csr.u_mscratch_q.copy_a_q == u_dut.u_ctrl.u_csr.u_mscratch_q.copy_c_q &&
      u_dut.u_ctrl.u_csr.u_mcause_q.copy_a_q == u_dut.u_ctrl.u_csr.u_mcause_q.copy_b_q &&
      u_dut.u_ctrl.u_csr.u_mcause_q.copy_a_q == u_dut.u_ctrl.u_csr.u_mcause_q.copy_c_q;
endfunction

// Program requests.
always @(posedge clk_core) begin
  if (running && is_store(ctrl_tr)) begin
    if (ctrl_tr.mem_addr == ErrSubAddrDev) err_sub_addr = ctrl_tr.mem_wdata;
    if (ctrl_tr.mem_addr == ErrSubDataDev) begin
      fork
        automatic logic [31:0] a = err_sub_addr;
        automatic logic [31:0] d = ctrl_tr.mem_wdata;
        err_sub_write(a, d);
      join_none
    end
    if (ctrl_tr.mem_addr == ErrPoisonDev) begin
      err_poison_addr  = ctrl_tr.mem_wdata;
      err_poison_armed = 1'b1;
    end
    if (ctrl_tr.mem_addr == ErrBenchDev) begin
      err_bench_addr  = ctrl_tr.mem_wdata;
      err_bench_armed = 1'b1;
      err_bench_mip   = -1;
      err_bench_rec   = -1;
    end
  end
end

function automatic void errors_end_checks();
  longint worse;
  bit     poison_test;
  if (test_name.substr(0, 11) == "top_err_lock") begin
    checks++;
    if (err_sub_writes != 6 || err_sub_bad != 0) begin
      idscp_dv_report::error("top", $sformatf(
                             "lock: %0d subordinate writes (%0d wrong responses), expected 6",
                             err_sub_writes,
                             err_sub_bad
                             ));
    end
  end
  poison_test = test_name.substr(0, 13) == "top_err_poison";
  poison_test |= test_name.substr(0, 16) == "top_err_wrongpath";
  if (poison_test) begin
    checks++;
    if (err_poison_beats != 1) begin
      idscp_dv_report::error("top", $sformatf(
                             "poison: %0d beats returned with RUSER poison, expected 1 (armed %0d)",
                             err_poison_beats,
                             err_poison_armed
                             ));
    end
  end
  if (test_name.substr(0, 12) == "top_err_voter") begin
    checks++;
    if (err_voter_mm_cycles == 0 || !err_copies_agree()) begin
      idscp_dv_report::error("top", $sformatf(
                             "voter: mscratch copies disagreed in %0d cycles, agree at end %0d",
                             err_voter_mm_cycles,
                             err_copies_agree()
                             ));
    end else begin
      idscp_dv_report::info(
          "top", $sformatf(
          "voter: mscratch copies disagreed in %0d cycles, agree at end", err_voter_mm_cycles));
    end
  end
  if (test_name.substr(0, 10) == "top_err_ue6") begin
    checks++;
    if (err_bench_mip < 0 || err_bench_rec < 0) begin
      idscp_dv_report::error("top", $sformatf(
                             "ue_to_irq: end point not seen (mip %0d, record %0d, armed %0d)",
                             err_bench_mip,
                             err_bench_rec,
                             err_bench_armed
                             ));
    end else begin
      worse = (err_bench_mip > err_bench_rec) ? err_bench_mip : err_bench_rec;
      idscp_dv_report::info(
          "top", $sformatf(
          "ue_to_irq: mip bit 16 at %0d, record valid at %0d", err_bench_mip, err_bench_rec));
      if (bench_on) $display("BENCH ue_to_irq_cycles %0d target 6", worse);
      if (worse > 6) begin
        idscp_dv_report::error("top", $sformatf("ue_to_irq: %0d cycles, target 6", worse));
      end
    end
  end
endfunction
