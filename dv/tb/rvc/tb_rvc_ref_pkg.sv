// Reference RV32C expander for the testbenches, written from the RISC-V unprivileged
// specification, chapter "C" Standard Extension for Compressed Instructions (the instruction
// listings of the RVC quadrants and their 32-bit equivalents). It shares no code with the
// design. The extension set is RV32IC without F or D: the floating-point loads and stores, the
// RV64-only encodings (C.SUBW, C.ADDW and shifts with shamt[5] = 1) and the reserved code points
// return zero, the illegal instruction; HINT encodings return their base instruction.
// rvc_expand() also reports, through is_ctrl(), whether the 32-bit form is a control transfer.
package tb_rvc_ref_pkg;

  localparam bit [6:0] OpLoad = 7'b0000011;
  localparam bit [6:0] OpImm = 7'b0010011;
  localparam bit [6:0] OpStore = 7'b0100011;
  localparam bit [6:0] OpReg = 7'b0110011;
  localparam bit [6:0] OpLui = 7'b0110111;
  localparam bit [6:0] OpBranch = 7'b1100011;
  localparam bit [6:0] OpJalr = 7'b1100111;
  localparam bit [6:0] OpJal = 7'b1101111;
  localparam bit [6:0] OpSystem = 7'b1110011;

  // 32-bit instruction formats.
  function automatic bit [31:0] fmt_i(bit [11:0] imm, bit [4:0] rs1, bit [2:0] f3, bit [4:0] rd,
                                      bit [6:0] op);
    return {imm, rs1, f3, rd, op};
  endfunction

  function automatic bit [31:0] fmt_r(bit [6:0] f7, bit [4:0] rs2, bit [4:0] rs1, bit [2:0] f3,
                                      bit [4:0] rd, bit [6:0] op);
    return {f7, rs2, rs1, f3, rd, op};
  endfunction

  function automatic bit [31:0] fmt_s(bit [11:0] imm, bit [4:0] rs2, bit [4:0] rs1, bit [2:0] f3,
                                      bit [6:0] op);
    return {imm[11:5], rs2, rs1, f3, imm[4:0], op};
  endfunction

  function automatic bit [31:0] fmt_b(bit [12:0] imm, bit [4:0] rs2, bit [4:0] rs1, bit [2:0] f3);
    return {imm[12], imm[10:5], rs2, rs1, f3, imm[4:1], imm[11], OpBranch};
  endfunction

  function automatic bit [31:0] fmt_j(bit [20:0] imm, bit [4:0] rd);
    return {imm[20], imm[10:1], imm[11], imm[19:12], rd, OpJal};
  endfunction

  // Expands one 16-bit parcel (bits 1:0 != 11). Zero for reserved or illegal encodings.
  function automatic bit [31:0] rvc_expand(bit [15:0] c);
    bit [ 2:0] f3 = c[15:13];
    bit [ 4:0] rd = c[11:7];  // rd/rs1 of the CI/CR formats
    bit [ 4:0] rs2 = c[6:2];
    bit [ 4:0] rdp = {2'b01, c[4:2]};  // rd'/rs2' (x8-x15)
    bit [ 4:0] rs1p = {2'b01, c[9:7]};  // rs1'/rd'
    bit [ 5:0] imm6 = {c[12], c[6:2]};
    bit [11:0] simm6 = {{6{c[12]}}, c[12], c[6:2]};
    bit [ 9:0] nzuimm;
    bit [ 6:0] uimm_w;
    bit [ 7:0] uimm_sp;
    bit [ 9:0] nzimm16;
    bit [11:0] joff;
    bit [ 8:0] boff;
    case (c[1:0])
      2'b00: begin
        uimm_w = {c[5], c[12:10], c[6], 2'b00};
        case (f3)
          3'b000: begin  // C.ADDI4SPN: nzuimm[5:4|9:6|2|3] = c[12:11|10:7|6|5]
            nzuimm = {c[10:7], c[12:11], c[5], c[6], 2'b00};
            if (nzuimm == 0) return 32'h0;
            return fmt_i({2'b00, nzuimm}, 5'd2, 3'b000, rdp, OpImm);
          end
          3'b010:  return fmt_i({5'b0, uimm_w}, rs1p, 3'b010, rdp, OpLoad);  // C.LW
          3'b110:  return fmt_s({5'b0, uimm_w}, rdp, rs1p, 3'b010, OpStore);  // C.SW
          default: return 32'h0;  // C.FLD, C.FLW, reserved, C.FSD, C.FSW
        endcase
      end
      2'b01: begin
        joff = {c[12], c[8], c[10:9], c[6], c[7], c[2], c[11], c[5:3], 1'b0};
        boff = {c[12], c[6:5], c[2], c[11:10], c[4:3], 1'b0};
        case (f3)
          3'b000:  return fmt_i(simm6, rd, 3'b000, rd, OpImm);  // C.ADDI, C.NOP, HINTs
          3'b001:  return fmt_j({{9{joff[11]}}, joff}, 5'd1);  // C.JAL
          3'b010:  return fmt_i(simm6, 5'd0, 3'b000, rd, OpImm);  // C.LI
          3'b011: begin
            if (rd == 5'd2) begin  // C.ADDI16SP: nzimm[9|4|6|8:7|5] = c[12|6|5|4:3|2]
              nzimm16 = {c[12], c[4:3], c[5], c[2], c[6], 4'b0000};
              if (nzimm16 == 0) return 32'h0;
              return fmt_i({{2{nzimm16[9]}}, nzimm16}, 5'd2, 3'b000, 5'd2, OpImm);
            end
            if (imm6 == 0) return 32'h0;  // C.LUI with a zero immediate
            return {{14{c[12]}}, c[12], c[6:2], rd, OpLui};  // C.LUI (rd = 0: HINT)
          end
          3'b100: begin
            case (c[11:10])
              2'b00: begin  // C.SRLI
                if (c[12]) return 32'h0;
                return fmt_r(7'b0000000, c[6:2], rs1p, 3'b101, rs1p, OpImm);
              end
              2'b01: begin  // C.SRAI
                if (c[12]) return 32'h0;
                return fmt_r(7'b0100000, c[6:2], rs1p, 3'b101, rs1p, OpImm);
              end
              2'b10: return fmt_i(simm6, rs1p, 3'b111, rs1p, OpImm);  // C.ANDI
              default: begin
                if (c[12]) return 32'h0;  // C.SUBW, C.ADDW and reserved
                case (c[6:5])
                  2'b00:   return fmt_r(7'b0100000, rdp, rs1p, 3'b000, rs1p, OpReg);  // C.SUB
                  2'b01:   return fmt_r(7'b0000000, rdp, rs1p, 3'b100, rs1p, OpReg);  // C.XOR
                  2'b10:   return fmt_r(7'b0000000, rdp, rs1p, 3'b110, rs1p, OpReg);  // C.OR
                  default: return fmt_r(7'b0000000, rdp, rs1p, 3'b111, rs1p, OpReg);  // C.AND
                endcase
              end
            endcase
          end
          3'b101:  return fmt_j({{9{joff[11]}}, joff}, 5'd0);  // C.J
          3'b110:  return fmt_b({{4{boff[8]}}, boff}, 5'd0, rs1p, 3'b000);  // C.BEQZ
          default: return fmt_b({{4{boff[8]}}, boff}, 5'd0, rs1p, 3'b001);  // C.BNEZ
        endcase
      end
      2'b10: begin
        uimm_sp = {c[3:2], c[12], c[6:4], 2'b00};
        case (f3)
          3'b000: begin  // C.SLLI (rd = 0 or shamt = 0: HINT)
            if (c[12]) return 32'h0;
            return fmt_r(7'b0000000, c[6:2], rd, 3'b001, rd, OpImm);
          end
          3'b010: begin  // C.LWSP
            if (rd == 0) return 32'h0;
            return fmt_i({4'b0, uimm_sp}, 5'd2, 3'b010, rd, OpLoad);
          end
          3'b100: begin
            if (!c[12]) begin
              if (rs2 == 0) begin  // C.JR
                if (rd == 0) return 32'h0;
                return fmt_i(12'h0, rd, 3'b000, 5'd0, OpJalr);
              end
              return fmt_r(7'b0, rs2, 5'd0, 3'b000, rd, OpReg);  // C.MV
            end
            if (rs2 == 0) begin
              if (rd == 0) return 32'h0010_0073;  // C.EBREAK
              return fmt_i(12'h0, rd, 3'b000, 5'd1, OpJalr);  // C.JALR
            end
            return fmt_r(7'b0, rs2, rd, 3'b000, rd, OpReg);  // C.ADD
          end
          3'b110: begin  // C.SWSP: uimm[5:2|7:6] = c[12:9|8:7]
            return fmt_s({4'b0, c[8:7], c[12:9], 2'b00}, rs2, 5'd2, 3'b010, OpStore);
          end
          default: return 32'h0;  // C.FLDSP, C.FLWSP, C.FSDSP, C.FSWSP
        endcase
      end
      default: return 32'h0;
    endcase
  endfunction

  // A 32-bit instruction that changes control flow (JAL, JALR, conditional branch).
  function automatic bit is_ctrl(bit [31:0] insn);
    return insn[6:0] inside {OpJal, OpJalr, OpBranch};
  endfunction

endpackage
