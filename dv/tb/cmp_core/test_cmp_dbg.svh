// +test=cmp_dbg (included in tb_cmp_core), program cmp_dbg: hart 0 has halt_req high through
// its reset and must halt before its first instruction (the compute pipeline page, "Hart
// control and debug"). Then, as the context transfer queue's loader does, abstract reads of
// the pc (the boot pc) and of x1 to x31 (zero after reset), abstract writes of x1 to x31 and
// of the pc at two cycles a word, and a resume: the written s6 shows in the program's first
// commit (s2 = s6), checked by the reference model, which takes the same writes. Later hart 0
// is halted in the middle of its loop: every abstract read must equal the model's register and
// pc; three single steps each retire exactly one instruction, then it resumes and finishes.
// dcsr (register 33) reads xdebugver 15, the halt cause (3 halt request, 4 step) and the
// privilege M; the machine CSRs (34 to 47) read as the model holds them, mhartid 1 + hart and
// misa 0x4010_1105 (the compute pipeline page), and an mscratch write reads back.

localparam logic [31:0] DbgMagic = 32'h1234_5678;

// dcsr of a halted hart in machine mode: xdebugver 15, cause, prv 3.
function automatic logic [31:0] dcsr_value(logic [2:0] cause);
  return {4'd15, 19'b0, cause, 4'b0, 2'b11};
endfunction

// Value the test writes into register i (s6, x22, gets the magic word).
function automatic logic [31:0] dbg_pattern(int i);
  return (i == 22) ? DbgMagic : ((32'h0100_0000 * i) + (32'h11 * i));
endfunction

task automatic test_dbg();
  logic [31:0] v;
  int unsigned n;
  n = 0;
  while (!dbg_rsp[0].halted && (n < 50)) begin
    @(negedge clk);
    n++;
  end
  dbg_drv[0].halt_req = 1'b0;
  if (!dbg_rsp[0].halted) sb.error("hart 0 not halted after leaving reset with halt_req");
  if (retired_cnt[0] != 0) sb.error("hart 0 retired an instruction before its halt");
  dbg_expect(0, 6'd32, BootPc, "pc at reset");
  dbg_expect(0, 6'd33, dcsr_value(3'd3), "dcsr at reset");
  dbg_expect(0, 6'd47, 32'd1, "mhartid");
  dbg_expect(0, 6'd35, 32'h4010_1105, "misa");
  // mstatus after reset, from the compute pipeline page: MIE 0, MPIE 0, MPP U.
  dbg_expect(0, 6'd34, 32'h0, "mstatus at reset");
  dbg_reg(0, 1'b1, 6'd38, 32'hCAFE_F00D, v);
  cpx.cmp[0].mscratch = 32'hCAFE_F00D;
  dbg_expect(0, 6'd38, 32'hCAFE_F00D, "mscratch written");
  for (int i = 1; i < 32; i++) dbg_expect(0, 6'(i), 32'h0, "after reset");
  // The loader's order: x1 to x31, then the pc; x0 ignores its write.
  for (int i = 1; i < 32; i++) begin
    dbg_reg(0, 1'b1, 6'(i), dbg_pattern(i), v);
    cpx.cmp[0].x[i] = dbg_pattern(i);
  end
  dbg_reg(0, 1'b1, 6'd0, 32'hFFFF_FFFF, v);
  dbg_reg(0, 1'b1, 6'd32, BootPc, v);
  cpx.cmp[0].pc = BootPc;
  dbg_expect(0, 6'd0, 32'h0, "x0");
  dbg_expect(0, 6'd22, DbgMagic, "written");
  dbg_expect(0, 6'd31, dbg_pattern(31), "written");
  dbg_expect(0, 6'd32, BootPc, "written pc");
  dbg_reg_idle(0);
  dbg_resume(0, 1'b0);
  // Halt in the loop and compare the architectural state with the model.
  wait (retired_cnt[0] >= 400);
  dbg_halt(0, 50);
  for (int i = 1; i < 32; i++) dbg_expect(0, 6'(i), cpx.cmp[0].x[i], "model register");
  dbg_expect(0, 6'd32, cpx.cmp[0].pc, "model pc");
  dbg_expect(0, 6'd33, dcsr_value(3'd3), "dcsr after a halt request");
  // MIE and MPIE as the model holds them (the model resets MPP to M, the page to U).
  dbg_reg(0, 1'b0, 6'd34, '0, v);
  if ((v & 32'h88) != (cpx.cmp[0].mstatus_value() & 32'h88)) begin
    sb.error($sformatf("hart 0: mstatus %08h, model %08h", v, cpx.cmp[0].mstatus_value()));
  end
  dbg_expect(0, 6'd36, cpx.cmp[0].mie, "mie");
  dbg_expect(0, 6'd37, cpx.cmp[0].mtvec, "mtvec");
  dbg_expect(0, 6'd38, cpx.cmp[0].mscratch, "mscratch");
  dbg_expect(0, 6'd39, cpx.cmp[0].mepc, "mepc");
  dbg_expect(0, 6'd40, cpx.cmp[0].mcause, "mcause");
  dbg_expect(0, 6'd41, cpx.cmp[0].mtval, "mtval");
  dbg_reg_idle(0);
  for (int s = 0; s < 3; s++) begin
    n = retired_cnt[0];
    dbg_resume(0, 1'b1);
    dbg_wait_halted(0, 50);
    if (retired_cnt[0] != n + 1) begin
      sb.error($sformatf("single step %0d retired %0d instructions", s, retired_cnt[0] - n));
    end
    dbg_expect(0, 6'd32, cpx.cmp[0].pc, "pc after a step");
    dbg_expect(0, 6'd33, dcsr_value(3'd4), "dcsr after a step");
    dbg_reg_idle(0);
  end
  dbg_resume(0, 1'b0);
  dbg_checks_done = 1'b1;
endtask
