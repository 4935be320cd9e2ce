// Compute pipeline RR and EX stages: the logic between the RR, EX and MEM stage registers.
//
// RR (rr_i): operand formation from the hart's register-file read (idscp_cmp_rr): parity
// check, forwarding from EX, MEM and WB, operands, store data and the pc adders, into the EX
// register (ex_d_o). EX (ex_i): ALU, branch resolution, mispredict redirect (redirect_o,
// redirect index 0) and the branch update (idscp_cmp_ex), address generation and alignment,
// into the MEM register (mem_d_o). The trigger matches of both stages (idscp_cmp_trig, in the
// pipeline: execute on the RR pc, load and store on ex_addr_o) turn into an exception record
// of the instruction here (enter-debug over breakpoint, both over the exceptions found
// earlier). Combinational, no state; the clock and reset only time the assertions.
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
    // Triggers
    input logic [NumTrig-1:0] rr_trig_hit_i,  // execute triggers on the RR pc
    input logic rr_trig_dbg_i,  // ... one of them enters debug mode
    output logic [31:0] ex_addr_o,  // access address for the load and store triggers
    output logic ex_exc_o,  // the EX instruction already carries an exception
    input logic [NumTrig-1:0] ex_trig_hit_i,  // load and store triggers on ex_addr_o
    input logic ex_trig_dbg_i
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

  // Execute triggers are matched in RR, so the RR side-band carries no hits yet.
  logic [NumTrig-1:0] unused_rr_hit;
  assign unused_rr_hit = rr_trig_i.hit;

  always_comb begin
    ex_d_o           = ex_rr;
    ex_trig_d_o.skip = rr_trig_i.skip;
    ex_trig_d_o.hit  = rr_trig_hit_i;
    if (rr_trig_hit_i != '0) begin
      ex_d_o.exc = '{
          valid: 1'b1,
          cause: rr_trig_dbg_i ? ExcDebugTrig : ExcBreakpoint,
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
    if (ex_trig_hit_i != '0) begin
      mem_d_o.exc = '{
          valid: 1'b1,
          cause: ex_trig_dbg_i ? ExcDebugTrig : ExcBreakpoint,
          tval: mem_ex.result
      };
      mem_trig_d_o.hit = ex_trig_hit_i;
    end
  end

  assign ex_addr_o = mem_ex.result;
  assign ex_exc_o  = mem_ex.exc.valid;

  `IDSCP_ASSERT_KNOWN(MispredictKnown, mispredict_hart_o)

endmodule
