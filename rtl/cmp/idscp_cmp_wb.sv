// Compute pipeline writeback decision (WB stage, combinational).
//
// For the instruction in WB, decides in priority order: stop (register parity error: no
// commit, the hart halts), debug halt (a trigger with the enter-debug action: no commit, no
// redirect, the hart halts before the instruction), trap (interrupt, an exception found
// earlier, a privilege violation of a CSR access or MRET in user mode, ECALL, or a load-store
// access fault), replay (the load-store unit did not perform the access), or commit. It forms
// the trap cause, value and vector, the redirect of the hart (index 1: traps, replays, MRET,
// WFI, FENCE.I and CSR writes), the destination value (load-store response, CSR read,
// multiplier, ALU or link; both words of a Zilsd LD), the CSR write value, and the retirement
// trace record (with the pair's second register write and the upper store word). Interrupts
// are taken only on an instruction that is not a load-store operation, so a memory access is
// never performed twice. flush_early_o is the part of the flush decision that starts at
// registers (everything but the load-store response): the MEM stage gates its request with it.
// The divider's late result uses the trace port in a cycle when WB holds no instruction.
module idscp_cmp_wb
  import idscp_pkg::*;
  import idscp_cmp_pkg::*;
  import idscp_cmp_pipe_pkg::*;
