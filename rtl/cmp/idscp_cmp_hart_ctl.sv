// Compute hart run state (one instance per hart).
//
// Holds what decides whether the hart may issue: WFI sleep, park after a load-store replay,
// retry after a withdrawn commit, stop after a register parity error, and the debug state
// (halt, resume, single step, abstract access to GPRs, pc, dcsr and CSRs while halted, halt by
// a trigger). A halt request already high when the hart leaves reset blocks its first issue.
// Keeps the architectural pc (updated by WB), the hart's status and its sleep request (from a
// flop, or the quiesce). Timing: every event from WB takes effect on the edge, so issue is
// blocked from the next cycle; WB has already flushed the hart's younger instructions, except
// after a retry, whose flush comes from retry_q (retry_o). An abstract register access is
// answered one cycle after its request (reg_ack), taken only while halted, once per request.
// Resume and a retry ask for a redirect to the pc (a halt or reset drops a retry). A parked
// hart keeps fetching. A single step lets one instruction issue, then waits until it commits,
// traps or stops; one killed, replayed or retried lets the next issue; a step of a stopped
// hart, or one whose instruction has not issued when a halt comes, ends at once, so every step
// ends halted. A halt request waits while an uncached access of the hart is performed but not
// yet taken by its re-issue (lsu_unc_pend_i); no uncached access starts while the hart halts
// (unc_hold_o). Interrupts are masked during a step unless dcsr.stepie is set. The trigger
// skip flag marks the first instruction issued after a resume and a replay's re-issue.
module idscp_cmp_hart_ctl
  import idscp_pkg::*;
  import idscp_cmp_pipe_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    // Hart run controller
    input idscp_hart_ctrl_t hart_ctrl_i,
    output idscp_hart_status_t hart_status_o,
    input logic lsu_idle_i,  // the load-store unit holds nothing of the hart
    input logic lsu_unc_pend_i,  // an uncached access of the hart awaits its re-issue
    output logic unc_hold_o,  // the hart halts: the load-store unit starts no uncached access
    // Events from WB and the pipeline
    input logic pc_we_i,  // a commit or trap: the next pc is pc_wdata_i
    input logic [31:0] pc_wdata_i,
    input logic wfi_i,  // WFI committed
    input logic park_i,  // load-store replay
    input logic stop_i,  // register parity error
    input logic irq_pending_i,  // mie & mip non-zero
    input logic lsu_wake_i,
    input logic inflight_i,  // an instruction of the hart is in the pipeline
    input logic issued_i,  // an instruction of the hart issued this cycle
    input logic issue_take_i,  // ... and was not killed in its issue cycle
    input logic fe_idle_i,  // the front end has no fetch of the hart in flight
    input logic trig_halt_i,  // WB: a trigger halts the hart before its instruction
    input logic retry_i,  // WB: the commit is withdrawn (load data unusable)
    output logic retry_o,  // flush the hart; its redirect to pc_q is pending
    input logic replay_skip_i,  // WB: a replay, or a retry of an instruction with the skip
    output logic trig_skip_o,  // the next issued instruction matches no trigger
    output logic irq_mask_o,  // a single step with dcsr.stepie = 0: take no interrupt
    // Issue permission and front end sleep
    output logic issue_allow_o,
    output logic sleep_o,
    // Debug
    input idscp_dbg_req_t dbg_req_i,
    output idscp_dbg_rsp_t dbg_rsp_o,
    output logic resume_req_o,  // redirect to resume_pc_o wanted
    output logic [31:0] resume_pc_o,
    input logic resume_gnt_i,
    output logic dbg_rf_active_o,  // the register file read port A is debug's
    output logic [RegAddrW-1:0] dbg_rf_addr_o,
    input logic [31:0] dbg_rf_rdata_i,
    output logic dbg_rf_we_o,
    output logic [31:0] dbg_rf_wdata_o,
    input logic [1:0] priv_i,  // the hart's privilege (dcsr.prv)
    output logic dbg_csr_active_o,  // halted: the CSR write port is debug's
    output logic [11:0] dbg_csr_addr_o,  // read address (combinational)
    input logic [31:0] dbg_csr_rdata_i,
    output logic dbg_csr_we_o,  // registered write, the cycle after the request
    output logic [11:0] dbg_csr_waddr_o,
    output logic [31:0] dbg_csr_wdata_o
);

  `include "idscp_assert.svh"

  // dcsr: xdebugver 15 (external debug of this project's own form), stepie, the halt cause.
  localparam logic [3:0] DcsrDebugVer = 4'd15;
  localparam int unsigned DcsrStepieBit = 11;
  localparam logic [2:0] CauseTrigger = 3'd2;
  localparam logic [2:0] CauseHaltReq = 3'd3;
  localparam logic [2:0] CauseStep = 3'd4;
  localparam logic [2:0] CauseStop = 3'd7;  // stopped by a register parity error

  typedef enum logic [2:0] {
    DbgRun     = 3'd0,
    DbgHalting = 3'd1,
    DbgHalted  = 3'd2,
    DbgResume  = 3'd3,
    DbgStep    = 3'd4,
    DbgStepRun = 3'd5
  } dbg_state_e;

  dbg_state_e        dbg_state_q;
  dbg_state_e        dbg_state_d;
  logic              step_q;
  logic              step_d;
  logic              wfi_q;
  logic              wfi_d;
  logic              park_q;
  logic              park_d;
  logic              stop_q;
  logic              stop_d;
  logic       [31:0] pc_q;
  logic       [31:0] pc_d;
  logic              reg_ack_q;
  logic              reg_ack_d;
  logic       [31:0] reg_rdata_q;
  logic       [31:0] reg_rdata_d;
  logic              skip_q;
  logic              skip_d;
  logic       [ 2:0] cause_q;  // dcsr.cause of the current or last halt
  logic       [ 2:0] cause_d;
  logic              sleep_q;  // WFI, stopped or halted (not parked)
  logic              sleep_d;
  logic              retry_q;  // a withdrawn commit waits for its redirect
  logic              retry_d;
  logic              stepie_q;  // dcsr.stepie: interrupts enabled during a single step
  logic              stepie_d;
  logic              reg_is_csr;
  logic              halt_start;  // the hart enters DbgHalting in this cycle

  logic              in_reset;
  logic              reg_take;
  logic              halted;
  logic              halt_take;  // a halt request stops issue now

  // A device or peripheral access already performed (or in flight) for the replayed
  // instruction is architectural only when that instruction retires: a halt then would let
  // the debugger resume elsewhere, and the access would have been performed for an
  // instruction that never executed. So a halt request waits while the load-store unit holds
  // such an access of the hart, and the hart runs on until its re-issue has taken the result
  // (an interrupt is never taken on that re-issue); the unit starts no new uncached access
  // while a halt is requested or in progress (unc_hold_o), so the wait ends. A stopped or
  // quiesced hart cannot re-issue and halts at once (its context is discarded by a restart).
  assign halt_take = dbg_req_i.halt_req && !(lsu_unc_pend_i && !stop_q && !hart_ctrl_i.quiesce_req);

  assign in_reset = hart_ctrl_i.rst_req;
  assign halted = (dbg_state_q == DbgHalted);

  // Debug state machine.
  always_comb begin
    dbg_state_d = dbg_state_q;
    step_d      = step_q;
    unique case (dbg_state_q)
      // Running; a halt request stops issue.
      DbgRun: begin
        if (halt_take) begin
          dbg_state_d = DbgHalting;
        end
      end
      // Issue stopped; halted once nothing of the hart is in flight.
      DbgHalting: begin
        if (!inflight_i && !trig_halt_i) begin
          dbg_state_d = DbgHalted;
        end
      end
      // Halted: abstract register access; resume (optionally for one step).
      DbgHalted: begin
        if (dbg_req_i.resume_req && !dbg_req_i.reg_req) begin
          dbg_state_d = DbgResume;
          step_d      = dbg_req_i.step;
        end
      end
      // Waiting for the redirect to the saved pc.
      DbgResume: begin
        if (resume_gnt_i) begin
          dbg_state_d = step_q ? DbgStep : DbgRun;
        end
      end
      // One instruction may issue. A stopped hart cannot issue: the step ends at once. A halt
      // request blocks the issue and ends the step too (the hart may wait here for a
      // load-store wake, a quiesce or a fetch).
      DbgStep: begin
        if (stop_q) begin
          dbg_state_d = DbgHalting;
        end else if (issued_i) begin
          dbg_state_d = DbgStepRun;
        end else if (halt_take) begin
          dbg_state_d = DbgHalting;
        end
      end
      // Issue stopped; halt once the stepped instruction commits, traps or stops the hart with
      // a parity error. If it is gone without any of these (killed at issue, replayed by the
      // load-store unit, retried), step again.
      DbgStepRun: begin
        if (pc_we_i || trig_halt_i || stop_i) begin
          dbg_state_d = DbgHalting;
        end else if (!inflight_i) begin
          dbg_state_d = DbgStep;
        end
      end
      default: begin
        dbg_state_d = DbgRun;
      end
    endcase
    // A trigger halt comes from WB for an instruction of a running or stepping hart.
    if (trig_halt_i && (dbg_state_q != DbgStepRun)) begin
      dbg_state_d = DbgHalting;
    end
    if (in_reset) begin
      dbg_state_d = DbgRun;
      step_d      = 1'b0;
    end
  end

  // Sleep, park and stop.
  always_comb begin
    wfi_d  = (wfi_q || wfi_i) && !irq_pending_i && !in_reset &&
             (dbg_state_q != DbgHalting) && !dbg_req_i.halt_req;
    park_d = (park_q || park_i) && !lsu_wake_i && !in_reset;
    stop_d = (stop_q || stop_i) && !in_reset;
  end

  // Retry: held until the redirect is granted; a halt (whose resume redirects to the same pc)
  // or a reset drops it.
  assign retry_d = !in_reset && (retry_i || (retry_q && !resume_gnt_i &&
                                             (dbg_state_q != DbgHalted)));

  // The front end's sleep request comes from a flop (it gates the fetch request, whose address
  // goes to the instruction memories): the next-state of the same terms.
  assign sleep_d = wfi_d || stop_d || (dbg_state_d == DbgHalted);

  // Halt cause, recorded as the hart starts to halt. A hart stopped by a parity error (or
  // stopping in this cycle) reports the stop whatever ended its run or step: it cannot run
  // again before a hart reset, which the debugger must know.
  assign halt_start = (dbg_state_d == DbgHalting) && (dbg_state_q != DbgHalting);

  always_comb begin
    cause_d = cause_q;
    if (stop_i || (stop_q && halt_start)) begin
      cause_d = CauseStop;
    end else if (trig_halt_i) begin
      cause_d = CauseTrigger;
    end else if ((dbg_state_q == DbgStepRun) && pc_we_i) begin
      cause_d = CauseStep;
    end else if (((dbg_state_q == DbgRun) || (dbg_state_q == DbgStep)) && halt_take) begin
      cause_d = CauseHaltReq;
    end
  end

  // dcsr.stepie, written by an abstract write of dcsr (the other fields ignore the write); kept
  // through a hart reset, like the rest of the debugger's settings.
  always_comb begin
    stepie_d = stepie_q;
    if (reg_take && dbg_req_i.reg_we && (dbg_req_i.reg_addr == DbgRegDcsr)) begin
      stepie_d = dbg_req_i.reg_wdata[DcsrStepieBit];
    end
  end

  // Interrupts masked while a step is in progress (its instruction issues in DbgStep and
  // reaches WB in DbgStepRun), unless stepie.
  assign irq_mask_o = ((dbg_state_q == DbgStep) || (dbg_state_q == DbgStepRun)) && !stepie_q;

  // Trigger skip: set by the resume, taken by the first instruction that issues. A replay sets
  // it for the re-issue: the replayed instruction matched no trigger at its first issue, and
  // its access may already be performed (an uncached one), so a trigger written meanwhile
  // must not trap or halt it before it retires. A retry restores the skip it carried.
  assign skip_d = !in_reset && ((resume_gnt_i && !retry_q) || replay_skip_i ||
                                (skip_q && !issue_take_i));

  // Architectural pc.
  always_comb begin
    pc_d = pc_q;
    if (in_reset) begin
      pc_d = hart_ctrl_i.boot_pc;
    end else if (pc_we_i) begin
      pc_d = pc_wdata_i;
    end else if (reg_take && dbg_req_i.reg_we && (dbg_req_i.reg_addr == DbgRegDpc)) begin
      pc_d = dbg_req_i.reg_wdata;
    end
  end

  // Abstract register access.
  assign reg_take = halted && dbg_req_i.reg_req && !reg_ack_q;

  always_comb begin
    reg_ack_d   = 1'b0;
    reg_rdata_d = reg_rdata_q;
    if (dbg_req_i.reg_req && !reg_ack_q) begin
      reg_ack_d   = 1'b1;
      reg_rdata_d = '0;
      if (reg_take && (dbg_req_i.reg_addr == DbgRegDpc)) begin
        reg_rdata_d = pc_q;
      end else if (reg_take && (dbg_req_i.reg_addr == DbgRegDcsr)) begin
        reg_rdata_d = {DcsrDebugVer, 16'b0, stepie_q, 2'b0, cause_q, 4'b0, priv_i};
      end else if (reg_take && reg_is_csr) begin
        reg_rdata_d = dbg_csr_rdata_i;
      end else if (reg_take && !dbg_req_i.reg_addr[5]) begin
        reg_rdata_d = dbg_rf_rdata_i;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dbg_state_q <= DbgRun;
      step_q      <= 1'b0;
      wfi_q       <= 1'b0;
      park_q      <= 1'b0;
      stop_q      <= 1'b0;
      pc_q        <= '0;
      reg_ack_q   <= 1'b0;
      reg_rdata_q <= '0;
      skip_q      <= 1'b0;
      cause_q     <= '0;
      sleep_q     <= 1'b0;
      retry_q     <= 1'b0;
      stepie_q    <= 1'b0;
    end else begin
      dbg_state_q <= dbg_state_d;
      step_q      <= step_d;
      wfi_q       <= wfi_d;
      park_q      <= park_d;
      stop_q      <= stop_d;
      pc_q        <= pc_d;
      reg_ack_q   <= reg_ack_d;
      reg_rdata_q <= reg_rdata_d;
      skip_q      <= skip_d;
      cause_q     <= cause_d;
      sleep_q     <= sleep_d;
      retry_q     <= retry_d;
      stepie_q    <= stepie_d;
    end
  end

  assign reg_is_csr = (dbg_req_i.reg_addr >= DbgRegCsrFirst) &&
                      (dbg_req_i.reg_addr <= DbgRegStdCsrLast);

  // A halted hart has nothing in WB: debug borrows its CSR port (dcsr writes are ignored).
  assign dbg_csr_active_o = halted;
  assign dbg_csr_addr_o = dbg_std_csr_addr(dbg_req_i.reg_addr);

  // An abstract CSR write takes effect in the cycle of its acknowledge, from registers: the
  // request port's delay then never reaches a CSR's next state (a 64-bit counter's carry
  // chain among them). The next request is taken one cycle later at the earliest, so it sees
  // the written value.
  logic        dbg_csr_we_q;
  logic [11:0] dbg_csr_waddr_q;
  logic [31:0] dbg_csr_wdata_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dbg_csr_we_q <= 1'b0;
    end else begin
      dbg_csr_we_q <= reg_take && dbg_req_i.reg_we && reg_is_csr && !in_reset;
    end
  end

  always_ff @(posedge clk_i) begin
    if (reg_take) begin
      dbg_csr_waddr_q <= dbg_csr_addr_o;
      dbg_csr_wdata_q <= dbg_req_i.reg_wdata;
    end
  end

  assign dbg_csr_we_o = dbg_csr_we_q;
  assign dbg_csr_waddr_o = dbg_csr_waddr_q;
  assign dbg_csr_wdata_o = dbg_csr_wdata_q;

  assign dbg_rf_active_o = halted;
  assign dbg_rf_addr_o = dbg_req_i.reg_addr[RegAddrW-1:0];
  assign dbg_rf_we_o = reg_take && dbg_req_i.reg_we && !dbg_req_i.reg_addr[5];
  assign dbg_rf_wdata_o = dbg_req_i.reg_wdata;

  // A retry's redirect is not asked for while the hart halts: the halt's resume goes to pc_q.
  assign resume_req_o = (dbg_state_q == DbgResume) ||
                        (retry_q && (dbg_state_q != DbgHalting) && (dbg_state_q != DbgHalted));
  assign retry_o = retry_q;
  assign trig_skip_o = skip_q;
  assign resume_pc_o = pc_q;

  assign issue_allow_o = !in_reset && !wfi_q && !park_q && !stop_q && !retry_q &&
                         !hart_ctrl_i.quiesce_req &&
                         ((dbg_state_q == DbgRun) || (dbg_state_q == DbgStep)) &&
                         !halt_take;

  assign unc_hold_o = dbg_req_i.halt_req || (dbg_state_q == DbgHalting);

  // A parked hart keeps fetching: only its issue waits for the load-store wake.
  assign sleep_o = sleep_q || hart_ctrl_i.quiesce_req;

  assign hart_status_o.quiesced = (hart_ctrl_i.quiesce_req || in_reset || stop_q || halted) &&
                                  !inflight_i && lsu_idle_i && fe_idle_i;
  assign hart_status_o.sleeping = wfi_q;
  assign hart_status_o.running = !in_reset && hart_ctrl_i.fetch_en && !stop_q && !halted;
  assign hart_status_o.halted = stop_q || halted;

  assign dbg_rsp_o.halted = halted;
  assign dbg_rsp_o.running = !in_reset && !halted && !stop_q;
  assign dbg_rsp_o.reg_ack = reg_ack_q;
  assign dbg_rsp_o.reg_rdata = reg_rdata_q;

  `IDSCP_ASSERT(NoIssueWhenStopped, stop_q |-> !issued_i)
  `IDSCP_ASSERT(NoIssueWhenParked, park_q |-> !issued_i)
  `IDSCP_ASSERT(NoIssueWhenHalted, halted |-> !issued_i)
  `IDSCP_ASSERT(NoIssueWhenRetry, retry_q |-> !issued_i)
  `IDSCP_ASSERT(RetryNotInResume, retry_q |-> (dbg_state_q != DbgResume))
  `IDSCP_ASSERT(RetryNotWithEvent, retry_i |-> !park_i && !stop_i && !trig_halt_i && !pc_we_i)
  `IDSCP_ASSERT(HaltedDrained, halted |-> !inflight_i)
  `IDSCP_ASSERT(TakeIsIssue, issue_take_i |-> issued_i)
  `IDSCP_ASSERT(TrigHaltRunning, trig_halt_i |-> !halted)
  `IDSCP_ASSERT(StepOneIssue, (dbg_state_q == DbgStepRun) |-> !issued_i)
  // A step always ends: a stopped hart does not stay in a step state, and a halt request
  // leaves DbgStep in the next cycle.
  `IDSCP_ASSERT(StepEndsWhenStopped,
                stop_q && (dbg_state_q == DbgStep) |=> (dbg_state_q != DbgStep))
  `IDSCP_ASSERT(StepHaltHonoured,
                halt_take && (dbg_state_q == DbgStep) |=> (dbg_state_q != DbgStep))
  // A halt waits only for a pending uncached access of a hart that can still re-issue it.
  `IDSCP_ASSERT(HaltWaitsForUnc, (dbg_req_i.halt_req && !halt_take) |-> (lsu_unc_pend_i && !stop_q))
  `IDSCP_ASSERT_KNOWN(IrqMaskKnown, irq_mask_o)
  `IDSCP_ASSERT(DbgCsrWriteHalted, dbg_csr_we_q |-> halted || in_reset)
  `IDSCP_ASSERT(SleepMatchesState, sleep_q == (wfi_q || stop_q || halted))
  `IDSCP_ASSERT_KNOWN(IssueAllowKnown, issue_allow_o)
  `IDSCP_ASSERT_KNOWN(SleepKnown, sleep_o)
  `IDSCP_ASSERT_KNOWN(StatusKnown, hart_status_o)
  `IDSCP_ASSERT_KNOWN(DbgRspKnown, dbg_rsp_o)

endmodule
