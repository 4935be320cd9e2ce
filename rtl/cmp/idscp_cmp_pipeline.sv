// Compute pipeline: issue select, register read, execute, memory and writeback of NumHarts
// fine-grained multithreaded RV32IMAC + Zilsd harts (with the front end's fetch, six stages).
//
// Holds the stage registers and wires the stages. IS picks one ready hart per cycle from
// flops (idscp_cmp_issue) and pops its fetch buffer head; RR reads the hart's register file
// (idscp_cmp_harts) and forms the EX operands, and EX executes, resolves branches
// (redirect_o[0], bp_update_o) and matches triggers (idscp_cmp_rr_ex); MEM sends the
// load-store request (lsu_req_o, always accepted; idscp_cmp_mem) and runs multiplier stage 2;
// WB takes the load-store response (exactly one cycle after the request), commits or traps
// (idscp_cmp_wb), writes the register file and the trace, and redirects the hart
// (redirect_o[1]). Every flush is per hart (idscp_cmp_kill). No stage after IS ever stalls:
// hazards are resolved at issue, and a load-store replay flushes the hart from the replayed
// instruction and parks it until lsu_wake_i. A younger request sent in the cycle of a replay,
// fault or FENCE.I completion of the older one is discarded by the load-store unit and
// flushed here, so the request valid depends on registers only. The shared divider
// (idscp_cmp_div_own) writes its result in a writeback slot that it reserves at issue.
module idscp_cmp_pipeline
  import idscp_cfg_pkg::*;
  import idscp_pkg::*;
  import idscp_cmp_pkg::*;
  import idscp_cmp_pipe_pkg::*;