#(
    parameter int unsigned NumHarts = 4
) (
    // WB stage
    input  logic                                    wb_valid_i,
    input  wb_stage_t                               wb_i,
    input  logic         [        31:0]             wb_mul_i,         // multiplier result register
    input  logic         [NumHarts-1:0]             hart_rst_i,
    // Load-store response
    input  logic                                    lsu_rsp_valid_i,
    input  lsu_rsp_t                                lsu_rsp_i,
    // Per-hart CSR state
    input  priv_e        [NumHarts-1:0]             csr_priv_i,
    input  logic         [NumHarts-1:0][      31:0] csr_mtvec_i,
    input  logic         [NumHarts-1:0][      31:0] csr_mepc_i,
    input  logic         [NumHarts-1:0][      31:0] csr_rdata_i,
    input  logic         [NumHarts-1:0]             csr_irq_take_i,
    input  logic         [NumHarts-1:0][CauseW-1:0] csr_irq_cause_i,
    // Decision
    output logic                                    commit_o,
    output logic                                    stop_o,
    output logic                                    dbg_halt_o,       // trigger enters debug
    output logic                                    trap_o,
    output logic                                    replay_o,
    output logic                                    flush_early_o,
    output logic                                    redirect_o,
    output logic         [        31:0]             redirect_pc_o,
    output logic         [        31:0]             next_arch_pc_o,   // after a commit or trap
    output logic         [        31:0]             trap_cause_o,
    output logic         [        31:0]             trap_tval_o,
    // Destination register and CSR write
    output logic                                    rd_write_o,       // rd is written if it commits
    output logic                                    rd_pair_o,        // ... and rd + 1 (Zilsd LD)
    output logic         [        31:0]             rd_value_o,
    output logic         [        31:0]             rd_value_hi_o,    // the word of rd + 1
    output logic                                    csr_we_o,
    output logic         [        31:0]             csr_wdata_o,
    // Divider result for the trace
    input  logic                                    div_wb_i,
    input  logic         [        31:0]             div_pc_i,
    input  logic         [        31:0]             div_insn_i,
    input  logic                                    div_rd_we_i,
    input  logic         [RegAddrW-1:0]             div_rd_i,
    input  logic         [        31:0]             div_result_i,
    input  logic         [ HartIdW-1:0]             div_hart_i,
    // Retirement trace
    output idscp_trace_t                            trace_o,
    output logic         [ HartIdW-1:0]             trace_hart_o
);

  `include "idscp_assert.svh"

  // State of the WB instruction's hart.
  priv_e              priv;
  logic  [      31:0] mtvec;
  logic  [      31:0] mepc;
  logic               irq_take;
  logic  [CauseW-1:0] irq_cause;
  logic               in_reset;
  logic  [      31:0] csr_rdata;

  always_comb begin
    priv      = csr_priv_i[0];
    mtvec     = csr_mtvec_i[0];
    mepc      = csr_mepc_i[0];
    csr_rdata = csr_rdata_i[0];
    irq_take  = csr_irq_take_i[0];
    irq_cause = csr_irq_cause_i[0];
    in_reset  = hart_rst_i[0];
    for (int unsigned h = 0; h < NumHarts; h++) begin
      if (wb_i.hart == HartIdW'(h)) begin
        priv      = csr_priv_i[h];
        mtvec     = csr_mtvec_i[h];
        mepc      = csr_mepc_i[h];
        csr_rdata = csr_rdata_i[h];
        irq_take  = csr_irq_take_i[h];
        irq_cause = csr_irq_cause_i[h];
        in_reset  = hart_rst_i[h];
      end
    end
  end

  logic live;
  logic take_irq;
  logic priv_illegal;
  logic early_exc;
  logic rsp_replay;
  logic rsp_fault;
  logic is_load;
  logic serialise;

  assign live = wb_valid_i && !in_reset;
  assign take_irq = irq_take && !wb_i.dec.is_lsu;
  assign priv_illegal = (wb_i.dec.is_csr || wb_i.dec.is_mret) && (priv == PrivU);
  assign early_exc = wb_i.exc.valid || priv_illegal || wb_i.dec.is_ecall;
  assign rsp_replay = wb_i.lsu_sent && lsu_rsp_i.replay;
  assign rsp_fault = wb_i.lsu_sent && lsu_rsp_i.fault && !lsu_rsp_i.replay;
  assign is_load = (wb_i.dec.lsu_op == LsuLoad) || (wb_i.dec.lsu_op == LsuLr);
  assign serialise    = wb_i.dec.is_mret || wb_i.dec.is_wfi || wb_i.dec.csr_write ||
                        (wb_i.dec.is_lsu && (wb_i.dec.lsu_op == LsuFenceI));

  // A trigger's debug halt wins over an interrupt, which stays pending for the resume.
  assign stop_o = live && wb_i.perr;
  assign dbg_halt_o = live && !wb_i.perr && wb_i.exc.valid && (wb_i.exc.cause == ExcDebugTrig);
  assign trap_o = live && !wb_i.perr && !dbg_halt_o && (take_irq || early_exc || rsp_fault);
  assign replay_o = live && !wb_i.perr && !dbg_halt_o && !trap_o && rsp_replay;
  assign commit_o = live && !wb_i.perr && !dbg_halt_o && !trap_o && !replay_o;

  assign flush_early_o = wb_valid_i && (wb_i.perr || take_irq || early_exc ||
                                        wb_i.dec.is_mret || wb_i.dec.is_wfi ||
                                        wb_i.dec.csr_write);

  // Trap cause and value, earliest finding first; an interrupt wins over all of them.
  always_comb begin
    trap_cause_o = '0;
    trap_tval_o  = '0;
    if (take_irq) begin
      trap_cause_o = {1'b1, 26'b0, irq_cause};
    end else if (wb_i.exc.valid) begin
      trap_cause_o = 32'(wb_i.exc.cause);
      trap_tval_o  = wb_i.exc.tval;
    end else if (priv_illegal) begin
      trap_cause_o = 32'(ExcIllegal);
      trap_tval_o  = wb_i.insn_raw;
    end else if (wb_i.dec.is_ecall) begin
      trap_cause_o = (priv == PrivM) ? 32'(ExcEcallM) : 32'(ExcEcallU);
    end else begin
      trap_cause_o = is_load ? 32'(ExcLoadAccess) : 32'(ExcStoreAccess);
      trap_tval_o  = wb_i.result;
    end
  end

  // Trap vector: mtvec base, plus 4 x cause for an interrupt in vectored mode.
  logic [31:0] mtvec_base;
  logic [31:0] trap_vector;

  assign mtvec_base = {mtvec[31:2], 2'b00};
  assign trap_vector = (take_irq && mtvec[0]) ? (mtvec_base + {25'b0, irq_cause, 2'b00}) :
                       mtvec_base;

  assign redirect_o = trap_o || replay_o || (commit_o && serialise);

  always_comb begin
    if (trap_o) begin
      redirect_pc_o = trap_vector;
    end else if (replay_o) begin
      redirect_pc_o = wb_i.pc;
    end else if (wb_i.dec.is_mret) begin
      redirect_pc_o = mepc;
    end else begin
      redirect_pc_o = wb_i.next_pc;
    end
  end

  assign next_arch_pc_o = trap_o ? trap_vector : wb_i.dec.is_mret ? mepc : wb_i.next_pc;

  // Destination value.
  assign rd_write_o = wb_i.dec.rd_we && (wb_i.dec.res_sel != ResDiv);
  assign rd_pair_o = wb_i.dec.pair;
  assign rd_value_hi_o = lsu_rsp_i.rdata_hi;

  always_comb begin
    unique case (wb_i.dec.res_sel)
      ResLsu:  rd_value_o = lsu_rsp_i.rdata;
      ResCsr:  rd_value_o = csr_rdata;
      ResMul:  rd_value_o = wb_mul_i;
      default: rd_value_o = wb_i.result;
    endcase
  end

  // CSR read-modify-write.
  // A CSR instruction sends no load-store request, so its commit does not depend on the
  // response: the write enable is formed without it, and the response stays off every CSR's
  // next state (a 64-bit counter's carry chain among them).
  assign csr_we_o = live && !wb_i.perr && !dbg_halt_o && !take_irq && !early_exc &&
                    wb_i.dec.is_csr && wb_i.dec.csr_write;

  always_comb begin
    unique case (wb_i.dec.csr_op)
      CsrSet:   csr_wdata_o = csr_rdata | wb_i.csr_wdata;
      CsrClear: csr_wdata_o = csr_rdata & ~wb_i.csr_wdata;
      default:  csr_wdata_o = wb_i.csr_wdata;
    endcase
  end

  // Retirement trace: a commit (a division commits when its result is written) or a trap.
  logic mem_access;
  logic mem_write;

  assign mem_access = wb_i.dec.is_lsu && (wb_i.dec.lsu_op != LsuFence) &&
                      (wb_i.dec.lsu_op != LsuFenceI);
  assign mem_write  = (wb_i.dec.lsu_op == LsuStore) || (wb_i.dec.lsu_op == LsuAmo) ||
                      ((wb_i.dec.lsu_op == LsuSc) && (lsu_rsp_i.rdata == '0));

  always_comb begin
    trace_o      = '0;
    trace_hart_o = wb_i.hart;
    if (div_wb_i) begin
      trace_o.valid    = 1'b1;
      trace_o.pc       = div_pc_i;
      trace_o.insn     = div_insn_i;
      trace_o.rd_we    = div_rd_we_i;
      trace_o.rd       = div_rd_i;
      trace_o.rd_wdata = div_result_i;
      trace_hart_o     = div_hart_i;
    end else if ((commit_o && !wb_i.dec.is_div) || trap_o) begin
      trace_o.valid        = 1'b1;
      trace_o.pc           = wb_i.pc;
      trace_o.insn         = wb_i.insn_raw;
      trace_o.rd_we        = commit_o && rd_write_o;
      trace_o.rd           = wb_i.dec.rd;
      trace_o.rd_wdata     = rd_value_o;
      trace_o.rd_pair_we   = commit_o && rd_write_o && wb_i.dec.pair;
      trace_o.rd_wdata_hi  = (rd_write_o && wb_i.dec.pair) ? rd_value_hi_o : '0;
      trace_o.mem_valid    = commit_o && mem_access;
      trace_o.mem_we       = commit_o && mem_access && mem_write;
      trace_o.mem_addr     = wb_i.result;
      trace_o.mem_wdata    = wb_i.store_data;
      trace_o.mem_wdata_hi = wb_i.store_data_hi;
      trace_o.trap         = trap_o;
      trace_o.cause        = trap_o ? trap_cause_o : '0;
      trace_o.tval         = trap_o ? trap_tval_o : '0;
    end
  end

  `IDSCP_ASSERT_INIT(WbHartsFit, NumHarts <= MaxHarts)

  // The response's hart and valid are checked in the pipeline; poison is for the error record
  // of the load-store unit; the failing registers are for the pipeline's error event.
  logic unused_inputs;
  assign unused_inputs = ^{lsu_rsp_valid_i, lsu_rsp_i.hart, lsu_rsp_i.poison, wb_i.perr_reg,
                           wb_i.perr_both, wb_i.perr_reg2, mtvec[1]};

endmodule
