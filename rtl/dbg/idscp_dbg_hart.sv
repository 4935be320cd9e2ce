// Debug module hart controller: halt, resume and single step of one hart, and the owner of the
// hart's debug port between the debugger and the context channel.
//
// halt_set_i (a HALT write) makes a halt pending; halt_req is held until the hart reports
// halted, then the pending bit clears. resume_set_i of a hart halted for the debugger raises
// resume_req (with step = the hart's STEP bit at that moment) until halted falls. A halt
// pending while a resume is in progress waits for it. Abstract accesses come from the shared
// engine (abs_req_i and the payload, held until reg_ack).
// Context channel (HasCtx, compute harts): the channel takes the hart when its halt_req comes
// while the debugger has no halt pending, no resume and no abstract access in progress and the
// hart is not halted; it keeps it until the hart is not halted and the channel requests
// nothing (after its resume completed, or its halt request was withdrawn). While it owns the
// hart, dbg_req_o is ctx_req_i through a multiplexer whose select is a flop and ctx_rsp_o is
// dbg_rsp_i; otherwise ctx_rsp_o is idle and the debugger's requests, all from flops, pass.
module idscp_dbg_hart
  import idscp_pkg::*;
#(
    parameter bit HasCtx = 1'b0  // a compute hart with a context channel
) (
    input  logic                  clk_i,
    // verilator lint_off SYNCASYNCNET
    input  logic                  rst_ni,        // also sampled by assertions
    // verilator lint_on SYNCASYNCNET
    // Requests from the registers
    input  logic                  halt_set_i,    // HALT bit written 1 (not with RESUME)
    input  logic                  resume_set_i,  // RESUME bit written 1
    input  logic                  step_i,        // STEP bit of the hart
    // Abstract access (shared engine)
    input  logic                  abs_req_i,
    input  logic                  abs_we_i,
    input  logic           [ 5:0] abs_reg_i,
    input  logic           [31:0] abs_wdata_i,
    output logic                  abs_ack_o,     // reg_ack of the hart, for the debugger
    output logic           [31:0] abs_rdata_o,
    // State for the registers
    output logic                  halted_o,      // halted, and the debugger owns the hart
    output logic                  running_o,
    output logic                  halt_pend_o,
    output logic                  owned_o,       // the context channel owns the hart
    output logic                  avail_o,       // halted for the debugger, no resume pending
    // Context channel
    input  idscp_dbg_req_t        ctx_req_i,
    output idscp_dbg_rsp_t        ctx_rsp_o,
    // Hart
    output idscp_dbg_req_t        dbg_req_o,
    input  idscp_dbg_rsp_t        dbg_rsp_i
);

  `include "idscp_assert.svh"

  logic           halt_pend_q;
  logic           resume_q;
  logic           step_q;
  logic           owned_q;
  logic           halt_pend_d;
  logic           resume_d;
  logic           step_d;
  logic           owned_d;
  logic           resume_start;
  logic           take;
  logic           release_hart;
  idscp_dbg_req_t dreq;

  // ------------------------------------------------------------------------------------------
  // Debugger's requests
  // ------------------------------------------------------------------------------------------
  assign resume_start = resume_set_i && dbg_rsp_i.halted && !owned_q && !resume_q && !abs_req_i;

  always_comb begin : p_halt
    halt_pend_d = halt_pend_q;
    if (halt_set_i) begin
      halt_pend_d = 1'b1;
    end else if (dreq.halt_req && dbg_rsp_i.halted && !owned_q) begin
      halt_pend_d = 1'b0;
    end
  end

  always_comb begin : p_resume
    resume_d = resume_q;
    step_d   = step_q;
    if (resume_start) begin
      resume_d = 1'b1;
      step_d   = step_i;
    end else if (resume_q && !dbg_rsp_i.halted) begin
      resume_d = 1'b0;
    end
  end

  always_comb begin : p_dreq
    dreq            = DbgReqNone;
    dreq.halt_req   = halt_pend_q && !resume_q;
    dreq.resume_req = resume_q;
    dreq.step       = step_q;
    dreq.reg_req    = abs_req_i;
    dreq.reg_we     = abs_we_i;
    dreq.reg_addr   = abs_reg_i;
    dreq.reg_wdata  = abs_wdata_i;
  end

  // ------------------------------------------------------------------------------------------
  // Owner of the hart's port
  // ------------------------------------------------------------------------------------------
  if (HasCtx) begin : gen_ctx
    assign take = !owned_q && ctx_req_i.halt_req && !halt_pend_q && !resume_q && !abs_req_i &&
                  !dbg_rsp_i.halted;
    assign release_hart = owned_q && !dbg_rsp_i.halted && !ctx_req_i.halt_req &&
                          !ctx_req_i.resume_req && !ctx_req_i.reg_req;
  end else begin : gen_no_ctx
    assign take         = 1'b0;
    assign release_hart = 1'b0;
    logic unused_ctx;
    assign unused_ctx = ^ctx_req_i;
  end

  always_comb begin : p_owner
    owned_d = owned_q;
    if (take) begin
      owned_d = 1'b1;
    end else if (release_hart) begin
      owned_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_regs
    if (!rst_ni) begin
      halt_pend_q <= 1'b0;
      resume_q    <= 1'b0;
      step_q      <= 1'b0;
      owned_q     <= 1'b0;
    end else begin
      halt_pend_q <= halt_pend_d;
      resume_q    <= resume_d;
      step_q      <= step_d;
      owned_q     <= owned_d;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Port multiplexer and state
  // ------------------------------------------------------------------------------------------
  assign dbg_req_o = owned_q ? ctx_req_i : dreq;

  always_comb begin : p_ctx_rsp
    ctx_rsp_o = '0;
    if (owned_q) begin
      ctx_rsp_o = dbg_rsp_i;
    end
  end

  assign abs_ack_o   = dbg_rsp_i.reg_ack && !owned_q;
  assign abs_rdata_o = dbg_rsp_i.reg_rdata;
  assign halted_o    = dbg_rsp_i.halted && !owned_q;
  assign running_o   = dbg_rsp_i.running;
  assign halt_pend_o = halt_pend_q;
  assign owned_o     = owned_q;
  assign avail_o     = dbg_rsp_i.halted && !owned_q && !resume_q;

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
  `IDSCP_ASSERT(HaltResumeExclusive, !(dreq.halt_req && dreq.resume_req))
  `IDSCP_ASSERT(RegReqStartsHalted, (abs_req_i && !$past(abs_req_i)) |-> avail_o)
  `IDSCP_ASSERT(RegReqStable, (abs_req_i && !dbg_rsp_i.reg_ack) |=> (!abs_req_i || $stable
                              ({abs_we_i, abs_reg_i, abs_wdata_i})))
  `IDSCP_ASSERT(OwnerChangeIdle, (owned_q != $past(owned_q)) |-> !$past(abs_req_i))
  `IDSCP_ASSERT(NoAbsWhileOwned, owned_q |-> !abs_req_i)
  `IDSCP_ASSERT_KNOWN(DbgReqKnown, {dbg_req_o.halt_req, dbg_req_o.resume_req, dbg_req_o.reg_req})
  `IDSCP_ASSERT_KNOWN(OwnedKnown, owned_q)

endmodule
