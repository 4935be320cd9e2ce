// Compute pipeline instruction decoder.
//
// Decodes one 32-bit RV32IMA + Zicsr + Zifencei + Zilsd instruction (compressed instructions arrive
// already expanded by the front end) into the fields the later stages use. Combinational, no
// state: the issue stage has one per hart so that decode runs in parallel with the hazard
// check. An encoding that is not implemented sets illegal; the privilege checks that depend on
// the current mode (CSR access and MRET in user mode) are made in writeback.
module idscp_cmp_decode
  import idscp_pkg::*;
  import idscp_cmp_pkg::*;
  import idscp_cmp_pipe_pkg::*;
  import idscp_riscv_pkg::*;
(
    input  logic [31:0] insn_i,  // expanded instruction
    output dec_t        dec_o
);

  `include "idscp_assert.svh"

  logic [ 6:0] opcode;
  logic [ 2:0] funct3;
  logic [ 6:0] funct7;
  logic [ 4:0] funct5;
  logic [ 4:0] rd;
  logic [ 4:0] rs1;
  logic [ 4:0] rs2;

  logic [31:0] imm_i;
  logic [31:0] imm_s;
  logic [31:0] imm_b;
  logic [31:0] imm_u;
  logic [31:0] imm_j;

  assign opcode = insn_i[6:0];
  assign funct3 = insn_i[14:12];
  assign funct7 = insn_i[31:25];
  assign funct5 = insn_i[31:27];
  assign rd     = insn_i[11:7];
  assign rs1    = insn_i[19:15];
  assign rs2    = insn_i[24:20];

  assign imm_i  = imm_i_of(insn_i);
  assign imm_s  = imm_s_of(insn_i);
  assign imm_b  = imm_b_of(insn_i);
  assign imm_u  = imm_u_of(insn_i);
  assign imm_j  = imm_j_of(insn_i);

  // Register-register and register-immediate ALU operation from funct3 / funct7.
  function automatic alu_op_e alu_op_of(logic [2:0] f3, logic alt);
    unique case (f3)
      F3AddSub: return alt ? AluSub : AluAdd;
      F3Sll:    return AluSll;
      F3Slt:    return AluSlt;
      F3Sltu:   return AluSltu;
      F3Xor:    return AluXor;
      F3SrlSra: return alt ? AluSra : AluSrl;
      F3Or:     return AluOr;
      default:  return AluAnd;
    endcase
  endfunction

  // AMO operation from funct5; legal is cleared for an unknown funct5.
  logic       amo_legal;
  idscp_amo_e amo_op;

  always_comb begin
    amo_legal = 1'b1;
    amo_op    = AmoNone;
    unique case (funct5)
      5'b00001: amo_op = AmoSwap;
      5'b00000: amo_op = AmoAdd;
      5'b00100: amo_op = AmoXor;
      5'b01100: amo_op = AmoAnd;
      5'b01000: amo_op = AmoOr;
      5'b10000: amo_op = AmoMin;
      5'b10100: amo_op = AmoMax;
      5'b11000: amo_op = AmoMinu;
      5'b11100: amo_op = AmoMaxu;
      5'b00010: amo_op = AmoNone;  // LR
      5'b00011: amo_op = AmoNone;  // SC
      default:  amo_legal = 1'b0;
    endcase
  end

  always_comb begin
    dec_o              = '0;
    dec_o.rs1          = rs1;
    dec_o.rs2          = rs2;
    dec_o.rd           = rd;
    dec_o.res_sel      = ResAlu;
    dec_o.alu_op       = AluAdd;
    dec_o.opa_sel      = OpaRs1;
    dec_o.opb_sel      = OpbImm;
    dec_o.br_op        = br_op_e'(funct3);
    dec_o.lsu_op       = LsuLoad;
    dec_o.amo          = AmoNone;
    dec_o.lsu_size     = lsu_size_e'(funct3[1:0]);
    dec_o.lsu_sign_ext = ~funct3[2];
    dec_o.mul_op       = mul_op_e'(funct3[1:0]);
    dec_o.div_op       = div_op_e'(funct3[1:0]);
    dec_o.csr_op       = CsrNone;
    dec_o.csr_addr     = insn_i[31:20];
    dec_o.illegal      = 1'b0;

    unique case (opcode)
      // LUI: rd = imm
      OpcLui: begin
        dec_o.rd_we   = 1'b1;
        dec_o.opa_sel = OpaZero;
        dec_o.imm     = imm_u;
      end
      // AUIPC: rd = pc + imm
      OpcAuipc: begin
        dec_o.rd_we   = 1'b1;
        dec_o.opa_sel = OpaPc;
        dec_o.imm     = imm_u;
      end
      // JAL: rd = pc + 4, target pc + imm
      OpcJal: begin
        dec_o.rd_we   = 1'b1;
        dec_o.is_jal  = 1'b1;
        dec_o.res_sel = ResLink;
        dec_o.imm     = imm_j;
      end
      // JALR: rd = pc + 4, target (rs1 + imm) & ~1 from the ALU
      OpcJalr: begin
        dec_o.rd_we    = 1'b1;
        dec_o.is_jalr  = 1'b1;
        dec_o.res_sel  = ResLink;
        dec_o.rs1_used = 1'b1;
        dec_o.imm      = imm_i;
        dec_o.illegal  = (funct3 != F3Jalr);
      end
      // Conditional branches: compare rs1 with rs2, target pc + imm
      OpcBranch: begin
        dec_o.is_branch = 1'b1;
        dec_o.rs1_used  = 1'b1;
        dec_o.rs2_used  = 1'b1;
        dec_o.opb_sel   = OpbRs2;
        dec_o.imm       = imm_b;
        dec_o.illegal   = (funct3 == 3'b010) || (funct3 == 3'b011);
      end
      // Loads: address rs1 + imm. funct3 = 3 is the Zilsd LD of the pair {rd + 1, rd}; an
      // odd rd is reserved.
      OpcLoad: begin
        dec_o.rd_we = 1'b1;
        dec_o.is_lsu = 1'b1;
        dec_o.lsu_op = LsuLoad;
        dec_o.res_sel = ResLsu;
        dec_o.rs1_used = 1'b1;
        dec_o.imm = imm_i;
        dec_o.pair = (funct3 == F3Double);
        dec_o.illegal = ((funct3 == F3Double) && rd[0]) || (funct3 == 3'b110) || (funct3 == 3'b111);
      end
      // Stores: address rs1 + imm, data rs2. funct3 = 3 is the Zilsd SD of the pair
      // {rs2 + 1, rs2} (eight zero bytes for rs2 = x0); an odd rs2 is reserved.
      OpcStore: begin
        dec_o.is_lsu   = 1'b1;
        dec_o.lsu_op   = LsuStore;
        dec_o.rs1_used = 1'b1;
        dec_o.rs2_used = 1'b1;
        dec_o.imm      = imm_s;
        dec_o.pair     = (funct3 == F3Double);
        dec_o.rs3_used = (funct3 == F3Double) && (rs2 != 5'd0);
        dec_o.illegal  = funct3[2] || ((funct3 == F3Double) && rs2[0]);
      end
      // Register-immediate ALU operations
      OpcOpImm: begin
        dec_o.rd_we    = 1'b1;
        dec_o.rs1_used = 1'b1;
        dec_o.imm      = imm_i;
        dec_o.alu_op   = alu_op_of(funct3, (funct3 == F3SrlSra) && (funct7 == F7Alt));
        if (funct3 == F3Sll) begin
          dec_o.illegal = (funct7 != F7Base);
        end else if (funct3 == F3SrlSra) begin
          dec_o.illegal = (funct7 != F7Base) && (funct7 != F7Alt);
        end
      end
      // Register-register ALU, multiply and divide
      OpcOp: begin
        dec_o.rd_we    = 1'b1;
        dec_o.rs1_used = 1'b1;
        dec_o.rs2_used = 1'b1;
        dec_o.opb_sel  = OpbRs2;
        dec_o.alu_op   = alu_op_of(funct3, funct7 == F7Alt);
        if (funct7 == F7MulDiv) begin
          dec_o.is_mul  = ~funct3[2];
          dec_o.is_div  = funct3[2];
          dec_o.res_sel = funct3[2] ? ResDiv : ResMul;
        end else if (funct7 == F7Alt) begin
          dec_o.illegal = (funct3 != F3AddSub) && (funct3 != F3SrlSra);
        end else begin
          dec_o.illegal = (funct7 != F7Base);
        end
      end
      // FENCE and FENCE.I go to the load-store unit as requests without an address: their
      // rs1, rd and immediate fields are ignored, and the ALU adds zero to zero, so the
      // request's address is 0 and no register is read.
      OpcMiscMem: begin
        dec_o.is_lsu   = 1'b1;
        dec_o.lsu_op   = (funct3 == F3FenceI) ? LsuFenceI : LsuFence;
        dec_o.lsu_size = LsuSizeWord;
        dec_o.opa_sel  = OpaZero;
        dec_o.imm      = '0;
        dec_o.illegal  = (funct3 != F3Fence) && (funct3 != F3FenceI);
      end
      // LR, SC and AMOs: address rs1, data rs2, result from the load-store unit
      OpcAmo: begin
        dec_o.rd_we = 1'b1;
        dec_o.is_lsu = 1'b1;
        dec_o.res_sel = ResLsu;
        dec_o.rs1_used = 1'b1;
        dec_o.rs2_used = (funct5 != 5'b00010);
        dec_o.imm = '0;
        dec_o.lsu_size = LsuSizeWord;
        dec_o.amo = amo_op;
        dec_o.lsu_op = (funct5 == 5'b00010) ? LsuLr : (funct5 == 5'b00011) ? LsuSc : LsuAmo;
        dec_o.illegal = (funct3 != F3Word) || !amo_legal || ((funct5 == 5'b00010) && (rs2 != 5'd0));
      end
      // ECALL, EBREAK, MRET, WFI and the CSR instructions
      OpcSystem: begin
        if (funct3 == F3Priv) begin
          dec_o.is_ecall = (insn_i == InsnEcall);
          dec_o.is_ebreak = (insn_i == InsnEbreak);
          dec_o.is_mret = (insn_i == InsnMret);
          dec_o.is_wfi = (insn_i == InsnWfi);
          dec_o.illegal   = (insn_i != InsnEcall) && (insn_i != InsnEbreak) &&
                            (insn_i != InsnMret) && (insn_i != InsnWfi);
        end else begin
          dec_o.is_csr = 1'b1;
          dec_o.rd_we = 1'b1;
          dec_o.res_sel = ResCsr;
          dec_o.csr_op    = (funct3[1:0] == 2'b01) ? CsrWrite :
                            (funct3[1:0] == 2'b10) ? CsrSet : CsrClear;
          dec_o.csr_write = (funct3[1:0] == 2'b01) || (rs1 != 5'd0);
          dec_o.rs1_used = ~funct3[2];
          dec_o.opa_sel = funct3[2] ? OpaUimm : OpaRs1;
          dec_o.illegal = (funct3 == 3'b100) || !csr_exists(insn_i[31:20]) ||
              ((insn_i[31:30] == 2'b11) && dec_o.csr_write);
        end
      end
      default: begin
        dec_o.illegal = 1'b1;
      end
    endcase

    // A 16-bit encoding reaching here was not expanded: the front end marks an illegal
    // compressed instruction by passing an encoding whose low bits are not 2'b11.
    if (insn_i[1:0] != 2'b11) begin
      dec_o.illegal = 1'b1;
    end

    // An illegal instruction has no effect but its trap.
    if (dec_o.illegal) begin
      dec_o = dec_squash(dec_o);
    end
    if (rd == 5'd0) begin
      dec_o.rd_we = 1'b0;
    end
  end

  `IDSCP_ASSERT_INIT(DecAluOpsFit, $bits(alu_op_e) == 4)

endmodule
