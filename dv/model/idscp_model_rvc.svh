// Idaho-SCP reference model: compressed-instruction expansion (RV32C, without F and D).
//
// expand() maps a 16-bit instruction to its 32-bit equivalent, following the expansion table
// of the RISC-V unprivileged specification, chapter "C" Standard Extension for Compressed
// Instructions. Reserved encodings, the RV64/RV128 and floating-point code points and the
// all-zero halfword return illegal = 1. HINT encodings (rd = x0 forms, shift amount 0) are
// legal and expand to their no-op equivalents. Register limits of RV32E are checked after
// expansion by the caller.
class idscp_model_rvc;

  localparam logic [6:0] OpLoad = 7'b0000011;
  localparam logic [6:0] OpStore = 7'b0100011;
  localparam logic [6:0] OpImm = 7'b0010011;
  localparam logic [6:0] OpReg = 7'b0110011;
  localparam logic [6:0] OpLui = 7'b0110111;
  localparam logic [6:0] OpBranch = 7'b1100011;
  localparam logic [6:0] OpJal = 7'b1101111;
  localparam logic [6:0] OpJalr = 7'b1100111;

  static function logic [31:0] enc_i(logic [11:0] imm, logic [4:0] rs1, logic [2:0] f3,
                                     logic [4:0] rd, logic [6:0] op);
    return {imm, rs1, f3, rd, op};
  endfunction

  static function logic [31:0] enc_s(logic [11:0] imm, logic [4:0] rs2, logic [4:0] rs1,
                                     logic [2:0] f3, logic [6:0] op);
    return {imm[11:5], rs2, rs1, f3, imm[4:0], op};
  endfunction

  static function logic [31:0] enc_r(logic [6:0] f7, logic [4:0] rs2, logic [4:0] rs1,
                                     logic [2:0] f3, logic [4:0] rd, logic [6:0] op);
    return {f7, rs2, rs1, f3, rd, op};
  endfunction

  static function logic [31:0] enc_b(logic [12:0] imm, logic [4:0] rs2, logic [4:0] rs1,
                                     logic [2:0] f3);
    return {imm[12], imm[10:5], rs2, rs1, f3, imm[4:1], imm[11], OpBranch};
  endfunction

  static function logic [31:0] enc_j(logic [20:0] imm, logic [4:0] rd);
    return {imm[20], imm[10:1], imm[11], imm[19:12], rd, OpJal};
  endfunction

  static function void expand(input logic [15:0] c, output logic [31:0] insn, output bit illegal);
    logic [ 4:0] rd_full;
    logic [ 4:0] rs2_full;
    logic [ 4:0] rdp;
    logic [ 4:0] rs1p;
    logic [ 4:0] rs2p;
    logic [11:0] imm6;
    logic [11:0] lw_imm;
    logic [11:0] lwsp_imm;
    logic [11:0] swsp_imm;
    logic [20:0] j_imm;
    logic [12:0] b_imm;
    logic [11:0] addi4spn_imm;
    logic [11:0] addi16sp_imm;
    rd_full      = c[11:7];
    rs2_full     = c[6:2];
    rdp          = {2'b01, c[4:2]};
    rs1p         = {2'b01, c[9:7]};
    rs2p         = {2'b01, c[4:2]};
    imm6         = {{6{c[12]}}, c[12], c[6:2]};
    lw_imm       = {5'b0, c[5], c[12:10], c[6], 2'b00};
    lwsp_imm     = {4'b0, c[3:2], c[12], c[6:4], 2'b00};
    swsp_imm     = {4'b0, c[8:7], c[12:9], 2'b00};
    j_imm        = {{10{c[12]}}, c[8], c[10:9], c[6], c[7], c[2], c[11], c[5:3], 1'b0};
    b_imm        = {{5{c[12]}}, c[6:5], c[2], c[11:10], c[4:3], 1'b0};
    addi4spn_imm = {2'b0, c[10:7], c[12:11], c[5], c[6], 2'b00};
    addi16sp_imm = {{3{c[12]}}, c[4:3], c[5], c[2], c[6], 4'b0000};
    insn         = 32'h0;
    illegal      = 1'b0;
    unique case (c[1:0])
      2'b00: begin
        unique case (c[15:13])
          3'b000: begin  // C.ADDI4SPN
            if (addi4spn_imm == 0) illegal = 1'b1;
            insn = enc_i(addi4spn_imm, 5'd2, 3'b000, rdp, OpImm);
          end
          3'b010:  insn = enc_i(lw_imm, rs1p, 3'b010, rdp, OpLoad);  // C.LW
          3'b110:  insn = enc_s(lw_imm, rs2p, rs1p, 3'b010, OpStore);  // C.SW
          default: illegal = 1'b1;  // floating point and reserved
        endcase
      end
      2'b01: begin
        unique case (c[15:13])
          3'b000:  insn = enc_i(imm6, rd_full, 3'b000, rd_full, OpImm);  // C.ADDI, C.NOP
          3'b001:  insn = enc_j(j_imm, 5'd1);  // C.JAL
          3'b010:  insn = enc_i(imm6, 5'd0, 3'b000, rd_full, OpImm);  // C.LI
          3'b011: begin
            if (rd_full == 5'd2) begin  // C.ADDI16SP
              if (addi16sp_imm == 0) illegal = 1'b1;
              insn = enc_i(addi16sp_imm, 5'd2, 3'b000, 5'd2, OpImm);
            end else begin  // C.LUI
              if ({c[12], c[6:2]} == 6'b0) illegal = 1'b1;
              insn = {{14{c[12]}}, c[12], c[6:2], rd_full, OpLui};
            end
          end
          3'b100: begin
            unique case (c[11:10])
              2'b00: begin  // C.SRLI
                if (c[12]) illegal = 1'b1;
                insn = enc_r(7'b0000000, c[6:2], rs1p, 3'b101, rs1p, OpImm);
              end
              2'b01: begin  // C.SRAI
                if (c[12]) illegal = 1'b1;
                insn = enc_r(7'b0100000, c[6:2], rs1p, 3'b101, rs1p, OpImm);
              end
              2'b10: insn = enc_i(imm6, rs1p, 3'b111, rs1p, OpImm);  // C.ANDI
              default: begin
                if (c[12]) illegal = 1'b1;  // C.SUBW, C.ADDW and reserved
                unique case (c[6:5])
                  2'b00:   insn = enc_r(7'b0100000, rs2p, rs1p, 3'b000, rs1p, OpReg);  // C.SUB
                  2'b01:   insn = enc_r(7'b0000000, rs2p, rs1p, 3'b100, rs1p, OpReg);  // C.XOR
                  2'b10:   insn = enc_r(7'b0000000, rs2p, rs1p, 3'b110, rs1p, OpReg);  // C.OR
                  default: insn = enc_r(7'b0000000, rs2p, rs1p, 3'b111, rs1p, OpReg);  // C.AND
                endcase
              end
            endcase
          end
          3'b101:  insn = enc_j(j_imm, 5'd0);  // C.J
          3'b110:  insn = enc_b(b_imm, 5'd0, rs1p, 3'b000);  // C.BEQZ
          default: insn = enc_b(b_imm, 5'd0, rs1p, 3'b001);  // C.BNEZ
        endcase
      end
      2'b10: begin
        unique case (c[15:13])
          3'b000: begin  // C.SLLI
            if (c[12]) illegal = 1'b1;
            insn = enc_r(7'b0000000, c[6:2], rd_full, 3'b001, rd_full, OpImm);
          end
          3'b010: begin  // C.LWSP
            if (rd_full == 5'd0) illegal = 1'b1;
            insn = enc_i(lwsp_imm, 5'd2, 3'b010, rd_full, OpLoad);
          end
          3'b100: begin
            if (!c[12]) begin
              if (rs2_full == 5'd0) begin  // C.JR
                if (rd_full == 5'd0) illegal = 1'b1;
                insn = enc_i(12'h0, rd_full, 3'b000, 5'd0, OpJalr);
              end else begin  // C.MV
                insn = enc_r(7'b0, rs2_full, 5'd0, 3'b000, rd_full, OpReg);
              end
            end else begin
              if ((rs2_full == 5'd0) && (rd_full == 5'd0)) begin  // C.EBREAK
                insn = 32'h0010_0073;
              end else if (rs2_full == 5'd0) begin  // C.JALR
                insn = enc_i(12'h0, rd_full, 3'b000, 5'd1, OpJalr);
              end else begin  // C.ADD
                insn = enc_r(7'b0, rs2_full, rd_full, 3'b000, rd_full, OpReg);
              end
            end
          end
          3'b110:  insn = enc_s(swsp_imm, rs2_full, 5'd2, 3'b010, OpStore);  // C.SWSP
          default: illegal = 1'b1;  // floating point
        endcase
      end
      default: illegal = 1'b1;  // not a compressed instruction
    endcase
  endfunction

endclass
