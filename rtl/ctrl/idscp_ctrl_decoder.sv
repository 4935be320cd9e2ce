// RV32EMC decoder (combinational).
//
// Decodes a 32-bit (possibly expanded) instruction into ctrl_dec_t: ALU operation and operand
// sources, immediate, register fields, branch/jump, load/store, multiply/divide, CSR, MRET,
// WFI, FENCE.I, and the decode-time exceptions (illegal instruction, ECALL, EBREAK, and the
// fetch access fault passed in from the aligner). An illegal or faulting instruction has all
// its side-effect bits cleared so that no later stage acts on it.
// Illegal: unknown encodings, register fields naming x16-x31, unimplemented CSRs, writes to
// read-only CSRs, CSR access and MRET in user mode, WFI in user mode with mstatus.TW set.
module idscp_ctrl_decoder
  import idscp_ctrl_pkg::*;
  import idscp_riscv_pkg::*;
(
    input  logic       [31:0] insn_i,            // expanded instruction
    input  logic              rvc_illegal_i,     // the compressed form was illegal
    input  logic              fetch_fault_i,     // a parcel of the instruction faulted in IF
    input  logic              fetch_fault_hi_i,  // only the second parcel faulted
    input  ctrl_priv_e        priv_i,
    input  logic              tw_i,              // mstatus.TW: WFI is illegal in user mode
    output ctrl_dec_t         dec_o
);

  `include "idscp_assert.svh"

  logic      [ 6:0] opcode;
  logic      [ 2:0] funct3;
  logic      [ 6:0] funct7;
  logic      [ 4:0] rd_field;
  logic      [ 4:0] rs1_field;
  logic      [ 4:0] rs2_field;
  logic      [31:0] imm_i;
  logic      [31:0] imm_s;
  logic      [31:0] imm_b;
  logic      [31:0] imm_u;
  logic      [31:0] imm_j;
  logic             is_machine;

  ctrl_dec_t        dec;
  logic             illegal;
  logic             use_rd;  // the format has an rd field that must name x0-x15
  logic             ecall;
  logic             ebreak;
  logic             csr_legal;

  assign opcode = insn_i[6:0];
  assign funct3 = insn_i[14:12];
  assign funct7 = insn_i[31:25];
  assign rd_field = insn_i[11:7];
  assign rs1_field = insn_i[19:15];
  assign rs2_field = insn_i[24:20];
  assign imm_i = imm_i_of(insn_i);
  assign imm_s = imm_s_of(insn_i);
  assign imm_b = imm_b_of(insn_i);
  assign imm_u = imm_u_of(insn_i);
  assign imm_j = imm_j_of(insn_i);
  assign is_machine = (priv_i == PrivMachine);

  // A CSR access is legal in machine mode to an implemented CSR, unless it writes a read-only
  // one. Every implemented CSR is a machine CSR, so user mode has none.
  always_comb begin : p_csr_legal
    logic writes;
    writes = (funct3[1:0] == 2'b01) || (rs1_field != 5'd0);
    csr_legal = is_machine && csr_implemented(insn_i[31:20]) &&
        !(writes && (insn_i[31:30] == 2'b11));
  end

  // Opcode decode. Fields not set here keep the defaults (no operation).
  always_comb begin : p_decode
    dec          = '0;
    dec.alu_op   = AluAdd;
    dec.op_a_sel = OpASrcRs1;
    dec.op_b_sel = OpBSrcImm;
    dec.br_cond  = ctrl_br_cond_e'(funct3);
    dec.mem_size = ctrl_mem_size_e'(funct3[1:0]);
    dec.md_op    = ctrl_md_op_e'(funct3);
    dec.csr_op   = CsrOpNone;
    dec.exc_tval = TvalZero;
    dec.rd       = rd_field[GprAddrW-1:0];
    dec.rs1      = rs1_field[GprAddrW-1:0];
    dec.rs2      = rs2_field[GprAddrW-1:0];
    dec.csr_addr = insn_i[31:20];
    illegal      = 1'b0;
    use_rd       = 1'b0;
    ecall        = 1'b0;
    ebreak       = 1'b0;
    unique case (opcode)
      OpcLui: begin
        use_rd       = 1'b1;
        dec.op_a_sel = OpASrcZero;
        dec.imm      = imm_u;
      end
      OpcAuipc: begin
        use_rd       = 1'b1;
        dec.op_a_sel = OpASrcPc;
        dec.imm      = imm_u;
      end
      OpcJal: begin
        use_rd  = 1'b1;
        dec.jal = 1'b1;
        dec.imm = imm_j;
      end
      OpcJalr: begin
        use_rd       = 1'b1;
        dec.jalr     = 1'b1;
        dec.rs1_used = 1'b1;
        dec.imm      = imm_i;
        illegal      = (funct3 != F3Jalr);
      end
      OpcBranch: begin
        dec.branch   = 1'b1;
        dec.rs1_used = 1'b1;
        dec.rs2_used = 1'b1;
        dec.imm      = imm_b;
        illegal      = (funct3 == 3'b010) || (funct3 == 3'b011);
      end
      OpcLoad: begin
        use_rd           = 1'b1;
        dec.load         = 1'b1;
        dec.rs1_used     = 1'b1;
        dec.imm          = imm_i;
        dec.mem_unsigned = funct3[2];
        illegal          = (funct3 == F3Double) || (funct3 == 3'b110) || (funct3 == 3'b111);
      end
      OpcStore: begin
        dec.store    = 1'b1;
        dec.rs1_used = 1'b1;
        dec.rs2_used = 1'b1;
        dec.imm      = imm_s;
        illegal      = funct3[2] || (funct3[1:0] == 2'b11);
      end
      OpcOpImm: begin
        use_rd       = 1'b1;
        dec.rs1_used = 1'b1;
        dec.imm      = imm_i;
        unique case (funct3)
          F3AddSub: dec.alu_op = AluAdd;
          F3Slt: dec.alu_op = AluSlt;
          F3Sltu: dec.alu_op = AluSltu;
          F3Xor: dec.alu_op = AluXor;
          F3Or: dec.alu_op = AluOr;
          F3And: dec.alu_op = AluAnd;
          F3Sll: begin
            dec.alu_op = AluSll;
            illegal    = (funct7 != F7Base);
          end
          default: begin  // F3SrlSra
            dec.alu_op = funct7[5] ? AluSra : AluSrl;
            illegal    = (funct7 != F7Base) && (funct7 != F7Alt);
          end
        endcase
      end
      OpcOp: begin
        use_rd       = 1'b1;
        dec.rs1_used = 1'b1;
        dec.rs2_used = 1'b1;
        dec.op_b_sel = OpBSrcRs2;
        if (funct7 == F7MulDiv) begin
          dec.mul = !funct3[2];
          dec.div = funct3[2];
        end else if (funct7 == F7Base) begin
          unique case (funct3)
            F3AddSub: dec.alu_op = AluAdd;
            F3Sll:    dec.alu_op = AluSll;
            F3Slt:    dec.alu_op = AluSlt;
            F3Sltu:   dec.alu_op = AluSltu;
            F3Xor:    dec.alu_op = AluXor;
            F3SrlSra: dec.alu_op = AluSrl;
            F3Or:     dec.alu_op = AluOr;
            default:  dec.alu_op = AluAnd;
          endcase
        end else if ((funct7 == F7Alt) && (funct3 == F3AddSub)) begin
          dec.alu_op = AluSub;
        end else if ((funct7 == F7Alt) && (funct3 == F3SrlSra)) begin
          dec.alu_op = AluSra;
        end else begin
          illegal = 1'b1;
        end
      end
      OpcMiscMem: begin
        // FENCE is a no-op; the rd, rs1 and fm/pred/succ fields are ignored.
        if (funct3 == F3FenceI) begin
          dec.fence_i = 1'b1;
        end else if (funct3 != F3Fence) begin
          illegal = 1'b1;
        end
      end
      OpcSystem: begin
        if (funct3 == F3Priv) begin
          unique case (insn_i)
            InsnEcall: ecall = 1'b1;
            InsnEbreak: ebreak = 1'b1;
            InsnMret: begin
              dec.mret = 1'b1;
              illegal  = !is_machine;
            end
            InsnWfi: begin
              dec.wfi = 1'b1;
              illegal = !is_machine && tw_i;
            end
            default: illegal = 1'b1;
          endcase
        end else if (funct3 == 3'b100) begin
          illegal = 1'b1;
        end else begin
          // CSR: the ALU passes the operand (rs1, or the zero-extended uimm) to MEM/WB.
          use_rd        = 1'b1;
          dec.csr_op    = ctrl_csr_op_e'(funct3[1:0]);
          dec.csr_write = (funct3[1:0] == 2'b01) || (rs1_field != 5'd0);
          dec.alu_op    = AluOr;
          if (funct3[2]) begin
            dec.op_a_sel = OpASrcZero;
            dec.imm      = {27'b0, rs1_field};
          end else begin
            dec.rs1_used = 1'b1;
            dec.imm      = '0;
          end
          illegal = !csr_legal;
        end
      end
      default: illegal = 1'b1;
    endcase
    // RV32E: every register field that is used must name x0-x15.
    if ((use_rd && rd_field[4]) || (dec.rs1_used && rs1_field[4]) ||
        (dec.rs2_used && rs2_field[4])) begin
      illegal = 1'b1;
    end
    dec.rd_we = use_rd && (rd_field != 5'd0);
  end

  // Exceptions, in priority order; an excepting instruction does nothing else.
  always_comb begin : p_exception
    dec_o = dec;
    if (fetch_fault_i) begin
      dec_o           = '0;
      dec_o.exc       = 1'b1;
      dec_o.exc_cause = ExcInsnAccess;
      dec_o.exc_tval  = fetch_fault_hi_i ? TvalPcPlus2 : TvalPc;
    end else if (illegal || rvc_illegal_i) begin
      dec_o           = '0;
      dec_o.exc       = 1'b1;
      dec_o.exc_cause = ExcIllegal;
      dec_o.exc_tval  = TvalInsn;
    end else if (ecall) begin
      dec_o           = '0;
      dec_o.exc       = 1'b1;
      dec_o.exc_cause = is_machine ? ExcEcallM : ExcEcallU;
      dec_o.exc_tval  = TvalZero;
    end else if (ebreak) begin
      dec_o           = '0;
      dec_o.exc       = 1'b1;
      dec_o.exc_cause = ExcBreakpoint;
      dec_o.exc_tval  = TvalPc;
    end
  end

  // An excepting instruction has no side effect; a side effect is at most one kind of
  // operation; rd_we never names x0; the decode is known for known inputs.
  logic [9:0] chk_kinds;  // the kinds of operation the decode selects
  logic       chk_effect;  // the decode has some side effect
  assign chk_kinds = {
    dec_o.load,
    dec_o.store,
    dec_o.branch,
    dec_o.jal,
    dec_o.jalr,
    dec_o.mul,
    dec_o.div,
    dec_o.mret,
    dec_o.wfi,
    dec_o.fence_i
  };
  assign chk_effect = (|chk_kinds) || dec_o.rd_we || dec_o.csr_write || (dec_o.csr_op != CsrOpNone);
  `IDSCP_ASSERT_COMB(DecExcNoEffect, !dec_o.exc || !chk_effect)
  `IDSCP_ASSERT_COMB(DecOneKind, $countones(chk_kinds) <= 1)
  `IDSCP_ASSERT_COMB(DecNoX0Write, !dec_o.rd_we || (dec_o.rd != '0))
  `IDSCP_ASSERT_COMB(DecFetchFaultWins,
                     !fetch_fault_i || (dec_o.exc && (dec_o.exc_cause == ExcInsnAccess)))
  `IDSCP_ASSERT_COMB_KNOWN_IF(DecKnown, dec_o, !$isunknown({insn_i, rvc_illegal_i, fetch_fault_i,
                                                            fetch_fault_hi_i, priv_i, tw_i}))

endmodule
