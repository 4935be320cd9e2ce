// Peripheral crossbar: register-bus requesters to the register blocks.
//
// Requesters (index idscp_reg_pkg::PeriphReq*): control-core private port, compute load-store
// unit, AXI4 subordinate, debug module. Targets (PeriphTgt*): system control, hart run
// controller, context transfer queue, watchdog, error management unit, interrupt controller.
// A request is decoded on its peripheral offset. Per target a round-robin arbiter picks one
// requester and the request is registered in a one-entry slot toward the target (the slot
// reloads in the cycle it empties). The src kind is set by the port index, the hart index of
// the load-store unit's requests is forwarded, so targets enforce who may access. An absent
// target (TargetPresent) or an offset outside every block is answered by the crossbar with err
// one cycle after acceptance. Targets answer in order; a per-target FIFO of requester indices
// routes their responses back. Each requester port (idscp_periph_xbar_port) decides from flops
// whether its request must wait: an untagged requester has one request outstanding and gets
// its response combinationally from the target; a tagged one (TaggedReq) has up to 2^RegTagW,
// at most one per target, and gets its responses one per cycle from a response buffer.
// Every err response raises an ErrSrcPeriph event on that requester's event port.
// Latency: accept at cycle 0, target sees the request at cycle 1, response at cycle 2 or later
// (untagged) or 3 or later (tagged).
module idscp_periph_xbar
  import idscp_pkg::*;
  import idscp_reg_pkg::*;
