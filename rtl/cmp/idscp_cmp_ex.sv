// Compute pipeline execute stage (EX, combinational).
//
// ALU and branch comparator (idscp_cmp_alu) on the EX operand registers, branch and jump
// resolution against the front end's prediction, the mispredict redirect (redirect index 0,
// flushing only the hart's RR instruction and issue entry), the branch update for every control
// transfer and for a non-control-transfer instruction that was predicted taken, the address
// alignment check of load-store operations (8 bytes for a Zilsd pair), and the MEM stage's
// next register value. The result forwarded to RR (fwd_value_o) is the ALU or link result.
// Longest paths: the branch compare (about 1.1 ns) into the mispredict decision, and the JALR
// target check, which is carry-free and so runs in parallel with the add. The redirect and the
// RR flush are gated only by the kill terms that start at registers (ex_kill_early_i), never by
// the load-store response; the branch update is gated by the full kill, since the front end
// would apply it.
module idscp_cmp_ex
  import idscp_pkg::*;
  import idscp_cmp_pkg::*;
  import idscp_cmp_pipe_pkg::*;
#(
    parameter int unsigned NumHarts = 4
) (
    // EX stage
    input  logic                      ex_valid_i,
    input  ex_stage_t                 ex_i,
    input  logic                      ex_kill_i,          // flushed by WB or hart reset
    input  logic                      ex_kill_early_i,    // ex_kill_i without lsu response
    // Results
    output logic       [        31:0] fwd_value_o,        // ALU or link result
    output logic       [NumHarts-1:0] mispredict_hart_o,  // flush that hart's younger work
    output redirect_t                 redirect_o,         // redirect index 0
    output bp_update_t                bp_update_o,
    output mem_stage_t                mem_o               // MEM stage register input
);

  `include "idscp_assert.svh"

  `IDSCP_PARAM_CHECK(gen_harts_check, (NumHarts >= 1) && (NumHarts <= MaxHarts),
                     "idscp_cmp_ex: NumHarts must be 1 to 4")

  // Link registers of the return-address stack hints of the RISC-V unprivileged specification.
  localparam logic [RegAddrW-1:0] RegRa = RegAddrW'(1);  // x1, ra
  localparam logic [RegAddrW-1:0] RegT0 = RegAddrW'(5);  // x5, t0

  logic [31:0] alu_result;
  logic        br_taken;

  idscp_cmp_alu u_alu (
      .op_i    (ex_i.dec.alu_op),
      .br_op_i (ex_i.dec.br_op),
      .a_i     (ex_i.opa),
      .b_i     (ex_i.opb),
      .result_o(alu_result),
      .taken_o (br_taken)
  );

  logic        ex_is_cti;
  logic        ex_taken;
  logic [31:0] ex_target;
  logic [31:0] ex_next_pc;
  logic        ex_mispredict;
  logic        ex_redirect_ok;  // not killed by a flush known from registers
  logic        ex_resolve;  // not killed at all: the branch update is applied

  assign ex_is_cti  = ex_i.dec.is_branch || ex_i.dec.is_jal || ex_i.dec.is_jalr;
  assign ex_taken   = ex_i.dec.is_branch ? br_taken : (ex_i.dec.is_jal || ex_i.dec.is_jalr);
  assign ex_target  = ex_i.dec.is_jalr ? {alu_result[31:1], 1'b0} : ex_i.target;
  assign ex_next_pc = ex_taken ? ex_target : ex_i.pc_next;
  // The predicted target is checked without waiting for the JALR add: a + b == c holds exactly
  // when a ^ b ^ c equals the carries that a + b would need to produce c, shifted by one
  // (carry-free, about three gate levels before the 32-bit compare). Bit 0 of a JALR target is
  // cleared, so c takes bit 0 of the sum (a[0] ^ b[0]).
  logic [31:0] jalr_c;
  logic [30:0] jalr_carry;
  logic        jalr_target_ok;
  logic        target_ok;

  assign jalr_c = {ex_i.pred_target[31:1], ex_i.opa[0] ^ ex_i.opb[0]};
  assign jalr_carry     = (ex_i.opa[30:0] & ex_i.opb[30:0]) |
                          ((ex_i.opa[30:0] | ex_i.opb[30:0]) & ~jalr_c[30:0]);
  assign jalr_target_ok = ((ex_i.opa ^ ex_i.opb ^ jalr_c) == {jalr_carry, 1'b0});
  assign target_ok = ex_i.dec.is_jalr ? jalr_target_ok : (ex_i.target == ex_i.pred_target);

  // A non-control-transfer instruction predicted taken (a stale target buffer entry) is a
  // mispredict too: fetch goes on at pc + 2/4.
  assign ex_mispredict = ex_is_cti ?
                         ((ex_taken != ex_i.pred_taken) || (ex_taken && !target_ok)) :
                         ex_i.pred_taken;
  // Timing: a kill that only the load-store response decides (a replay, an access fault or a
  // FENCE.I completion in WB) always comes with redirect index 1 for the same hart, which the
  // front end takes over index 0, and it already kills the hart's RR instruction and issue
  // entry; so the redirect and the RR flush need only the early kill, and the path from the
  // load-store response into the front end's fetch pc select does not exist. The front end
  // would still train its counters and target buffer from a killed update, so the branch update
  // takes the full kill (it ends at the front end's update register).
  assign ex_redirect_ok = ex_valid_i && !ex_kill_early_i && !ex_i.exc.valid && !ex_i.perr;
  assign ex_resolve = ex_redirect_ok && !ex_kill_i;

  assign fwd_value_o = (ex_i.dec.res_sel == ResLink) ? ex_i.pc_next : alu_result;

  for (genvar h = 0; h < NumHarts; h++) begin : gen_mispredict
    assign mispredict_hart_o[h] = ex_redirect_ok && ex_mispredict && (ex_i.hart == HartIdW'(h));
  end

  always_comb begin
    redirect_o.valid = ex_redirect_ok && ex_mispredict;
    redirect_o.hart  = ex_i.hart;
    redirect_o.pc    = ex_next_pc;
  end

  // Return-address stack use, by the hints table: a jump that writes a link register is a call
  // (push); a JALR through a link register is a return (pop) unless it writes that same
  // register; a JALR from one link register into the other is both (pop, then push). rd_we is
  // low for rd = x0, so JALR x0, 0(x1) is a return only and JALR x1, 0(x1) a call only.
  logic ex_rd_link;
  logic ex_rs1_link;

  assign ex_rd_link  = ex_i.dec.rd_we && ((ex_i.dec.rd == RegRa) || (ex_i.dec.rd == RegT0));
  assign ex_rs1_link = (ex_i.dec.rs1 == RegRa) || (ex_i.dec.rs1 == RegT0);

  always_comb begin
    bp_update_o.valid = ex_resolve && (ex_is_cti || ex_i.pred_taken);
    bp_update_o.hart = ex_i.hart;
    bp_update_o.pc = ex_i.pc;
    bp_update_o.is_cond = ex_i.dec.is_branch;
    bp_update_o.is_jump = ex_i.dec.is_jal || ex_i.dec.is_jalr;
    bp_update_o.is_call = (ex_i.dec.is_jal || ex_i.dec.is_jalr) && ex_rd_link;
    bp_update_o.is_ret  = ex_i.dec.is_jalr && ex_rs1_link &&
                          !(ex_rd_link && (ex_i.dec.rd == ex_i.dec.rs1));
    bp_update_o.is_rvc = ex_i.is_rvc;
    bp_update_o.taken = ex_taken;
    bp_update_o.target = ex_next_pc;
    bp_update_o.mispredict = ex_mispredict;
    bp_update_o.ghr = ex_i.ghr;
  end

  // Address alignment: halfwords on 2 bytes, words (and LR, SC, AMO) on 4 bytes, register
  // pairs (Zilsd LD, SD) on 8 bytes.
  logic ex_misaligned;
  logic ex_is_load;

  assign ex_is_load = (ex_i.dec.lsu_op == LsuLoad) || (ex_i.dec.lsu_op == LsuLr);
  assign ex_misaligned = ex_i.dec.is_lsu &&
                         (ex_i.dec.lsu_op != LsuFence) && (ex_i.dec.lsu_op != LsuFenceI) &&
                         (((ex_i.dec.lsu_size == LsuSizeHalf) && alu_result[0]) ||
                          ((ex_i.dec.lsu_size == LsuSizeWord) && (alu_result[1:0] != 2'b00)) ||
                          ((ex_i.dec.lsu_size == LsuSizeDouble) && (alu_result[2:0] != 3'b000)));

  always_comb begin
    mem_o.hart          = ex_i.hart;
    mem_o.pc            = ex_i.pc;
    mem_o.insn_raw      = ex_i.insn_raw;
    mem_o.dec           = ex_i.dec;
    mem_o.exc           = ex_i.exc;
    mem_o.result        = fwd_value_o;
    mem_o.store_data    = ex_i.store_data;
    mem_o.store_data_hi = ex_i.store_data_hi;
    mem_o.csr_wdata     = ex_i.opa;
    mem_o.next_pc       = ex_next_pc;
    mem_o.perr          = ex_i.perr;
    mem_o.perr_reg      = ex_i.perr_reg;
    mem_o.perr_both     = ex_i.perr_both;
    mem_o.perr_reg2     = ex_i.perr_reg2;
    if (!ex_i.exc.valid && ex_misaligned) begin
      mem_o.exc = '{
          valid: 1'b1,
          cause: ex_is_load ? ExcLoadMisalign : ExcStoreMisalign,
          tval: alu_result
      };
    end
  end

  `IDSCP_ASSERT_INIT(ExHartsFit, NumHarts <= MaxHarts)

endmodule
