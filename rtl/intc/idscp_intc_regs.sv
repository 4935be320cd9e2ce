// Interrupt controller registers: the register target (idscp_reg_target), the offset decode,
// the access rights, the configuration registers (priority, trigger, enables, threshold), the
// claim and completion of CLAIM accesses, the timer write port and the read multiplexer.
//
// Every access other than a CLAIM read is decoded in its accepting cycle and answered one cycle
// later from the target cell's flops; writes take effect at the end of the accepting cycle. A
// read of a CLAIM offset is held for two cycles (req_ready_o low) and then handed to the
// target: the context's registered best source, two selection stages behind, then describes
// the state of the accepting cycle, which holds the effect of every earlier access. The held
// claim re-checks that source on the current state (pending, enabled, above the threshold):
// a passed re-check returns {VALID = 1, ID} and claims it; a source withdrawn in the two
// cycles is tried once more two cycles later; otherwise the claim returns 0. A claim is
// answered 3 (or, on the retry, 5) cycles after acceptance. A CLAIM write by the own hart
// completes the source in ID. Decoding is by offset fields (region, group index, register).
module idscp_intc_regs
  import idscp_pkg::*;
  import idscp_reg_pkg::*;
  import idscp_intc_pkg::*;
#(
    parameter int unsigned NumSrc = 64,
    parameter int unsigned NumCtx = 5
) (
    input  logic                                            clk_i,
    // verilator lint_off SYNCASYNCNET
    input  logic                                            rst_ni,            // also sampled
    // verilator lint_on SYNCASYNCNET
    // Register target port
    input  logic                                            req_valid_i,
    output logic                                            req_ready_o,
    input  idscp_reg_req_t                                  req_i,
    output logic                                            rsp_valid_o,
    output idscp_reg_rsp_t                                  rsp_o,
    // Gateway and selection state
    input  logic           [     NumSrc-1:0]                pending_i,
    input  intc_best_t     [     NumCtx-1:0]                best_i,
    // Configuration
    output logic           [     NumSrc-1:0][IntcPrioW-1:0] prio_o,
    output logic           [     NumSrc-1:0]                edge_o,
    output logic           [     NumCtx-1:0][   NumSrc-1:0] enable_o,
    output logic           [     NumCtx-1:0][IntcPrioW-1:0] thresh_o,
    // Claim and completion of this cycle
    output logic                                            claim_valid_o,
    output logic           [IntcSrcIdxW-1:0]                claim_idx_o,
    output logic           [IntcCtxIdxW-1:0]                claim_ctx_o,
    output logic                                            complete_valid_o,
    output logic           [IntcSrcIdxW-1:0]                complete_idx_o,
    output logic           [IntcCtxIdxW-1:0]                complete_ctx_o,
    // Timer write port and read values
    output logic                                            tmr_wr_valid_o,
    output intc_tmr_reg_e                                   tmr_wr_sel_o,
    output logic           [IntcCtxIdxW-1:0]                tmr_wr_ctx_o,
    output logic           [           31:0]                tmr_wdata_o,
    output logic           [           31:0]                tmr_be_bits_o,
    input  logic           [           63:0]                mtime_i,
    input  logic           [     NumCtx-1:0][         63:0] mtimecmp_i,
    input  logic           [     NumCtx-1:0]                msip_i
);

  `include "idscp_assert.svh"

  localparam int unsigned OffsetW = 15;  // 32 KB block

  `IDSCP_PARAM_CHECK(gen_src_check, (NumSrc >= 1) && (NumSrc <= IntcMaxSrc),
                     "idscp_intc_regs: NumSrc must be 1 to 64")
  `IDSCP_PARAM_CHECK(gen_ctx_check, (NumCtx >= 2) && (NumCtx <= IntcCtxCount),
                     "idscp_intc_regs: NumCtx must be 2 to 5")

  localparam bit LayoutOk = (IntcSize == 32'h8000) && (IntcSrcBase == 16'h0000) &&
      (IntcSrcStride == 16'h0004) && (IntcSrcCount == IntcMaxSrc) &&
      (IntcPendingLoOffs == 16'h0100) && (IntcPendingHiOffs == 16'h0104) &&
      (IntcTriggerLoOffs == 16'h0108) && (IntcTriggerHiOffs == 16'h010C) &&
      (IntcCtxBase == 16'h1000) && (IntcCtxStride == 16'h0100) &&
      (IntcEnableLoOffs == 16'h0000) && (IntcEnableHiOffs == 16'h0004) &&
      (IntcThresholdOffs == 16'h0008) && (IntcClaimOffs == 16'h000C) &&
      (IntcMtimeLoOffs == 16'h4000) && (IntcMtimeHiOffs == 16'h4004) &&
      (IntcTmrBase == 16'h4100) && (IntcTmrStride == 16'h0010) &&
      (IntcMtimecmpLoOffs == 16'h0000) && (IntcMtimecmpHiOffs == 16'h0004) &&
      (IntcMsipOffs == 16'h0008) && (IntcCtxCount == IntcMaxCtx) &&
      (IntcTmrCount == IntcMaxCtx) && (IntcClaimValidLsb == 31) && (IntcClaimIdLsb == 0);

  `IDSCP_PARAM_CHECK(gen_layout_check, LayoutOk,
                     "idscp_intc_regs: the decode assumes the register layout of the page")

  typedef enum logic [3:0] {
    RegPrio,
    RegPendLo,
    RegPendHi,
    RegTrigLo,
    RegTrigHi,
    RegEnLo,
    RegEnHi,
    RegThresh,
    RegClaim,
    RegMtimeLo,
    RegMtimeHi,
    RegCmpLo,
    RegCmpHi,
    RegMsip,
    RegNone
  } intc_reg_e;

  // ------------------------------------------------------------------------------------------
  // Claim hold: a CLAIM read waits ClaimWait cycles in front of the register target
  // ------------------------------------------------------------------------------------------
  // Decided from the presented request's offset and direction only (the crossbar's slot
  // flops); its rights are checked by the normal decode when it is released.
  localparam logic [1:0] ClaimWait = 2'd1;  // hold cycles before the release cycle

  logic                             req_is_claim;
  logic                             hold_valid_q;
  logic                             hold_valid_d;
  idscp_reg_req_t                   hold_req_q;
  logic           [            1:0] hold_cnt_q;
  logic           [            1:0] hold_cnt_d;
  logic                             hold_retry_q;
  logic                             hold_retry_d;
  logic                             hold_accept;
  logic                             hold_release;
  logic           [IntcCtxIdxW-1:0] hold_ctx;
  logic                             hold_ctx_built;
  logic                             hold_withdrawn;
  logic                             tgt_req_valid;
  idscp_reg_req_t                   tgt_req;

  assign req_is_claim = !req_i.we && (req_i.addr[14:12] == 3'd1) && !req_i.addr[11] &&
                        (req_i.addr[7:2] == 6'h03);
  assign hold_accept = req_valid_i && !hold_valid_q && req_is_claim;

  // The retry decision: the held context's best source is valid but no longer eligible. While
  // the port is held only a level source can withdraw (completions by hart resets only add
  // eligible sources). From flops: the best source and the re-check of every context.
  assign hold_ctx = hold_req_q.addr[10:8];
  assign hold_ctx_built = (32'(hold_ctx) < NumCtx);

  always_comb begin
    hold_valid_d = hold_valid_q;
    hold_cnt_d   = hold_cnt_q;
    hold_retry_d = hold_retry_q;
    hold_release = 1'b0;
    if (hold_valid_q) begin
      if (hold_cnt_q != '0) begin
        hold_cnt_d = hold_cnt_q - 2'd1;
      end else if (!hold_retry_q && hold_withdrawn) begin
        hold_retry_d = 1'b1;
        hold_cnt_d   = ClaimWait;
      end else begin
        hold_release = 1'b1;
        hold_valid_d = 1'b0;
      end
    end else if (hold_accept) begin
      hold_valid_d = 1'b1;
      hold_cnt_d   = ClaimWait;
      hold_retry_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_valid_q <= 1'b0;
      hold_cnt_q   <= '0;
      hold_retry_q <= 1'b0;
    end else begin
      hold_valid_q <= hold_valid_d;
      hold_cnt_q   <= hold_cnt_d;
      hold_retry_q <= hold_retry_d;
    end
  end

  // Held request: datapath register loaded with the accepted claim.
  always_ff @(posedge clk_i) begin
    if (hold_accept) begin
      hold_req_q <= req_i;
    end
  end

  // The port takes nothing while a claim is held, so no access changes the state that the
  // claim's best source describes. The target's input is selected by a flop.
  assign req_ready_o   = !hold_valid_q;
  assign tgt_req_valid = hold_valid_q ? hold_release : (req_valid_i && !req_is_claim);
  assign tgt_req       = hold_valid_q ? hold_req_q : req_i;

  // ------------------------------------------------------------------------------------------
  // Register target
  // ------------------------------------------------------------------------------------------
  logic                     acc_valid;
  logic                     acc_we;
  logic       [OffsetW-1:0] acc_offset;
  logic       [       31:0] acc_wdata;
  logic       [       31:0] acc_be_bits;
  idscp_src_t               acc_src;
  logic                     acc_err;
  logic       [       31:0] acc_rdata;

  logic                     tgt_req_ready;  // constant 1

  idscp_reg_target #(
      .OffsetW(OffsetW)
  ) u_target (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_valid_i  (tgt_req_valid),
      .req_ready_o  (tgt_req_ready),
      .req_i        (tgt_req),
      .rsp_valid_o  (rsp_valid_o),
      .rsp_o        (rsp_o),
      .acc_valid_o  (acc_valid),
      .acc_we_o     (acc_we),
      .acc_offset_o (acc_offset),
      .acc_wdata_o  (acc_wdata),
      .acc_be_bits_o(acc_be_bits),
      .acc_src_o    (acc_src),
      .acc_err_i    (acc_err),
      .acc_rdata_i  (acc_rdata)
  );

  // ------------------------------------------------------------------------------------------
  // Offset decode: bits 14:12 the region, then the group index and the register
  // ------------------------------------------------------------------------------------------
  intc_reg_e                   reg_sel;
  logic      [IntcSrcIdxW-1:0] src_idx;  // PRIORITY index
  logic      [IntcCtxIdxW-1:0] ctx_idx;  // CTX and TMR group index
  logic                        src_built;
  logic                        ctx_built;

  always_comb begin
    reg_sel = RegNone;
    src_idx = acc_offset[7:2];
    ctx_idx = '0;
    unique case (acc_offset[14:12])
      3'd0: begin
        if (acc_offset[11:8] == 4'h0) begin
          reg_sel = RegPrio;
        end else if (acc_offset[11:4] == 8'h10) begin
          unique case (acc_offset[3:2])
            2'd0: reg_sel = RegPendLo;
            2'd1: reg_sel = RegPendHi;
            2'd2: reg_sel = RegTrigLo;
            default: reg_sel = RegTrigHi;
          endcase
        end
      end
      3'd1: begin
        ctx_idx = acc_offset[10:8];
        if (!acc_offset[11] && (acc_offset[7:4] == 4'h0) && (acc_offset[10:8] < 3'd5)) begin
          unique case (acc_offset[3:2])
            2'd0: reg_sel = RegEnLo;
            2'd1: reg_sel = RegEnHi;
            2'd2: reg_sel = RegThresh;
            default: reg_sel = RegClaim;
          endcase
        end
      end
      3'd4: begin
        ctx_idx = acc_offset[6:4];
        if (acc_offset[11:3] == 9'h000) begin
          reg_sel = acc_offset[2] ? RegMtimeHi : RegMtimeLo;
        end else if ((acc_offset[11:8] == 4'h1) && !acc_offset[7] && (acc_offset[6:4] < 3'd5)) begin
          unique case (acc_offset[3:2])
            2'd0: reg_sel = RegCmpLo;
            2'd1: reg_sel = RegCmpHi;
            2'd2: reg_sel = RegMsip;
            default: reg_sel = RegNone;
          endcase
        end
      end
      default: reg_sel = RegNone;
    endcase
  end

  logic [IntcCtxIdxW-1:0] ctx_sel;  // ctx_idx guarded: 0 for a context past NumCtx

  assign src_built = (32'(src_idx) < NumSrc);
  assign ctx_built = (32'(ctx_idx) < NumCtx);
  assign ctx_sel   = ctx_built ? ctx_idx : '0;

  // ------------------------------------------------------------------------------------------
  // Access rights
  // ------------------------------------------------------------------------------------------
  logic [7:0] kind_bit;  // one-hot requester kind, to match the generated masks
  logic       own;  // the requester is the hart of context ctx_idx
  logic       trusted;  // control core, AXI4 subordinate or debug module
  logic       allowed;

  assign kind_bit = 8'(1) << acc_src.kind;
  assign trusted  = (acc_src.kind == SrcCtrl) || (acc_src.kind == SrcAxiSub) ||
                    (acc_src.kind == SrcDebug);
  // A context past NumCtx has no own hart (its hart does not exist, whatever the request says).
  assign own      = ctx_built && ((ctx_idx == '0) ? (acc_src.kind == SrcCtrl) :
                    ((acc_src.kind == SrcHart) &&
                     (IntcCtxIdxW'(acc_src.hart) == ctx_idx - IntcCtxIdxW'(1))));

  always_comb begin
    unique case (reg_sel)
      RegPrio: allowed = |(kind_bit & (acc_we ? IntcPriorityWrSrcMask : IntcPriorityRdSrcMask));
      RegPendLo: allowed = !acc_we && |(kind_bit & IntcPendingLoRdSrcMask);
      RegPendHi: allowed = !acc_we && |(kind_bit & IntcPendingHiRdSrcMask);
      RegTrigLo: allowed = |(kind_bit & (acc_we ? IntcTriggerLoWrSrcMask : IntcTriggerLoRdSrcMask));
      RegTrigHi: allowed = |(kind_bit & (acc_we ? IntcTriggerHiWrSrcMask : IntcTriggerHiRdSrcMask));
      RegEnLo: allowed = trusted || own;
      RegEnHi: allowed = trusted || own;
      RegThresh: allowed = trusted || own;
      RegClaim: allowed = own;
      RegMtimeLo: allowed = |(kind_bit & (acc_we ? IntcMtimeLoWrSrcMask : IntcMtimeLoRdSrcMask));
      RegMtimeHi: allowed = |(kind_bit & (acc_we ? IntcMtimeHiWrSrcMask : IntcMtimeHiRdSrcMask));
      RegCmpLo: allowed = trusted || own;
      RegCmpHi: allowed = trusted || own;
      RegMsip: allowed = |(kind_bit & (acc_we ? IntcMsipWrSrcMask : IntcMsipRdSrcMask));
      default: allowed = 1'b0;
    endcase
  end

  // Unmapped offsets, writes to PENDING and requesters not allowed get err.
  assign acc_err = !allowed;

  logic acc_ok;
  logic wr_ok;

  assign acc_ok = acc_valid && allowed;
  assign wr_ok  = acc_ok && acc_we;

  // ------------------------------------------------------------------------------------------
  // Configuration registers
  // ------------------------------------------------------------------------------------------
  logic [IntcMaxSrc-1:0][ IntcPrioW-1:0] prio_q;
  logic [IntcMaxSrc-1:0]                 edge_q;
  logic [    NumCtx-1:0][IntcMaxSrc-1:0] enable_q;
  logic [    NumCtx-1:0][ IntcPrioW-1:0] thresh_q;
  logic [IntcMaxSrc-1:0]                 src_mask;  // configured sources

  assign src_mask = IntcMaxSrc'({NumSrc{1'b1}});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prio_q <= '0;
      edge_q <= '0;
    end else begin
      if (wr_ok && (reg_sel == RegPrio) && src_built) begin
        prio_q[src_idx] <= IntcPrioW
            '(reg_write_masked(32'(prio_q[src_idx]), acc_wdata, acc_be_bits, IntcPriorityWrMask));
      end
      if (wr_ok && (reg_sel == RegTrigLo)) begin
        edge_q[31:0] <= reg_write_masked(edge_q[31:0], acc_wdata, acc_be_bits,
                                         IntcTriggerLoWrMask & src_mask[31:0]);
      end
      if (wr_ok && (reg_sel == RegTrigHi)) begin
        edge_q[63:32] <= reg_write_masked(edge_q[63:32], acc_wdata, acc_be_bits,
                                          IntcTriggerHiWrMask & src_mask[63:32]);
      end
    end
  end

  for (genvar c = 0; c < NumCtx; c++) begin : gen_ctx_cfg
    logic ctx_wr;
    assign ctx_wr = wr_ok && (ctx_idx == IntcCtxIdxW'(c));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        enable_q[c] <= '0;
        thresh_q[c] <= '0;
      end else if (ctx_wr) begin
        if (reg_sel == RegEnLo) begin
          enable_q[c][31:0] <= reg_write_masked(enable_q[c][31:0], acc_wdata, acc_be_bits,
                                                IntcEnableLoWrMask & src_mask[31:0]);
        end
        if (reg_sel == RegEnHi) begin
          enable_q[c][63:32] <= reg_write_masked(enable_q[c][63:32], acc_wdata, acc_be_bits,
                                                 IntcEnableHiWrMask & src_mask[63:32]);
        end
        if (reg_sel == RegThresh) begin
          thresh_q[c] <= IntcPrioW
              '(reg_write_masked(32'(thresh_q[c]), acc_wdata, acc_be_bits, IntcThresholdWrMask));
        end
      end
    end

    assign enable_o[c] = enable_q[c][NumSrc-1:0];
    assign thresh_o[c] = thresh_q[c];
  end

  for (genvar s = 0; s < NumSrc; s++) begin : gen_src_cfg
    assign prio_o[s] = prio_q[s];
  end
  assign edge_o = edge_q[NumSrc-1:0];

  // ------------------------------------------------------------------------------------------
  // Claim re-check of every context, from flops, and the claim and completion of this cycle
  // ------------------------------------------------------------------------------------------
  logic [    IntcMaxSrc-1:0] pending_all;
  logic [        NumCtx-1:0] recheck;
  logic [2**IntcCtxIdxW-1:0] recheck_all;  // indexed by ctx_sel

  assign pending_all = IntcMaxSrc'(pending_i);

  for (genvar c = 0; c < NumCtx; c++) begin : gen_recheck
    assign recheck[c] = best_i[c].valid && pending_all[best_i[c].idx] &&
                        enable_q[c][best_i[c].idx] && (prio_q[best_i[c].idx] > thresh_q[c]);
  end

  assign recheck_all = (2 ** IntcCtxIdxW)'(recheck);

  logic [2**IntcCtxIdxW-1:0] best_valid_all;  // indexed by hold_ctx

  always_comb begin
    best_valid_all = '0;
    for (int unsigned c = 0; c < NumCtx; c++) begin
      best_valid_all[c] = best_i[c].valid;
    end
  end

  assign hold_withdrawn = hold_ctx_built && best_valid_all[hold_ctx] && !recheck_all[hold_ctx];

  logic                   claim_read;
  logic                   claim_ok;
  logic [IntcSrcIdxW-1:0] claim_idx;

  assign claim_read = acc_ok && !acc_we && (reg_sel == RegClaim) && ctx_built;
  assign claim_ok = claim_read && recheck_all[ctx_sel];
  assign claim_idx = best_i[ctx_sel].idx;

  assign claim_valid_o = claim_ok;
  assign claim_idx_o = claim_idx;
  assign claim_ctx_o = ctx_idx;
  assign complete_valid_o = wr_ok && (reg_sel == RegClaim) && ctx_built &&
                            acc_be_bits[IntcClaimIdLsb];
  assign complete_idx_o = acc_wdata[IntcClaimIdLsb+:IntcSrcIdxW];
  assign complete_ctx_o = ctx_idx;

  // ------------------------------------------------------------------------------------------
  // Timer write port
  // ------------------------------------------------------------------------------------------
  always_comb begin
    tmr_wr_sel_o = IntcTmrMtimeLo;
    unique case (reg_sel)
      RegMtimeHi: tmr_wr_sel_o = IntcTmrMtimeHi;
      RegCmpLo:   tmr_wr_sel_o = IntcTmrCmpLo;
      RegCmpHi:   tmr_wr_sel_o = IntcTmrCmpHi;
      RegMsip:    tmr_wr_sel_o = IntcTmrMsip;
      default:    tmr_wr_sel_o = IntcTmrMtimeLo;
    endcase
  end

  assign tmr_wr_valid_o = wr_ok && ((reg_sel == RegMtimeLo) || (reg_sel == RegMtimeHi) ||
                                    (((reg_sel == RegCmpLo) || (reg_sel == RegCmpHi) ||
                                      (reg_sel == RegMsip)) && ctx_built));
  assign tmr_wr_ctx_o = ctx_idx;
  assign tmr_wdata_o = acc_wdata;
  assign tmr_be_bits_o = acc_be_bits;

  // ------------------------------------------------------------------------------------------
  // Read multiplexer
  // ------------------------------------------------------------------------------------------
  logic [        NumCtx-1:0][63:0] cmp_all;
  logic [2**IntcCtxIdxW-1:0]       msip_all;  // indexed by ctx_sel
  logic [              31:0]       ctx_word;  // the context's register of CTX or TMR

  assign cmp_all  = mtimecmp_i;
  assign msip_all = (2 ** IntcCtxIdxW)'(msip_i);

  always_comb begin
    ctx_word = '0;
    unique case (reg_sel)
      RegEnLo:   ctx_word = enable_q[ctx_sel][31:0];
      RegEnHi:   ctx_word = enable_q[ctx_sel][63:32];
      RegThresh: ctx_word = 32'(thresh_q[ctx_sel]);
      RegClaim:  ctx_word = claim_ok ? ((32'd1 << IntcClaimValidLsb) | 32'(claim_idx)) : '0;
      RegCmpLo:  ctx_word = cmp_all[ctx_sel][31:0];
      RegCmpHi:  ctx_word = cmp_all[ctx_sel][63:32];
      RegMsip:   ctx_word = 32'(msip_all[ctx_sel]) << IntcMsipMsipLsb;
      default:   ctx_word = '0;
    endcase
    if (!ctx_built) begin
      ctx_word = '0;
    end
  end

  logic [IntcMaxSrc-1:0] edge_all;
  assign edge_all = edge_q;

  always_comb begin
    unique case (reg_sel)
      RegPrio:    acc_rdata = src_built ? 32'(prio_q[src_idx]) : '0;
      RegPendLo:  acc_rdata = pending_all[31:0];
      RegPendHi:  acc_rdata = pending_all[63:32];
      RegTrigLo:  acc_rdata = edge_all[31:0];
      RegTrigHi:  acc_rdata = edge_all[63:32];
      RegMtimeLo: acc_rdata = mtime_i[31:0];
      RegMtimeHi: acc_rdata = mtime_i[63:32];
      default:    acc_rdata = ctx_word;
    endcase
  end

  // Offset bits 1:0 are zero (word-aligned accesses); the target cell is always ready.
  logic unused_offset;
  assign unused_offset = ^{acc_offset[1:0], tgt_req_ready};

  `IDSCP_ASSERT(AtMostOneClaimOrComplete, !(claim_valid_o && complete_valid_o))
  logic claim_eligible;  // the claimed source is eligible for its context in the claim cycle
  assign claim_eligible = pending_all[claim_idx_o] && enable_q[ctx_sel][claim_idx_o] &&
                          (prio_q[claim_idx_o] > thresh_q[ctx_sel]);

  `IDSCP_ASSERT(ClaimWasEligible, claim_valid_o |-> claim_eligible)
  `IDSCP_ASSERT(ClaimCtxBuilt, claim_valid_o |-> (ctx_sel == claim_ctx_o))
  // A claim is performed only when released from the hold, and the hold is bounded.
  `IDSCP_ASSERT(ClaimOnlyReleased, claim_valid_o |-> hold_release)
  `IDSCP_ASSERT(ClaimHeldBounded, hold_valid_q |-> (hold_cnt_q <= ClaimWait))
  `IDSCP_ASSERT(HoldOnlyClaimRead,
                hold_valid_q |-> (!hold_req_q.we && hold_req_q.addr[3:2] == 2'd3))
  `IDSCP_ASSERT(NoReadyWhileHeld, hold_valid_q |-> !req_ready_o)
  `IDSCP_ASSERT(RspOneCycle, (req_valid_i && req_ready_o && !req_is_claim) |=> rsp_valid_o)
  `IDSCP_ASSERT(ClaimAnswered, hold_release |=> rsp_valid_o)
  `IDSCP_ASSERT_KNOWN(HoldValidKnown, hold_valid_q)
  `IDSCP_ASSERT_KNOWN_IF(ReqClaimKnown, req_is_claim, req_valid_i)
  `IDSCP_ASSERT_KNOWN(ClaimValidKnown, claim_valid_o)
  `IDSCP_ASSERT_KNOWN(CompleteValidKnown, complete_valid_o)
  `IDSCP_ASSERT_KNOWN(ConfigKnown, {prio_o, edge_o, enable_o, thresh_o})

endmodule
