// Interrupt controller gateway: synchronizer, trigger, pending, deferred and in-service state of
// every source, and the context that claimed each source in service.
//
// The sources are synchronized by one idscp_sync_2ff (every bit an independent level; two to
// three cycles). Level source: pending is the synchronized level while the source is not in
// service, registered each cycle. Edge source: a rising edge of the synchronized level (against
// its registered copy) sets pending if the source is not in service, or deferred if it is;
// deferred becomes pending at completion; further edges merge. A claim (claim_valid_i, at most
// one per cycle) clears pending and sets in service with the claiming context; a completion by
// the claiming context (complete_valid_i), or hart_rst_i of the claiming hart, clears in
// service. Everything takes effect at the end of the cycle; pending_o is registered.
module idscp_intc_gateway
  import idscp_intc_pkg::*;
#(
    parameter int unsigned NumSrc   = 64,
    parameter int unsigned NumCtx   = 5,
    // Derived, do not override
    parameter int unsigned NumHarts = NumCtx - 1
) (
    input  logic                   clk_i,
    // verilator lint_off SYNCASYNCNET
    input  logic                   rst_ni,            // also sampled by assertions
    // verilator lint_on SYNCASYNCNET
    // Sources (asynchronous) and their trigger type
    input  logic [     NumSrc-1:0] irq_src_i,
    input  logic [     NumSrc-1:0] edge_i,            // 1: rising edge, 0: level
    // Claim and completion of this cycle
    input  logic                   claim_valid_i,
    input  logic [IntcSrcIdxW-1:0] claim_idx_i,
    input  logic [IntcCtxIdxW-1:0] claim_ctx_i,
    input  logic                   complete_valid_i,
    input  logic [IntcSrcIdxW-1:0] complete_idx_i,
    input  logic [IntcCtxIdxW-1:0] complete_ctx_i,
    // Compute hart resets: complete the sources their contexts claimed
    input  logic [   NumHarts-1:0] hart_rst_i,
    // State
    output logic [     NumSrc-1:0] pending_o,
    output logic [     NumSrc-1:0] in_service_o
);

  `include "idscp_assert.svh"

  `IDSCP_PARAM_CHECK(gen_src_check, (NumSrc >= 1) && (NumSrc <= IntcMaxSrc),
                     "idscp_intc_gateway: NumSrc must be 1 to 64")
  `IDSCP_PARAM_CHECK(gen_ctx_check,
                     (NumCtx >= 2) && (NumCtx <= IntcMaxCtx) && (NumHarts == NumCtx - 1),
                     "idscp_intc_gateway: NumCtx must be 2 to 5")

  logic [NumSrc-1:0] level;
  logic [NumSrc-1:0] level_q;
  logic [NumSrc-1:0] pending_q;
  logic [NumSrc-1:0] deferred_q;
  logic [NumSrc-1:0] in_service_q;
  logic [NumSrc-1:0][IntcCtxIdxW-1:0] claimer_q;
  logic [2**IntcCtxIdxW-1:0] ctx_rst;  // per context index: its hart is held in reset

  idscp_sync_2ff #(
      .Width   (NumSrc),
      .ResetVal('0)
  ) u_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (irq_src_i),
      .q_o   (level)
  );

  // Context 0 is the control core, which is not reset by the hart run controller.
  always_comb begin
    ctx_rst = '0;
    for (int unsigned h = 0; h < NumHarts; h++) begin
      ctx_rst[h+1] = hart_rst_i[h];
    end
  end

  for (genvar s = 0; s < NumSrc; s++) begin : gen_src
    logic rise;
    logic claim;
    logic complete;
    logic in_service_d;
    logic pending_d;
    logic deferred_d;

    assign rise = level[s] && !level_q[s];
    assign claim = claim_valid_i && (claim_idx_i == IntcSrcIdxW'(s));
    // ctx_rst covers every value of claimer_q; entries past NumCtx are 0.
    assign complete = in_service_q[s] &&
                      ((complete_valid_i && (complete_idx_i == IntcSrcIdxW'(s)) &&
                        (complete_ctx_i == claimer_q[s])) ||
                       ctx_rst[claimer_q[s]]);

    always_comb begin
      in_service_d = in_service_q[s];
      if (claim) begin
        in_service_d = 1'b1;
      end else if (complete) begin
        in_service_d = 1'b0;
      end
    end

    // Pending and deferred: level sources follow the level, edge sources remember edges.
    always_comb begin
      pending_d  = pending_q[s];
      deferred_d = deferred_q[s];
      if (!edge_i[s]) begin
        pending_d  = level[s] && !in_service_d;
        deferred_d = 1'b0;
      end else if (claim) begin
        pending_d  = 1'b0;
        deferred_d = rise;
      end else if (complete) begin
        pending_d  = deferred_q[s] || rise;
        deferred_d = 1'b0;
      end else if (rise) begin
        pending_d  = !in_service_q[s] || pending_q[s];
        deferred_d = in_service_q[s];
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        level_q[s]      <= 1'b0;
        pending_q[s]    <= 1'b0;
        deferred_q[s]   <= 1'b0;
        in_service_q[s] <= 1'b0;
        claimer_q[s]    <= '0;
      end else begin
        level_q[s]      <= level[s];
        pending_q[s]    <= pending_d;
        deferred_q[s]   <= deferred_d;
        in_service_q[s] <= in_service_d;
        if (claim) begin
          claimer_q[s] <= claim_ctx_i;
        end
      end
    end

    `IDSCP_ASSERT(NotPendingInService, !(pending_q[s] && in_service_q[s]))
    `IDSCP_ASSERT(DeferredOnlyInService, deferred_q[s] |-> in_service_q[s])
    `IDSCP_ASSERT(ClaimerInRange, in_service_q[s] |-> (32'(claimer_q[s]) < NumCtx))
    `IDSCP_ASSERT(ClaimOnlyPending, claim |-> pending_q[s])
  end

  assign pending_o    = pending_q;
  assign in_service_o = in_service_q;

  `IDSCP_ASSERT_KNOWN(ClaimValidKnown, claim_valid_i)
  `IDSCP_ASSERT_KNOWN_IF(ClaimKnown, {claim_idx_i, claim_ctx_i}, claim_valid_i)
  `IDSCP_ASSERT_KNOWN(CompleteValidKnown, complete_valid_i)
  `IDSCP_ASSERT_KNOWN_IF(CompleteKnown, {complete_idx_i, complete_ctx_i}, complete_valid_i)
  `IDSCP_ASSERT(ClaimInRange,
                claim_valid_i |-> ((32'(claim_idx_i) < NumSrc) && (32'(claim_ctx_i) < NumCtx)))
  `IDSCP_ASSERT_KNOWN(PendingKnown, pending_o)
  `IDSCP_ASSERT_KNOWN(EdgeKnown, edge_i)
  `IDSCP_ASSERT_KNOWN(HartRstKnown, hart_rst_i)

endmodule
