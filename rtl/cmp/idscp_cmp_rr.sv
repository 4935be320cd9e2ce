// Compute pipeline register-read stage operands (RR, combinational).
//
// Forms the EX stage register input of the instruction in RR: its source values, forwarded
// from the youngest older instruction of the same hart that writes the register (EX: ALU or
// link result, MEM: registered ALU or link result, WB: any result), else the register file's
// word; operand A and B as the decode selects (rs1, pc, zero or CSR immediate; rs2 or
// immediate); the store data; pc + 2/4 and pc + imm; and the parity flag of a used source read
// from the register file (a forwarded source is not checked: its word is stale anyway). The
// scoreboard at issue guarantees that a late result (load, multiply, CSR) is never selected
// from EX or MEM; fwd_used_ex_o and fwd_used_mem_o let the pipeline assert it. Longest path:
// the EX stage's ALU result through the forwarding multiplexer into the EX operand register.
module idscp_cmp_rr
  import idscp_pkg::*;
  import idscp_cmp_pkg::*;
  import idscp_cmp_pipe_pkg::*;
(
    // RR stage
    input  rr_stage_t                rr_i,
    // Register file words of the RR hart
    input  logic      [        31:0] rs1_rf_i,
    input  logic                     rs1_perr_i,
    input  logic      [        31:0] rs2_rf_i,
    input  logic                     rs2_perr_i,
    // Forwarding sources
    input  logic                     ex_valid_i,
    input  logic      [ HartIdW-1:0] ex_hart_i,
    input  logic                     ex_rd_we_i,
    input  logic      [RegAddrW-1:0] ex_rd_i,
    input  logic      [        31:0] ex_value_i,
    input  logic                     mem_valid_i,
    input  logic      [ HartIdW-1:0] mem_hart_i,
    input  logic                     mem_rd_we_i,
    input  logic      [RegAddrW-1:0] mem_rd_i,
    input  logic      [        31:0] mem_value_i,
    input  logic                     wb_valid_i,
    input  logic      [ HartIdW-1:0] wb_hart_i,
    input  logic                     wb_rd_we_i,
    input  logic      [RegAddrW-1:0] wb_rd_i,
    input  logic      [        31:0] wb_value_i,
    // A used source was forwarded from EX / from MEM
    output logic                     fwd_used_ex_o,
    output logic                     fwd_used_mem_o,
    // EX stage register input
    output ex_stage_t                ex_o
);

  // Forwarding sources: the instruction one ahead (EX, combinational ALU or link result), two
  // ahead (MEM, registered ALU or link result) and three ahead (WB, any result). Late results
  // in EX and MEM are never selected: the scoreboard kept the consumer back at issue.

  function automatic logic fwd_hit(logic valid, logic [HartIdW-1:0] hart, logic rd_we,
                                   logic [RegAddrW-1:0] rd, logic [HartIdW-1:0] rr_hart,
                                   logic [RegAddrW-1:0] rs);
    return valid && (hart == rr_hart) && rd_we && (rd == rs);
  endfunction

  logic        rs1_hit_ex;
  logic        rs1_hit_mem;
  logic        rs1_hit_wb;
  logic        rs2_hit_ex;
  logic        rs2_hit_mem;
  logic        rs2_hit_wb;
  logic [31:0] rr_rs1_value;
  logic [31:0] rr_rs2_value;

  assign rs1_hit_ex = fwd_hit(ex_valid_i, ex_hart_i, ex_rd_we_i, ex_rd_i, rr_i.hart, rr_i.dec.rs1);
  assign rs1_hit_mem = fwd_hit(
      mem_valid_i, mem_hart_i, mem_rd_we_i, mem_rd_i, rr_i.hart, rr_i.dec.rs1
  );
  assign rs1_hit_wb = fwd_hit(wb_valid_i, wb_hart_i, wb_rd_we_i, wb_rd_i, rr_i.hart, rr_i.dec.rs1);
  assign rs2_hit_ex = fwd_hit(ex_valid_i, ex_hart_i, ex_rd_we_i, ex_rd_i, rr_i.hart, rr_i.dec.rs2);
  assign rs2_hit_mem = fwd_hit(
      mem_valid_i, mem_hart_i, mem_rd_we_i, mem_rd_i, rr_i.hart, rr_i.dec.rs2
  );
  assign rs2_hit_wb = fwd_hit(wb_valid_i, wb_hart_i, wb_rd_we_i, wb_rd_i, rr_i.hart, rr_i.dec.rs2);

  assign rr_rs1_value = rs1_hit_ex  ? ex_value_i :
                        rs1_hit_mem ? mem_value_i :
                        rs1_hit_wb  ? wb_value_i : rs1_rf_i;
  assign rr_rs2_value = rs2_hit_ex  ? ex_value_i :
                        rs2_hit_mem ? mem_value_i :
                        rs2_hit_wb  ? wb_value_i : rs2_rf_i;

  assign fwd_used_ex_o = (rs1_hit_ex && rr_i.dec.rs1_used) || (rs2_hit_ex && rr_i.dec.rs2_used);
  assign fwd_used_mem_o = (rs1_hit_mem && rr_i.dec.rs1_used) || (rs2_hit_mem && rr_i.dec.rs2_used);

  // A parity error counts only on a used source that was read from the register file.
  logic rr_perr_rs1;
  logic rr_perr_rs2;

  assign rr_perr_rs1 = rr_i.dec.rs1_used && rs1_perr_i &&
                       !(rs1_hit_ex || rs1_hit_mem || rs1_hit_wb);
  assign rr_perr_rs2 = rr_i.dec.rs2_used && rs2_perr_i &&
                       !(rs2_hit_ex || rs2_hit_mem || rs2_hit_wb);

  always_comb begin
    ex_o.hart        = rr_i.hart;
    ex_o.pc          = rr_i.pc;
    ex_o.insn_raw    = rr_i.insn_raw;
    ex_o.is_rvc      = rr_i.is_rvc;
    ex_o.pred_taken  = rr_i.pred_taken;
    ex_o.pred_target = rr_i.pred_target;
    ex_o.ghr         = rr_i.ghr;
    ex_o.dec         = rr_i.dec;
    ex_o.exc         = rr_i.exc;
    unique case (rr_i.dec.opa_sel)
      OpaRs1:  ex_o.opa = rr_rs1_value;
      OpaPc:   ex_o.opa = rr_i.pc;
      OpaZero: ex_o.opa = '0;
      default: ex_o.opa = 32'(rr_i.dec.rs1);  // OpaUimm
    endcase
    ex_o.opb        = (rr_i.dec.opb_sel == OpbImm) ? rr_i.dec.imm : rr_rs2_value;
    ex_o.store_data = rr_rs2_value;
    ex_o.pc_next    = rr_i.pc + (rr_i.is_rvc ? 32'd2 : 32'd4);
    ex_o.target     = rr_i.pc + rr_i.dec.imm;
    ex_o.perr       = rr_perr_rs1 || rr_perr_rs2;
    ex_o.perr_reg   = rr_perr_rs1 ? rr_i.dec.rs1 : rr_i.dec.rs2;
    ex_o.perr_both  = rr_perr_rs1 && rr_perr_rs2 && (rr_i.dec.rs1 != rr_i.dec.rs2);
  end

endmodule