#(
    parameter idscp_cfg_t  Cfg      = ServerMain,
    // Derived, do not override
    parameter int unsigned NumHarts = Cfg.NumHarts
) (
    input logic clk_i,
    input logic rst_ni,
    // Hart run controller (rst_req registered at the core boundary)
    input idscp_hart_ctrl_t [NumHarts-1:0] hart_ctrl_i,
    output idscp_hart_status_t [NumHarts-1:0] hart_status_o,
    input logic [NumHarts-1:0] lsu_hart_idle_i,
    input logic [NumHarts-1:0] lsu_unc_pend_i,  // an uncached access awaits its re-issue
    output logic [NumHarts-1:0] lsu_unc_hold_o,  // the hart halts: start no uncached access
    input logic [NumHarts-1:0] fe_idle_i,  // no fetch of the hart in flight
    // Front end: fetch buffer heads, redirects, branch updates, sleep
    input logic [NumHarts-1:0] fe_valid_i,
    input fe_insn_t [NumHarts-1:0] fe_insn_i,
    output logic [NumHarts-1:0] fe_pop_o,
    output redirect_t [1:0] redirect_o,
    output bp_update_t bp_update_o,
    output logic [NumHarts-1:0] hart_sleep_o,
    // Load-store unit
    output logic lsu_req_valid_o,
    output lsu_req_t lsu_req_o,
    input logic lsu_rsp_valid_i,
    input lsu_rsp_t lsu_rsp_i,
    input logic [NumHarts-1:0] lsu_wake_i,
    // Interrupts
    input idscp_irq_t [NumHarts-1:0] irq_i,
    // Debug
    input idscp_dbg_req_t [NumHarts-1:0] dbg_req_i,
    output idscp_dbg_rsp_t [NumHarts-1:0] dbg_rsp_o,
    input idscp_dbg_trig_t [NumHarts-1:0] trig_i,
    output logic [NumHarts-1:0][NumTrig-1:0] trig_hit_o,
    // Register-file error injection (error management unit, InjRegfile0 + h)
    input idscp_err_inj_t [NumHarts-1:0] inj_i,
    output logic [NumHarts-1:0] inj_done_o,
    // Retirement trace
    output idscp_trace_t trace_o,
    output logic [HartIdW-1:0] trace_hart_o,
    // Error events
    output idscp_err_event_t err_o
);

  `include "idscp_assert.svh"

  `IDSCP_PARAM_CHECK(gen_cfg_check, cfg_is_legal(Cfg), "idscp_cmp_pipeline: illegal Cfg")
  `IDSCP_PARAM_CHECK(gen_harts_check, NumHarts == Cfg.NumHarts,
                     "idscp_cmp_pipeline: NumHarts is derived and must not be overridden")

  // Cycles from issue select to WB (IS, RR, EX, MEM, WB).
  localparam int unsigned IssueToWb = 4;

  // ------------------------------------------------------------------------------------------
  // Per-hart state seen by every stage
  // ------------------------------------------------------------------------------------------
  logic  [NumHarts-1:0]             hart_rst;  // held in reset: its instructions are killed
  logic  [NumHarts-1:0]             hart_allow;  // hart state allows issue
  logic  [NumHarts-1:0]             hart_inflight;
  logic  [NumHarts-1:0]             hart_issued;
  logic  [NumHarts-1:0]             hart_lsu_wb;  // WB holds a sent memory operation
  logic  [NumHarts-1:0]             wb_flush_early_hart;  // WB flush known from registers
  logic  [NumHarts-1:0]             hart_retry;  // the hart's last commit was withdrawn: flush
  logic  [NumHarts-1:0]             ex_flush_hart;  // EX mispredict flushes RR and IS

  priv_e [NumHarts-1:0]             csr_priv;
  logic  [NumHarts-1:0][      31:0] csr_mtvec;
  logic  [NumHarts-1:0][      31:0] csr_mepc;
  logic  [NumHarts-1:0][      31:0] csr_rdata;
  logic  [NumHarts-1:0]             csr_irq_take;
  logic  [NumHarts-1:0][CauseW-1:0] csr_irq_cause;

  for (genvar h = 0; h < NumHarts; h++) begin : gen_hart_rst
    assign hart_rst[h] = hart_ctrl_i[h].rst_req;
  end

  // ------------------------------------------------------------------------------------------
  // Stage valid bits and registers
  // ------------------------------------------------------------------------------------------
  logic                      rr_valid_q;
  logic                      ex_valid_q;
  logic                      mem_valid_q;
  logic                      wb_valid_q;
  rr_stage_t                 rr_q;
  ex_stage_t                 ex_q;
  mem_stage_t                mem_q;
  wb_stage_t                 wb_q;
  logic       [        31:0] wb_mul_q;

  rr_stage_t                 rr_d;
  ex_stage_t                 ex_d;
  mem_stage_t                mem_d;
  wb_stage_t                 wb_d;

  // Trigger side-band of each stage, loaded with the stage register.
  trig_info_t                rr_trig_q;
  trig_info_t                ex_trig_q;
  trig_info_t                mem_trig_q;
  trig_info_t                wb_trig_q;
  trig_info_t                rr_trig_d;
  trig_info_t                ex_trig_d;
  trig_info_t                mem_trig_d;
  logic       [NumHarts-1:0] trig_skip;  // per hart: the next issue matches none

  // Kills: a stage's instruction is dropped when its hart is flushed by an older instruction
  // (WB for every stage, EX mispredict for RR and the issue entry) or held in reset. The early
  // kills leave out the WB flush that depends on the load-store response: they gate the EX
  // redirect (see idscp_cmp_ex) and the load-store request.
  logic                      issue_kill;
  logic                      rr_kill;
  logic                      ex_kill;
  logic                      ex_kill_early;
  logic                      mem_kill;
  logic                      mem_kill_early;

  // ------------------------------------------------------------------------------------------
  // IS: issue select
  // ------------------------------------------------------------------------------------------
  logic                      issue_valid;
  logic       [ HartIdW-1:0] issue_hart;
  logic                      div_hold;
  logic                      div_own_valid;
  logic       [ HartIdW-1:0] div_own_hart;
  logic       [NumHarts-1:0] hart_allow_issue;
  logic                      rr_late_we;  // the RR or EX instruction's result comes late
  logic                      ex_late_we;


  assign rr_late_we = issue_dec_of(rr_q.dec).late;
  assign ex_late_we = issue_dec_of(ex_q.dec).late;

  // Issue permission (idscp_cmp_kill): the hart state, not waiting for its own division, not
  // flushed by the early WB flush; the EX mispredict and the response-flush yield enter the
  // issue select separately.
  idscp_cmp_issue #(
      .NumHarts(NumHarts)
  ) u_issue (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .fe_valid_i     (fe_valid_i),
      .fe_insn_i      (fe_insn_i),
      .fe_pop_o       (fe_pop_o),
      .hart_allow_i   (hart_allow_issue),
      .hart_ex_flush_i(ex_flush_hart),
      .hart_lsu_wb_i  (hart_lsu_wb),
      .issue_hold_i   (div_hold),
      .div_owned_i    (div_own_valid),
      .issue_kill_i   (issue_kill),
      .rr_valid_i     (rr_valid_q),
      .rr_hart_i      (rr_q.hart),
      .rr_late_we_i   (rr_late_we),
      .rr_rd_i        (rr_q.dec.rd),
      .rr_pair_i      (rr_q.dec.pair),
      .ex_valid_i     (ex_valid_q),
      .ex_hart_i      (ex_q.hart),
      .ex_late_we_i   (ex_late_we),
      .ex_rd_i        (ex_q.dec.rd),
      .ex_pair_i      (ex_q.dec.pair),
      .issue_valid_o  (issue_valid),
      .issue_hart_o   (issue_hart),
      .rr_o           (rr_d)
  );

  // Trigger side-band into RR: the first instruction after a resume or step matches nothing.
  always_comb begin
    rr_trig_d.hit  = '0;
    rr_trig_d.skip = |(trig_skip & hart_issued);
  end

  // ------------------------------------------------------------------------------------------
  // RR and EX: register read, forwarding, execute, triggers, multiplier stage 1
  // ------------------------------------------------------------------------------------------
  logic [       31:0] rr_rs1_rf;
  logic [       31:0] rr_rs2_rf;
  logic [       31:0] rr_rs3_rf;
  logic               rr_rs1_perr;
  logic               rr_rs2_perr;
  logic               rr_rs3_perr;
  logic [       31:0] wb_rd_value;
  logic [       31:0] wb_rd_value_hi;
  logic               wb_rd_write;  // WB writes its destination if it commits
  logic               wb_rd_pair;
  logic               fwd_used_ex;
  logic               fwd_used_mem;
  logic               trig_fire;
  logic [NumTrig-1:0] rr_trig_hit;
  logic               rr_trig_dbg;
  logic [NumTrig-1:0] ex_trig_hit;
  logic               ex_trig_dbg;
  logic [       31:0] ex_addr;  // EX access address
  logic               ex_exc;  // the EX instruction carries an exception
  logic [       31:0] mem_mul_result;

  idscp_cmp_rr_ex #(
      .NumHarts(NumHarts)
  ) u_rr_ex (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .rr_i             (rr_q),
      .rr_trig_i        (rr_trig_q),
      .rs1_rf_i         (rr_rs1_rf),
      .rs1_perr_i       (rr_rs1_perr),
      .rs2_rf_i         (rr_rs2_rf),
      .rs2_perr_i       (rr_rs2_perr),
      .rs3_rf_i         (rr_rs3_rf),
      .rs3_perr_i       (rr_rs3_perr),
      .ex_valid_i       (ex_valid_q),
      .ex_i             (ex_q),
      .ex_trig_i        (ex_trig_q),
      .ex_kill_i        (ex_kill),
      .ex_kill_early_i  (ex_kill_early),
      .mem_valid_i      (mem_valid_q),
      .mem_hart_i       (mem_q.hart),
      .mem_rd_we_i      (mem_q.dec.rd_we),
      .mem_rd_i         (mem_q.dec.rd),
      .mem_pair_i       (mem_q.dec.pair),
      .mem_result_i     (mem_q.result),
      .mem_perr_i       (mem_q.perr),
      .wb_valid_i       (wb_valid_q),
      .wb_hart_i        (wb_q.hart),
      .wb_rd_we_i       (wb_rd_write),
      .wb_rd_i          (wb_q.dec.rd),
      .wb_pair_i        (wb_rd_pair),
      .wb_value_i       (wb_rd_value),
      .wb_value_hi_i    (wb_rd_value_hi),
      .ex_d_o           (ex_d),
      .ex_trig_d_o      (ex_trig_d),
      .fwd_used_ex_o    (fwd_used_ex),
      .fwd_used_mem_o   (fwd_used_mem),
      .mem_d_o          (mem_d),
      .mem_trig_d_o     (mem_trig_d),
      .mispredict_hart_o(ex_flush_hart),
      .redirect_o       (redirect_o[0]),
      .bp_update_o      (bp_update_o),
      .rr_trig_hit_i    (rr_trig_hit),
      .rr_trig_dbg_i    (rr_trig_dbg),
      .ex_addr_o        (ex_addr),
      .ex_exc_o         (ex_exc),
      .ex_trig_hit_i    (ex_trig_hit),
      .ex_trig_dbg_i    (ex_trig_dbg)
  );

  // Triggers: execute matches on the RR pc, load and store matches on the EX address (the
  // access's own exception or misalignment leaves nothing to match).
  idscp_cmp_trig #(
      .NumHarts(NumHarts)
  ) u_trig (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .trig_i     (trig_i),
      .rr_hart_i  (rr_q.hart),
      .rr_pc_i    (rr_q.pc),
      .rr_skip_i  (rr_trig_q.skip),
      .rr_hit_o   (rr_trig_hit),
      .rr_dbg_o   (rr_trig_dbg),
      .ex_hart_i  (ex_q.hart),
      .ex_check_i (ex_q.dec.is_lsu && !ex_exc && !ex_trig_q.skip),
      .ex_addr_i  (ex_addr),
      .ex_size_i  (ex_q.dec.lsu_size),
      .ex_op_i    (ex_q.dec.lsu_op),
      .ex_hit_o   (ex_trig_hit),
      .ex_dbg_o   (ex_trig_dbg),
      .fire_i     (trig_fire),
      .fire_hart_i(wb_q.hart),
      .fire_hits_i(wb_trig_q.hit),
      .trig_hit_o (trig_hit_o)
  );

  // Multiplier: stage 1 loads in EX, stage 2 result in MEM, registered into WB.
  idscp_cmp_mul u_mul (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .en_i    (ex_valid_q && ex_q.dec.is_mul),
      .op_i    (ex_q.dec.mul_op),
      .a_i     (ex_q.opa),
      .b_i     (ex_q.opb),
      .result_o(mem_mul_result)
  );

  // ------------------------------------------------------------------------------------------
  // Divider, shared, owned by one hart from issue until its result is written or it is killed
  // ------------------------------------------------------------------------------------------
  logic                div_start;
  logic                div_busy;
  logic                div_wb;  // the result is written in this cycle
  logic [        31:0] div_result;
  logic [        31:0] div_pc;
  logic [        31:0] div_insn;
  logic                div_rd_we;
  logic [RegAddrW-1:0] div_rd;
  logic                wb_commit;

  idscp_cmp_div_own #(
      .NumHarts (NumHarts),
      .IssueToWb(IssueToWb)
  ) u_div_own (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .hart_rst_i  (hart_rst),
      .claim_i     (issue_valid && rr_d.dec.is_div && !issue_kill),
      .claim_hart_i(issue_hart),
      .rr_div_i    (rr_valid_q && rr_q.dec.is_div),
      .rr_kill_i   (rr_kill),
      .ex_div_i    (ex_valid_q && ex_q.dec.is_div),
      .ex_kill_i   (ex_kill),
      .ex_ok_i     (!ex_q.exc.valid && !ex_q.perr),
      .ex_op_i     (ex_q.dec.div_op),
      .ex_a_i      (ex_q.opa),
      .ex_b_i      (ex_q.opb),
      .mem_div_i   (mem_valid_q && mem_q.dec.is_div),
      .mem_kill_i  (mem_kill),
      .wb_div_i    (wb_valid_q && wb_q.dec.is_div),
      .wb_commit_i (wb_commit),
      .wb_pc_i     (wb_q.pc),
      .wb_insn_i   (wb_q.insn_raw),
      .wb_rd_we_i  (wb_q.dec.rd_we),
      .wb_rd_i     (wb_q.dec.rd),
      .wb_valid_i  (wb_valid_q),
      .own_valid_o (div_own_valid),
      .own_hart_o  (div_own_hart),
      .start_o     (div_start),
      .busy_o      (div_busy),
      .hold_o      (div_hold),
      .div_wb_o    (div_wb),
      .result_o    (div_result),
      .pc_o        (div_pc),
      .insn_o      (div_insn),
      .rd_we_o     (div_rd_we),
      .rd_o        (div_rd)
  );

  logic unused_div_busy;
  assign unused_div_busy = div_busy;

  // ------------------------------------------------------------------------------------------
  // WB: commit, traps, CSRs, register write, trace
  // ------------------------------------------------------------------------------------------
  logic        wb_stop;
  logic        wb_dbg_halt;
  logic        wb_trap;
  logic        wb_replay;
  logic        wb_retry;
  logic        wb_redirect;
  logic [31:0] wb_redirect_pc;
  logic [31:0] wb_trap_cause;
  logic [31:0] wb_trap_tval;
  logic [31:0] wb_next_arch_pc;
  logic [31:0] wb_csr_wdata;
  logic        wb_csr_we;
  logic        wb_flush_early;

  idscp_cmp_wb #(
      .NumHarts(NumHarts)
  ) u_wb (
      .wb_valid_i     (wb_valid_q),
      .wb_i           (wb_q),
      .wb_mul_i       (wb_mul_q),
      .hart_rst_i     (hart_rst | hart_retry),
      .lsu_rsp_valid_i(lsu_rsp_valid_i),
      .lsu_rsp_i      (lsu_rsp_i),
      .csr_priv_i     (csr_priv),
      .csr_mtvec_i    (csr_mtvec),
      .csr_mepc_i     (csr_mepc),
      .csr_rdata_i    (csr_rdata),
      .csr_irq_take_i (csr_irq_take),
      .csr_irq_cause_i(csr_irq_cause),
      .commit_o       (wb_commit),
      .stop_o         (wb_stop),
      .dbg_halt_o     (wb_dbg_halt),
      .trap_o         (wb_trap),
      .replay_o       (wb_replay),
      .retry_o        (wb_retry),
      .flush_early_o  (wb_flush_early),
      .redirect_o     (wb_redirect),
      .redirect_pc_o  (wb_redirect_pc),
      .next_arch_pc_o (wb_next_arch_pc),
      .trap_cause_o   (wb_trap_cause),
      .trap_tval_o    (wb_trap_tval),
      .rd_write_o     (wb_rd_write),
      .rd_pair_o      (wb_rd_pair),
      .rd_value_o     (wb_rd_value),
      .rd_value_hi_o  (wb_rd_value_hi),
      .csr_we_o       (wb_csr_we),
      .csr_wdata_o    (wb_csr_wdata),
      .div_wb_i       (div_wb),
      .div_pc_i       (div_pc),
      .div_insn_i     (div_insn),
      .div_rd_we_i    (div_rd_we),
      .div_rd_i       (div_rd),
      .div_result_i   (div_result),
      .div_hart_i     (div_own_hart),
      .trace_o        (trace_o),
      .trace_hart_o   (trace_hart_o)
  );

  // ------------------------------------------------------------------------------------------
  // MEM: load-store request (from the MEM register) and the WB stage input
  // ------------------------------------------------------------------------------------------
  logic wb_flush_by_rsp;  // WB flushes by a decision the load-store response may make

  assign wb_flush_by_rsp = wb_replay || wb_trap || wb_redirect;

  idscp_cmp_mem #(
      .NumHarts(NumHarts)
  ) u_mem (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .mem_valid_i      (mem_valid_q),
      .mem_i            (mem_q),
      .mem_kill_i       (mem_kill),
      .mem_kill_early_i (mem_kill_early),
      .csr_priv_i       (csr_priv),
      .lsu_req_valid_o  (lsu_req_valid_o),
      .lsu_req_o        (lsu_req_o),
      .wb_o             (wb_d),
      .wb_valid_i       (wb_valid_q),
      .wb_hart_i        (wb_q.hart),
      .wb_lsu_sent_i    (wb_q.lsu_sent),
      .wb_flush_early_i (wb_flush_early),
      .wb_flush_by_rsp_i(wb_flush_by_rsp),
      .lsu_rsp_valid_i  (lsu_rsp_valid_i),
      .lsu_rsp_hart_i   (lsu_rsp_i.hart),
      .wb_pc_i          (wb_q.pc),
      .lsu_rsp_replay_i (lsu_rsp_i.replay),
      // WB's instruction of a hart in reset or retry is killed: it updates no record.
      .hart_rst_i       (hart_rst | hart_retry)
  );

  // Per-hart flushes and the kill of every stage's instruction.
  idscp_cmp_kill #(
      .NumHarts(NumHarts)
  ) u_kill (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .hart_rst_i           (hart_rst),
      .hart_allow_i         (hart_allow),
      .hart_retry_i         (hart_retry),
      .ex_flush_hart_i      (ex_flush_hart),
      .wb_flush_i           (wb_redirect || wb_stop || wb_dbg_halt),
      .wb_flush_early_i     (wb_flush_early),
      .issue_valid_i        (issue_valid),
      .issue_hart_i         (issue_hart),
      .rr_valid_i           (rr_valid_q),
      .rr_hart_i            (rr_q.hart),
      .ex_valid_i           (ex_valid_q),
      .ex_hart_i            (ex_q.hart),
      .mem_valid_i          (mem_valid_q),
      .mem_hart_i           (mem_q.hart),
      .wb_valid_i           (wb_valid_q),
      .wb_hart_i            (wb_q.hart),
      .wb_lsu_sent_i        (wb_q.lsu_sent),
      .div_own_valid_i      (div_own_valid),
      .div_own_hart_i       (div_own_hart),
      .wb_flush_early_hart_o(wb_flush_early_hart),
      .issue_kill_o         (issue_kill),
      .rr_kill_o            (rr_kill),
      .ex_kill_o            (ex_kill),
      .ex_kill_early_o      (ex_kill_early),
      .mem_kill_o           (mem_kill),
      .mem_kill_early_o     (mem_kill_early),
      .hart_inflight_o      (hart_inflight),
      .hart_issued_o        (hart_issued),
      .hart_lsu_wb_o        (hart_lsu_wb),
      .hart_allow_issue_o   (hart_allow_issue)
  );

  // Trigger hits reported to the debug module: the triggers whose action WB took (a debug
  // halt, or a breakpoint trap that no interrupt displaced).
  assign trig_fire = wb_dbg_halt || (wb_trap && !wb_trap_cause[31] && (wb_trig_q.hit != '0));

  // ------------------------------------------------------------------------------------------
  // Per-hart register files, CSRs and run state
  // ------------------------------------------------------------------------------------------
  logic [NumHarts-1:0]               scrub_req;  // register-file scrubber event requests
  logic [NumHarts-1:0][RegAddrW-1:0] scrub_reg;
  logic [NumHarts-1:0]               scrub_gnt;

  idscp_cmp_harts #(
      .NumHarts(NumHarts)
  ) u_harts (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .hart_ctrl_i     (hart_ctrl_i),
      .hart_status_o   (hart_status_o),
      .lsu_hart_idle_i (lsu_hart_idle_i),
      .lsu_unc_pend_i  (lsu_unc_pend_i),
      .lsu_unc_hold_o  (lsu_unc_hold_o),
      .fe_idle_i       (fe_idle_i),
      .lsu_wake_i      (lsu_wake_i),
      .irq_i           (irq_i),
      .rr_hart_i       (rr_q.hart),
      .rr_rs1_i        (rr_q.dec.rs1),
      .rr_rs2_i        (rr_q.dec.rs2),
      .rr_rs1_o        (rr_rs1_rf),
      .rr_rs1_perr_o   (rr_rs1_perr),
      .rr_rs2_o        (rr_rs2_rf),
      .rr_rs2_perr_o   (rr_rs2_perr),
      .rr_rs3_o        (rr_rs3_rf),
      .rr_rs3_perr_o   (rr_rs3_perr),
      .issued_i        (hart_issued),
      .issue_take_i    (hart_issued & {NumHarts{!issue_kill}}),
      .inflight_i      (hart_inflight),
      .issue_allow_o   (hart_allow),
      .trig_skip_o     (trig_skip),
      .sleep_o         (hart_sleep_o),
      .retry_o         (hart_retry),
      .wb_valid_i      (wb_valid_q),
      .wb_hart_i       (wb_q.hart),
      .wb_pc_i         (wb_q.pc),
      .wb_dec_i        (wb_q.dec),
      .wb_commit_i     (wb_commit),
      .wb_trap_i       (wb_trap),
      .wb_replay_i     (wb_replay),
      .wb_retry_i      (wb_retry),
      .wb_stop_i       (wb_stop),
      .wb_perr_reg_i   (wb_q.perr_reg),
      .wb_perr_two_i   (wb_q.perr_both),
      .wb_perr_reg2_i  (wb_q.perr_reg2),
      .wb_dbg_halt_i   (wb_dbg_halt),
      .wb_skip_i       (wb_trig_q.skip),
      .wb_next_pc_i    (wb_next_arch_pc),
      .wb_trap_cause_i (wb_trap_cause),
      .wb_trap_tval_i  (wb_trap_tval),
      .wb_rd_write_i   (wb_rd_write),
      .wb_rd_value_i   (wb_rd_value),
      .wb_rd_value_hi_i(wb_rd_value_hi),
      .wb_csr_we_i     (wb_csr_we),
      .wb_csr_wdata_i  (wb_csr_wdata),
      .div_wb_i        (div_wb),
      .div_hart_i      (div_own_hart),
      .div_rd_we_i     (div_rd_we),
      .div_rd_i        (div_rd),
      .div_result_i    (div_result),
      .csr_priv_o      (csr_priv),
      .csr_mtvec_o     (csr_mtvec),
      .csr_mepc_o      (csr_mepc),
      .csr_rdata_o     (csr_rdata),
      .csr_irq_take_o  (csr_irq_take),
      .csr_irq_cause_o (csr_irq_cause),
      .dbg_req_i       (dbg_req_i),
      .dbg_rsp_o       (dbg_rsp_o),
      .wb_redirect_i   (wb_redirect),
      .wb_redirect_pc_i(wb_redirect_pc),
      .redirect_o      (redirect_o[1]),
      .inj_i           (inj_i),
      .inj_done_o      (inj_done_o),
      .scrub_req_o     (scrub_req),
      .scrub_reg_o     (scrub_reg),
      .scrub_gnt_i     (scrub_gnt)
  );

  // ------------------------------------------------------------------------------------------
  // Stage registers
  // ------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rr_valid_q  <= 1'b0;
      ex_valid_q  <= 1'b0;
      mem_valid_q <= 1'b0;
      wb_valid_q  <= 1'b0;
    end else begin
      rr_valid_q  <= issue_valid && !issue_kill;
      ex_valid_q  <= rr_valid_q && !rr_kill;
      mem_valid_q <= ex_valid_q && !ex_kill;
      wb_valid_q  <= mem_valid_q && !mem_kill;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_valid) begin
      rr_q      <= rr_d;
      rr_trig_q <= rr_trig_d;
    end
    if (rr_valid_q) begin
      ex_q      <= ex_d;
      ex_trig_q <= ex_trig_d;
    end
    if (ex_valid_q) begin
      mem_q      <= mem_d;
      mem_trig_q <= mem_trig_d;
    end
    if (mem_valid_q) begin
      wb_q      <= wb_d;
      wb_trig_q <= mem_trig_q;
    end
    if (mem_valid_q && mem_q.dec.is_mul) begin
      wb_mul_q <= mem_mul_result;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Error event: register parity error of a read (WB first) or of a scrubber, registered once
  // ------------------------------------------------------------------------------------------
  idscp_cmp_perr_event #(
      .NumHarts(NumHarts)
  ) u_perr_event (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .stop_i     (wb_valid_q && wb_stop),
      .hart_i     (wb_q.hart),
      .pc_i       (wb_q.pc),
      .reg_i      (wb_q.perr_reg),
      .two_i      (wb_q.perr_both),
      .reg2_i     (wb_q.perr_reg2),
      .scrub_req_i(scrub_req),
      .scrub_reg_i(scrub_reg),
      .scrub_gnt_o(scrub_gnt),
      .err_o      (err_o)
  );

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
  // Scoreboard: a late result is never forwarded from EX or MEM.
  logic mem_late_we;

  assign mem_late_we = issue_dec_of(mem_q.dec).late;

  `IDSCP_ASSERT(NoLateFwdEx, rr_valid_q && fwd_used_ex |-> !ex_late_we || ex_kill || rr_kill)
  `IDSCP_ASSERT(NoLateFwdMem, rr_valid_q && fwd_used_mem |-> !mem_late_we || mem_kill || rr_kill)
  `IDSCP_ASSERT(DivStartHart, div_start |-> (div_own_hart == ex_q.hart))
  // Redirects and pops. A redirect index 0 of an instruction that the load-store response
  // kills is always overridden by redirect index 1 of the same hart.
  `IDSCP_ASSERT(
      Redirect0LateKillCovered,
      redirect_o[0].valid && ex_kill |-> redirect_o[1].valid && (redirect_o[1].hart == ex_q.hart))
  `IDSCP_ASSERT(PopMatchesIssue, issue_valid |-> ((fe_pop_o & hart_issued) != '0))
  `IDSCP_ASSERT(NoPopOfFlushedHart, (fe_pop_o & (ex_flush_hart | wb_flush_early_hart)) == '0)
  // Outputs known.
  `IDSCP_ASSERT_KNOWN(PopKnown, fe_pop_o)
  `IDSCP_ASSERT_KNOWN(Redirect0ValidKnown, redirect_o[0].valid)
  `IDSCP_ASSERT_KNOWN(Redirect1ValidKnown, redirect_o[1].valid)
  `IDSCP_ASSERT_KNOWN_IF(Redirect0Known, redirect_o[0], redirect_o[0].valid)
  `IDSCP_ASSERT_KNOWN_IF(Redirect1Known, redirect_o[1], redirect_o[1].valid)
  `IDSCP_ASSERT_KNOWN(BpUpdateValidKnown, bp_update_o.valid)
  `IDSCP_ASSERT_KNOWN_IF(BpUpdateKnown, bp_update_o, bp_update_o.valid)
  `IDSCP_ASSERT_KNOWN(SleepKnown, hart_sleep_o)
  `IDSCP_ASSERT_KNOWN(TraceValidKnown, trace_o.valid)
  `IDSCP_ASSERT_KNOWN_IF(TraceHartKnown, trace_hart_o, trace_o.valid)
  `IDSCP_ASSERT_KNOWN(ErrKnown, err_o)
  `IDSCP_ASSERT_KNOWN(StatusKnown, hart_status_o)
  `IDSCP_ASSERT_KNOWN(DbgRspKnown, dbg_rsp_o)
  `IDSCP_ASSERT_KNOWN(InjDoneKnown, inj_done_o)
  // The CSR write enable, formed without the load-store response, is the commit of the CSR
  // instruction.
  `IDSCP_ASSERT(CsrWeIsCommit, wb_csr_we == (wb_commit && wb_q.dec.is_csr && wb_q.dec.csr_write))
  `IDSCP_ASSERT(TrigHaltNotTrap, wb_dbg_halt |-> !wb_trap && !wb_commit && !wb_redirect)

endmodule