#(
    parameter idscp_cfg_pkg::idscp_cfg_t Cfg = idscp_cfg_pkg::ServerMain,
    parameter logic [PeriphNumTgt-1:0] TargetPresent = 6'b00_0011,
    // Requesters that tag their requests (several outstanding); default: the control core
    parameter logic [PeriphNumReq-1:0] TaggedReq = 4'b0001
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,  // also sampled by assertions
    // verilator lint_on SYNCASYNCNET
    // Requester ports
    input logic [PeriphNumReq-1:0] req_valid_i,
    output logic [PeriphNumReq-1:0] req_ready_o,
    input idscp_reg_req_t [PeriphNumReq-1:0] req_i,
    input logic [PeriphNumReq-1:0][RegTagW-1:0] req_tag_i,  // returned with rsp
    output logic [PeriphNumReq-1:0] rsp_valid_o,
    output idscp_reg_rsp_t [PeriphNumReq-1:0] rsp_o,
    output logic [PeriphNumReq-1:0][RegTagW-1:0] rsp_tag_o,  // of the request answered
    // Target ports
    output logic [PeriphNumTgt-1:0] tgt_req_valid_o,
    input logic [PeriphNumTgt-1:0] tgt_req_ready_i,
    output idscp_reg_req_t [PeriphNumTgt-1:0] tgt_req_o,
    input logic [PeriphNumTgt-1:0] tgt_rsp_valid_i,
    input idscp_reg_rsp_t [PeriphNumTgt-1:0] tgt_rsp_i,
    // Error events: an err response to requester r, one cycle later
    output idscp_err_event_t [PeriphNumReq-1:0] err_event_o
);

  `include "idscp_assert.svh"

  localparam int unsigned NumReq = PeriphNumReq;
  localparam int unsigned NumTgt = PeriphNumTgt;
  localparam int unsigned ReqIdxW = $clog2(NumReq);
  localparam int unsigned FifoCntW = $clog2(NumReq + 1);
  // Destinations of a request: the targets, then the crossbar's own err answer.
  localparam int unsigned NumDst = NumTgt + 1;
  localparam int unsigned DstLocal = NumTgt;

  // Base and size of each target's window in the peripheral region, in target index order.
  localparam logic [NumTgt-1:0][15:0] TgtBase = {
    IntcBase, EmuBase, WdtBase, CtqBase, HrcBase, SysctrlBase
  };
  localparam logic [NumTgt-1:0][15:0] TgtMask = {
    16'(~(IntcSize - 1)),
    16'(~(EmuSize - 1)),
    16'(~(WdtSize - 1)),
    16'(~(CtqSize - 1)),
    16'(~(HrcSize - 1)),
    16'(~(SysctrlSize - 1))
  };
  // Requester kind forced per port.
  localparam idscp_src_kind_e [NumReq-1:0] PortKind = {SrcDebug, SrcAxiSub, SrcHart, SrcCtrl};

  `IDSCP_PARAM_CHECK(gen_cfg_check, idscp_cfg_pkg::cfg_is_legal(Cfg),
                     "idscp_periph_xbar: illegal configuration")
  `IDSCP_PARAM_CHECK(gen_ports_check, (NumReq == 4) && (NumTgt == 6),
                     "idscp_periph_xbar: the port lists assume 4 requesters and 6 targets")

  // ------------------------------------------------------------------------------------------
  // Requester side: decode and acceptance
  // ------------------------------------------------------------------------------------------
  logic           [NumReq-1:0]             in_region;  // address in the peripheral region
  logic           [NumReq-1:0][NumTgt-1:0] dec_hit;  // one-hot target decode
  logic           [NumReq-1:0]             dec_none;  // no present target claims it
  logic           [NumReq-1:0][NumDst-1:0] dst_free;  // from the port: need not wait for dst
  logic           [NumReq-1:0]             req_accept_local;
  logic           [NumReq-1:0][NumDst-1:0] accept_dst;  // one-hot destination accepted
  logic           [NumReq-1:0][NumTgt-1:0] gnt_req_tgt;  // requester r granted by target t
  logic           [NumReq-1:0]             local_err_q;  // crossbar answers err next cycle
  idscp_reg_req_t [NumReq-1:0]             req_fwd;  // request with forced src kind

  for (genvar r = 0; r < NumReq; r++) begin : gen_req_decode
    assign in_region[r] = (req_i[r].addr & ~PeriphMask) == PeriphBase;

    for (genvar t = 0; t < NumTgt; t++) begin : gen_tgt_decode
      assign dec_hit[r][t] = TargetPresent[t] && in_region[r] &&
                             ((req_i[r].addr[15:0] & TgtMask[t]) == TgtBase[t]);
    end

    assign dec_none[r] = !(|dec_hit[r]);

    always_comb begin
      req_fwd[r]          = req_i[r];
      req_fwd[r].src.kind = PortKind[r];
      if (PortKind[r] != SrcHart) begin
        req_fwd[r].src.hart = '0;
      end
    end

    // A request without a target is accepted as soon as it need not wait, and answered by
    // the crossbar in the next cycle.
    assign req_accept_local[r] = req_valid_i[r] && dec_none[r] && dst_free[r][DstLocal];
    assign accept_dst[r]       = {req_accept_local[r], gnt_req_tgt[r]};
    assign req_ready_o[r]      = (dec_none[r] && dst_free[r][DstLocal]) || (|gnt_req_tgt[r]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      local_err_q <= '0;
    end else begin
      local_err_q <= req_accept_local;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Target side: arbitration, request slot, order FIFO
  // ------------------------------------------------------------------------------------------
  logic [NumTgt-1:0][NumReq-1:0] tgt_rsp_owner;  // one-hot requester of a target response

  for (genvar t = 0; t < NumTgt; t++) begin : gen_tgt
    if (TargetPresent[t]) begin : gen_present
      logic                          slot_valid_q;
      idscp_reg_req_t                slot_q;
      logic                          slot_free;
      logic                          slot_load;
      logic           [  NumReq-1:0] arb_req;
      logic           [  NumReq-1:0] arb_gnt;
      logic           [ ReqIdxW-1:0] arb_gnt_idx;
      logic           [ ReqIdxW-1:0] order_head;  // requester of the oldest outstanding request
      logic                          order_valid;
      logic                          order_ready;
      logic           [FifoCntW-1:0] order_count;

      for (genvar r = 0; r < NumReq; r++) begin : gen_arb_req
        assign arb_req[r]        = req_valid_i[r] && dec_hit[r][t] && dst_free[r][t];
        assign gnt_req_tgt[r][t] = arb_gnt[r];
      end

      // The slot takes a new request when it is empty or the target takes the held one.
      assign slot_free = !slot_valid_q || tgt_req_ready_i[t];
      assign slot_load = slot_free && (|arb_req);

      idscp_arb_rr #(
          .N(NumReq)
      ) u_arb (
          .clk_i    (clk_i),
          .rst_ni   (rst_ni),
          .req_i    (arb_req & {NumReq{slot_free}}),
          .advance_i(slot_load),
          .gnt_o    (arb_gnt),
          .gnt_idx_o(arb_gnt_idx)
      );

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          slot_valid_q <= 1'b0;
        end else if (slot_load) begin
          slot_valid_q <= 1'b1;
        end else if (tgt_req_ready_i[t]) begin
          slot_valid_q <= 1'b0;
        end
      end

      // Request payload: datapath register, loaded with the granted request.
      always_ff @(posedge clk_i) begin
        if (slot_load) begin
          slot_q <= req_fwd[arb_gnt_idx];
        end
      end

      // Requester indices in acceptance order; the target answers in the same order. At most
      // NumReq entries, because each requester has at most one request outstanding here.
      idscp_fifo_sync #(
          .Width      (ReqIdxW),
          .Depth      (NumReq),
          .FallThrough(1'b0)
      ) u_order (
          .clk_i       (clk_i),
          .rst_ni      (rst_ni),
          .flush_i     (1'b0),
          .push_valid_i(slot_load),
          .push_ready_o(order_ready),
          .push_data_i (arb_gnt_idx),
          .pop_valid_o (order_valid),
          .pop_ready_i (tgt_rsp_valid_i[t]),
          .pop_data_o  (order_head),
          .count_o     (order_count)
      );

      assign tgt_rsp_owner[t]   = tgt_rsp_valid_i[t] ? (NumReq'(1) << order_head) : '0;
      assign tgt_req_valid_o[t] = slot_valid_q;
      assign tgt_req_o[t]       = slot_q;

      `IDSCP_ASSERT(OrderNoOverflow, slot_load |-> order_ready)
      `IDSCP_ASSERT(OrderCountBound, 32'(order_count) <= NumReq)
      `IDSCP_ASSERT(RspHasOwner, tgt_rsp_valid_i[t] |-> order_valid)
      `IDSCP_ASSERT(GrantOnlyFree, slot_load |-> dst_free[arb_gnt_idx][t])
      `IDSCP_ASSERT(ReqHeldToTarget,
                    (tgt_req_valid_o[t] && !tgt_req_ready_i[t]) |=> (tgt_req_valid_o[t] && $stable(
                        tgt_req_o[t]
                    )))
      `IDSCP_ASSERT_KNOWN_IF(TgtRspKnown, tgt_rsp_i[t], tgt_rsp_valid_i[t])
      `IDSCP_ASSERT_KNOWN(TgtReadyKnown, tgt_req_ready_i[t])
      `IDSCP_ASSERT_KNOWN(TgtRspValidKnown, tgt_rsp_valid_i[t])
    end else begin : gen_absent
      // No requester decodes to an absent target; its port is tied off.
      for (genvar r = 0; r < NumReq; r++) begin : gen_arb_req
        assign gnt_req_tgt[r][t] = 1'b0;
      end
      assign tgt_rsp_owner[t]   = '0;
      assign tgt_req_valid_o[t] = 1'b0;
      assign tgt_req_o[t]       = '0;

      logic unused_tgt;
      assign unused_tgt = tgt_req_ready_i[t] ^ tgt_rsp_valid_i[t] ^ (^tgt_rsp_i[t]);
    end
  end

  // ------------------------------------------------------------------------------------------
  // Requester ports: outstanding state, responses, error events
  // ------------------------------------------------------------------------------------------
  for (genvar r = 0; r < NumReq; r++) begin : gen_port
    logic           [NumDst-1:0] dst_rsp_valid;
    idscp_reg_rsp_t [NumDst-1:0] dst_rsp;

    // A target's response belongs to the requester at the head of its order FIFO.
    for (genvar t = 0; t < NumTgt; t++) begin : gen_dst_rsp
      assign dst_rsp_valid[t] = tgt_rsp_owner[t][r];
      assign dst_rsp[t]       = tgt_rsp_i[t];
    end
    assign dst_rsp_valid[DstLocal] = local_err_q[r];
    assign dst_rsp[DstLocal]       = '{rdata: '0, err: 1'b1};

    idscp_periph_xbar_port #(
        .Tagged(TaggedReq[r]),
        .NumDst(NumDst)
    ) u_port (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .req_tag_i      (req_tag_i[r]),
        .dst_free_o     (dst_free[r]),
        .accept_dst_i   (accept_dst[r]),
        .accept_addr_i  (req_i[r].addr),
        .accept_src_i   (req_fwd[r].src),
        .dst_rsp_valid_i(dst_rsp_valid),
        .dst_rsp_i      (dst_rsp),
        .rsp_valid_o    (rsp_valid_o[r]),
        .rsp_o          (rsp_o[r]),
        .rsp_tag_o      (rsp_tag_o[r]),
        .err_event_o    (err_event_o[r])
    );

    `IDSCP_ASSUME(ReqHeld,
                  (req_valid_i[r] && !req_ready_o[r]) |=> (!req_valid_i[r] || $stable(req_i[r])))
    `IDSCP_ASSERT(GrantOneHot, $onehot0(gnt_req_tgt[r]))
    `IDSCP_ASSERT(AcceptOneHot, $onehot0(accept_dst[r]))
    `IDSCP_ASSERT_KNOWN(ReqValidKnown, req_valid_i[r])
    `IDSCP_ASSERT_KNOWN_IF(ReqKnown, req_i[r], req_valid_i[r])
    `IDSCP_ASSERT_KNOWN_IF(ReqTagKnown, req_tag_i[r], req_valid_i[r])
  end

  `IDSCP_ASSERT_KNOWN(ReqReadyKnown, req_ready_o)
  `IDSCP_ASSERT_KNOWN(RspValidKnown, rsp_valid_o)
  `IDSCP_ASSERT_KNOWN(TgtReqValidKnown, tgt_req_valid_o)
  `IDSCP_ASSERT_KNOWN_IF(TgtReqKnown, tgt_req_o, |tgt_req_valid_o)

endmodule
