// Compute pipeline RR and EX stages: the logic between the RR, EX and MEM stage registers.
//
// RR (rr_i): operand formation from the hart's register-file read (idscp_cmp_rr): parity
// check, forwarding from EX, MEM and WB, operands, store data and the pc adders, into the EX
// register (ex_d_o), with the execute triggers matched on the RR pc. EX (ex_i): ALU, branch
// resolution, mispredict redirect (redirect_o, redirect index 0) and the branch update
// (idscp_cmp_ex), address generation and alignment, the load and store triggers on the
// access address, multiplier stage 1 (its stage 2 result, mul_result_o, is valid one cycle
// later), into the MEM register (mem_d_o). A trigger match turns into an exception record of
// the instruction (enter-debug over breakpoint, both over the exceptions found earlier); WB
// takes its action and reports it (fire_i) through the registered hit pulses (trig_hit_o).
// No stall: the stage registers load every valid instruction; only the multiplier and the
// trigger pulses hold state here.
module idscp_cmp_rr_ex
  import idscp_pkg::*;
  import idscp_cmp_pkg::*;
  import idscp_cmp_pipe_pkg::*;
#(
    parameter int unsigned NumHarts = 4
) (
    input logic clk_i,
    input logic rst_ni,
    // RR stage register and the register-file read of its hart
    input rr_stage_t rr_i,
    input trig_info_t rr_trig_i,
    input logic [31:0] rs1_rf_i,
    input logic rs1_perr_i,
    input logic [31:0] rs2_rf_i,
    input logic rs2_perr_i,
    input logic [31:0] rs3_rf_i,  // rs2 + 1 of an SD
    input logic rs3_perr_i,
    // EX stage register and its kills
    input logic ex_valid_i,
    input ex_stage_t ex_i,
    input trig_info_t ex_trig_i,
    input logic ex_kill_i,  // full kill
    input logic ex_kill_early_i,  // without the response
    // MEM stage register (forwarding, older parity error)
    input logic mem_valid_i,
    input logic [HartIdW-1:0] mem_hart_i,
    input logic mem_rd_we_i,
    input logic [RegAddrW-1:0] mem_rd_i,
    input logic mem_pair_i,
    input logic [31:0] mem_result_i,  // ALU or link result
    input logic mem_perr_i,  // register parity error: WB stops the hart next cycle
    // WB destination (forwarding)
    input logic wb_valid_i,
    input logic [HartIdW-1:0] wb_hart_i,
    input logic wb_rd_we_i,  // WB writes if it commits
    input logic [RegAddrW-1:0] wb_rd_i,
    input logic wb_pair_i,  // ... and rd + 1 (LD)
    input logic [31:0] wb_value_i,
    input logic [31:0] wb_value_hi_i,
    // Into the EX stage register
    output ex_stage_t ex_d_o,
    output trig_info_t ex_trig_d_o,
    output logic fwd_used_ex_o,  // a source from EX
    output logic fwd_used_mem_o,  // a source from MEM
    // Into the MEM stage register
    output mem_stage_t mem_d_o,
    output trig_info_t mem_trig_d_o,
    // Redirect index 0 and branch update (front end)
    output logic [NumHarts-1:0] mispredict_hart_o,  // flushes RR and IS
    output redirect_t redirect_o,
    output bp_update_t bp_update_o,
    // Multiplier stage 2 result (the instruction now in MEM)
    output logic [31:0] mul_result_o,
    // Triggers
    input idscp_dbg_trig_t [NumHarts-1:0] trig_i,
    input logic fire_i,  // WB took a trigger action
    input logic [HartIdW-1:0] fire_hart_i,
    input logic [NumTrig-1:0] fire_hits_i,
    output logic [NumHarts-1:0][NumTrig-1:0] trig_hit_o
);

  `include "idscp_assert.svh"

  `IDSCP_PARAM_CHECK(gen_harts_check, (NumHarts >= 1) && (NumHarts <= MaxHarts),
                     "idscp_cmp_rr_ex: NumHarts must be 1 to 4")

  ex_stage_t ex_rr;  // RR result before the execute triggers
  logic [31:0] ex_fwd_value;

  // ------------------------------------------------------------------------------------------
  // RR: register read, parity check, forwarding into the EX operand registers
  // ------------------------------------------------------------------------------------------


  idscp_cmp_rr u_rr (
      .rr_i          (rr_i),
      .rs1_rf_i      (rs1_rf_i),
      .rs1_perr_i    (rs1_perr_i),
      .rs2_rf_i      (rs2_rf_i),
      .rs2_perr_i    (rs2_perr_i),
      .rs3_rf_i      (rs3_rf_i),
      .rs3_perr_i    (rs3_perr_i),
      .ex_valid_i    (ex_valid_i),
      .ex_hart_i     (ex_i.hart),
      .ex_rd_we_i    (ex_i.dec.rd_we),
      .ex_rd_i       (ex_i.dec.rd),
      .ex_pair_i     (ex_i.dec.pair),
      .ex_value_i    (ex_fwd_value),
      .mem_valid_i   (mem_valid_i),
      .mem_hart_i    (mem_hart_i),
      .mem_rd_we_i   (mem_rd_we_i),
      .mem_rd_i      (mem_rd_i),
      .mem_pair_i    (mem_pair_i),
      .mem_value_i   (mem_result_i),
      .wb_valid_i    (wb_valid_i),
      .wb_hart_i     (wb_hart_i),
      .wb_rd_we_i    (wb_rd_we_i),
      .wb_rd_i       (wb_rd_i),
      .wb_pair_i     (wb_pair_i),
      .wb_value_i    (wb_value_i),
      .wb_value_hi_i (wb_value_hi_i),
      .fwd_used_ex_o (fwd_used_ex_o),
      .fwd_used_mem_o(fwd_used_mem_o),
      .ex_o          (ex_rr)
  );

  // Triggers: execute matches on the RR pc, load and store matches on the EX address (the
  // access's own exception or misalignment leaves nothing to match). An enter-debug match
  // wins over a breakpoint match and over the exceptions found at fetch and decode.
  logic [NumTrig-1:0] rr_trig_hit;
  logic               rr_trig_dbg;
  logic [NumTrig-1:0] ex_trig_hit;
  logic               ex_trig_dbg;

  // Execute triggers are matched in RR, so the RR side-band carries no hits yet.
  logic [NumTrig-1:0] unused_rr_hit;
  assign unused_rr_hit = rr_trig_i.hit;

  always_comb begin
    ex_d_o           = ex_rr;
    ex_trig_d_o.skip = rr_trig_i.skip;
    ex_trig_d_o.hit  = rr_trig_hit;
    if (rr_trig_hit != '0) begin
      ex_d_o.exc = '{
          valid: 1'b1,
          cause: rr_trig_dbg ? ExcDebugTrig : ExcBreakpoint,
          tval: rr_i.pc
      };
    end
  end

  // ------------------------------------------------------------------------------------------
  // EX: ALU, branch resolution, address generation, multiplier stage 1, divider start
  // ------------------------------------------------------------------------------------------
  mem_stage_t mem_ex;  // EX result before the load and store triggers
  logic       ex_older_perr;

  // The older instruction of the hart in MEM carries a register parity error: WB will stop the
  // hart and flush the EX instruction in the next cycle, so it may neither redirect fetch nor
  // train the predictor now (from registers, in parallel with the branch compare).
  assign ex_older_perr = mem_valid_i && mem_perr_i && (mem_hart_i == ex_i.hart);

  idscp_cmp_ex #(
      .NumHarts(NumHarts)
  ) u_ex (
      .ex_valid_i       (ex_valid_i),
      .ex_i             (ex_i),
      .ex_kill_i        (ex_kill_i),
      .ex_kill_early_i  (ex_kill_early_i || ex_older_perr),
      .fwd_value_o      (ex_fwd_value),
      .mispredict_hart_o(mispredict_hart_o),
      .redirect_o       (redirect_o),
      .bp_update_o      (bp_update_o),
      .mem_o            (mem_ex)
  );

  always_comb begin
    mem_d_o      = mem_ex;
    mem_trig_d_o = ex_trig_i;
    if (ex_trig_hit != '0) begin
      mem_d_o.exc = '{
          valid: 1'b1,
          cause: ex_trig_dbg ? ExcDebugTrig : ExcBreakpoint,
          tval: mem_ex.result
      };
      mem_trig_d_o.hit = ex_trig_hit;
    end
  end

  idscp_cmp_trig #(
      .NumHarts(NumHarts)
  ) u_trig (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .trig_i     (trig_i),
      .rr_hart_i  (rr_i.hart),
      .rr_pc_i    (rr_i.pc),
      .rr_skip_i  (rr_trig_i.skip),
      .rr_hit_o   (rr_trig_hit),
      .rr_dbg_o   (rr_trig_dbg),
      .ex_hart_i  (ex_i.hart),
      .ex_check_i (ex_i.dec.is_lsu && !mem_ex.exc.valid && !ex_trig_i.skip),
      .ex_addr_i  (mem_ex.result),
      .ex_size_i  (ex_i.dec.lsu_size),
      .ex_op_i    (ex_i.dec.lsu_op),
      .ex_hit_o   (ex_trig_hit),
      .ex_dbg_o   (ex_trig_dbg),
      .fire_i     (fire_i),
      .fire_hart_i(fire_hart_i),
      .fire_hits_i(fire_hits_i),
      .trig_hit_o (trig_hit_o)
  );

  // Multiplier: stage 1 loads in EX, stage 2 result in MEM, registered into WB.

  idscp_cmp_mul u_mul (
      .clk_i   (clk_i),
      .en_i    (ex_valid_i && ex_i.dec.is_mul),
      .op_i    (ex_i.dec.mul_op),
      .a_i     (ex_i.opa),
      .b_i     (ex_i.opb),
      .result_o(mul_result_o)
  );


  `IDSCP_ASSERT_KNOWN(MispredictKnown, mispredict_hart_o)

endmodule
