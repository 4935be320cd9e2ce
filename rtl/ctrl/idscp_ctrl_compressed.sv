// RVC expander for RV32EC (combinational).
//
// Expands a 16-bit compressed instruction into the equivalent 32-bit instruction. Encodings
// that RV32C reserves or gives to the floating-point, RV64 or later extensions set illegal_o.
// Register fields are expanded as they are; the decoder rejects x16-x31 afterwards. A parcel
// with bits 1:0 = 11 is not compressed and passes through unchanged.
// Timing: about six logic levels (quadrant and funct3 select, immediate reassembly).
module idscp_ctrl_compressed
  import idscp_riscv_pkg::*;
(
    input  logic [31:0] insn_i,        // parcel in bits 15:0 (bits 31:16 used when not compressed)
    output logic [31:0] insn_o,        // 32-bit instruction
    output logic        compressed_o,
    output logic        illegal_o
);

  `include "idscp_assert.svh"

  import idscp_ctrl_pkg::*;

  logic [15:0] c;
  logic [ 4:0] rd_full;  // bits 11:7
  logic [ 4:0] rs2_full;  // bits 6:2
  logic [ 4:0] rd_prime;  // bits 4:2 + 8
  logic [ 4:0] rs1_prime;  // bits 9:7 + 8
  logic [11:0] imm_ci;  // sign-extended {12, 6:2}
  logic [11:0] imm_lw;  // c.lw/c.sw offset
  logic [11:0] imm_lwsp;
  logic [11:0] imm_swsp;
  logic [11:0] imm_addi4spn;
  logic [11:0] imm_addi16sp;
  logic [20:1] imm_j;  // c.j/c.jal offset, 21-bit JAL immediate
  logic [12:1] imm_b;  // c.beqz/c.bnez offset, 13-bit branch immediate

  assign c            = insn_i[15:0];
  assign rd_full      = c[11:7];
  assign rs2_full     = c[6:2];
  assign rd_prime     = {2'b01, c[4:2]};
  assign rs1_prime    = {2'b01, c[9:7]};

  assign imm_ci       = {{7{c[12]}}, c[6:2]};
  assign imm_lw       = {5'b0, c[5], c[12:10], c[6], 2'b00};
  assign imm_lwsp     = {4'b0, c[3:2], c[12], c[6:4], 2'b00};
  assign imm_swsp     = {4'b0, c[8:7], c[12:9], 2'b00};
  assign imm_addi4spn = {2'b0, c[10:7], c[12:11], c[5], c[6], 2'b00};
  assign imm_addi16sp = {{3{c[12]}}, c[4:3], c[5], c[2], c[6], 4'b0000};
  assign imm_j        = {{10{c[12]}}, c[8], c[10:9], c[6], c[7], c[2], c[11], c[5:3]};
  assign imm_b        = {{5{c[12]}}, c[6:5], c[2], c[11:10], c[4:3]};

  assign compressed_o = (c[1:0] != 2'b11);

  always_comb begin : p_expand
    insn_o    = insn_i;
    illegal_o = 1'b0;
    if (compressed_o) begin
      insn_o = '0;
      unique case ({
        c[1:0], c[15:13]
      })
        // Quadrant 0
        5'b00_000: begin  // c.addi4spn
          insn_o    = enc_i(imm_addi4spn, 5'd2, 3'b000, rd_prime, OpcOpImm);
          illegal_o = (imm_addi4spn == '0);
        end
        5'b00_010: begin  // c.lw
          insn_o = enc_i(imm_lw, rs1_prime, 3'b010, rd_prime, OpcLoad);
        end
        5'b00_110: begin  // c.sw
          insn_o = enc_s(imm_lw, rd_prime, rs1_prime, 3'b010, OpcStore);
        end
        // Quadrant 1
        5'b01_000: begin  // c.addi (c.nop)
          insn_o = enc_i(imm_ci, rd_full, 3'b000, rd_full, OpcOpImm);
        end
        5'b01_001: begin  // c.jal
          insn_o = enc_j(imm_j[20:1], 5'd1);
        end
        5'b01_010: begin  // c.li
          insn_o = enc_i(imm_ci, 5'd0, 3'b000, rd_full, OpcOpImm);
        end
        5'b01_011: begin
          if (rd_full == 5'd2) begin  // c.addi16sp
            insn_o    = enc_i(imm_addi16sp, 5'd2, 3'b000, 5'd2, OpcOpImm);
            illegal_o = (imm_addi16sp == '0);
          end else begin  // c.lui
            insn_o    = {{15{c[12]}}, c[6:2], rd_full, OpcLui};
            illegal_o = (imm_ci == '0);
          end
        end
        5'b01_100: begin
          unique case (c[11:10])
            2'b00: begin  // c.srli
              insn_o    = enc_i({7'b0000000, c[6:2]}, rs1_prime, 3'b101, rs1_prime, OpcOpImm);
              illegal_o = c[12];
            end
            2'b01: begin  // c.srai
              insn_o    = enc_i({7'b0100000, c[6:2]}, rs1_prime, 3'b101, rs1_prime, OpcOpImm);
              illegal_o = c[12];
            end
            2'b10: begin  // c.andi
              insn_o = enc_i(imm_ci, rs1_prime, 3'b111, rs1_prime, OpcOpImm);
            end
            default: begin  // c.sub, c.xor, c.or, c.and
              unique case (c[6:5])
                2'b00: insn_o = enc_r(7'b0100000, rd_prime, rs1_prime, 3'b000, rs1_prime, OpcOp);
                2'b01: insn_o = enc_r(7'b0000000, rd_prime, rs1_prime, 3'b100, rs1_prime, OpcOp);
                2'b10: insn_o = enc_r(7'b0000000, rd_prime, rs1_prime, 3'b110, rs1_prime, OpcOp);
                default: begin
                  insn_o = enc_r(7'b0000000, rd_prime, rs1_prime, 3'b111, rs1_prime, OpcOp);
                end
              endcase
              illegal_o = c[12];  // c.subw, c.addw and reserved encodings
            end
          endcase
        end
        5'b01_101: begin  // c.j
          insn_o = enc_j(imm_j[20:1], 5'd0);
        end
        5'b01_110: begin  // c.beqz
          insn_o = enc_b(imm_b[12:1], 5'd0, rs1_prime, 3'b000);
        end
        5'b01_111: begin  // c.bnez
          insn_o = enc_b(imm_b[12:1], 5'd0, rs1_prime, 3'b001);
        end
        // Quadrant 2
        5'b10_000: begin  // c.slli
          insn_o    = enc_i({7'b0000000, c[6:2]}, rd_full, 3'b001, rd_full, OpcOpImm);
          illegal_o = c[12];
        end
        5'b10_010: begin  // c.lwsp
          insn_o    = enc_i(imm_lwsp, 5'd2, 3'b010, rd_full, OpcLoad);
          illegal_o = (rd_full == 5'd0);
        end
        5'b10_100: begin
          if (!c[12]) begin
            if (rs2_full == 5'd0) begin  // c.jr
              insn_o    = enc_i(12'd0, rd_full, 3'b000, 5'd0, OpcJalr);
              illegal_o = (rd_full == 5'd0);
            end else begin  // c.mv
              insn_o = enc_r(7'b0000000, rs2_full, 5'd0, 3'b000, rd_full, OpcOp);
            end
          end else begin
            if ((rs2_full == 5'd0) && (rd_full == 5'd0)) begin  // c.ebreak
              insn_o = InsnEbreak;
            end else if (rs2_full == 5'd0) begin  // c.jalr
              insn_o = enc_i(12'd0, rd_full, 3'b000, 5'd1, OpcJalr);
            end else begin  // c.add
              insn_o = enc_r(7'b0000000, rs2_full, rd_full, 3'b000, rd_full, OpcOp);
            end
          end
        end
        5'b10_110: begin  // c.swsp
          insn_o = enc_s(imm_swsp, rs2_full, 5'd2, 3'b010, OpcStore);
        end
        // c.fld, c.flw, c.fsd, c.fsw, their SP forms, and the reserved quadrant-0 slot
        default: begin
          illegal_o = 1'b1;
        end
      endcase
      // The all-zero parcel is defined illegal.
      if (c == 16'h0000) begin
        illegal_o = 1'b1;
      end
    end
  end

  // A non-compressed parcel passes unchanged; a legal expansion is a 32-bit encoding; the
  // outputs are known for a known parcel.
  `IDSCP_ASSERT_COMB(RvcPassThrough, compressed_o || ((insn_o == insn_i) && !illegal_o))
  `IDSCP_ASSERT_COMB(RvcLegalIs32, !compressed_o || illegal_o || (insn_o[1:0] == 2'b11))
  `IDSCP_ASSERT_COMB(RvcZeroIllegal, (insn_i[15:0] != 16'h0000) || illegal_o)
  `IDSCP_ASSERT_COMB_KNOWN_IF(RvcKnown, {insn_o, compressed_o, illegal_o}, !$isunknown(insn_i))

endmodule
