// Load-store unit cycle 0 and request stage.
//
// Cycle 0, combinational from the pipeline's memory-stage registers: region decode, the DTCM SC
// reservation check and the TCM compute data port request (valid and payload in the cycle of
// the request; not granted means withdrawn, the request stage answers replay). At the end of
// cycle 0 the request, its region, the TCM grant and the SC reservation result are registered
// (request stage rq_*, cycle 1) for the decisions and the response; the derived fields of the
// request stage (hart index forced into range, line, set, cancel, strobes and data) leave
// combinationally from those registers. An 8-byte TCM access is one request with all eight
// byte enables (an ITCM word, or a DTCM block that both DTCM banks serve in the same cycle).
// No handshake besides the TCM's ready. The TCM turn (idscp_lsu_tcm_turn) gates the request:
// while a hart's request to the same TCM waits for its turn, only the turn hart's request is
// presented; a request held back is answered like a refused one (replay, wake next cycle).
module idscp_lsu_front
  import idscp_pkg::*;
  import idscp_cmp_pkg::*;
  import idscp_lsu_pkg::*;
#(
    parameter idscp_cfg_pkg::idscp_cfg_t Cfg      = idscp_cfg_pkg::ServerMain,
    // Derived, do not override
    parameter int unsigned               NumHarts = Cfg.NumHarts,
    parameter int unsigned               IdxW     = 8,
    parameter int unsigned               HartW    = (NumHarts > 1) ? $clog2(NumHarts) : 1
) (
    input logic clk_i,
    input logic rst_ni,
    // Pipeline request (cycle 0)
    input logic lsu_req_valid_i,
    input lsu_req_t lsu_req_i,
    input logic [NumHarts-1:0] hart_cancel_i,
    // Reservations of the harts
    input logic [NumHarts-1:0] resv_valid_i,
    input logic [NumHarts-1:0][29:0] resv_addr_i,
    // TCM compute data port request
    output logic tcm_req_valid_o,
    input logic tcm_req_ready_i,
    output idscp_tcm_req_t tcm_req_o,
    // Cycle 0 decode
    output idscp_region_e req_region_o,
    output logic req_fence_o,  // FENCE or FENCE.I (no address)
    output logic req_tcm_gnt_o,  // the TCM took the request
    // Request stage (cycle 1)
    output logic rq_valid_o,
    output lsu_req_t rq_o,
    output idscp_region_e rq_region_o,
    output logic rq_tcm_gnt_o,
    output logic rq_resv_ok_o,  // DTCM SC: sent with a valid reservation
    output logic rq_resv_hazard_o,  // DTCM SC: held back behind the hart's LR or SC
    output logic [HartW-1:0] rq_h_o,  // hart index, forced into range
    output logic [LineAddrW-1:0] rq_line_o,
    output logic [IdxW-1:0] rq_set_o,
    output logic rq_cancel_o,  // cancelled hart, or a hart number out of range
    output logic [3:0] rq_word_be_o,
    output logic [31:0] rq_word_wdata_o,
    output logic [7:0] rq_block_be_o,  // byte enables within the 8-byte block
    output logic [63:0] rq_block_wdata_o  // store data lane-aligned in the block
);

  `include "idscp_assert.svh"

  logic rq_valid_q;
  lsu_req_t rq_q;
  idscp_region_e rq_region_q;
  logic rq_tcm_gnt_q;
  logic rq_resv_ok_q;
  logic rq_resv_hazard_q;

  // ------------------------------------------------------------------------------------------
  // Cycle 0: decode and TCM request
  // ------------------------------------------------------------------------------------------
  idscp_region_e req_region;
  logic req_fence;
  logic req_atomic;
  logic req_cancel;
  logic req_resv_ok;
  logic req_resv_hazard;
  logic req_tcm_try;
  logic req_tcm_want;  // the request would be presented, before the turn
  logic req_tcm_allow;  // the turn lets it be presented
  logic req_pass_ok;
  logic [7:0] req_block_be;
  logic [63:0] req_block_wdata;
  logic req_b2b;
  logic [HartW-1:0] req_h;
  logic req_h_ok;

  assign req_region = decode_region(lsu_req_i.addr, Cfg.ItcmBytes, Cfg.DtcmBytes);
  assign req_fence = (lsu_req_i.op == LsuFence) || (lsu_req_i.op == LsuFenceI);
  assign req_atomic     = (lsu_req_i.op == LsuLr) || (lsu_req_i.op == LsuSc) ||
                          (lsu_req_i.op == LsuAmo);
  // Hart-indexed state is read with an index forced into range; a request of a hart number past
  // NumHarts (excluded by an assertion) is treated as cancelled and has no side effect.
  assign req_h_ok = (32'(lsu_req_i.hart) < NumHarts);
  assign req_h = req_h_ok ? HartW'(lsu_req_i.hart) : '0;
  assign req_cancel = !req_h_ok || hart_cancel_i[req_h];
  assign req_resv_ok = resv_valid_i[req_h] && (resv_addr_i[req_h] == lsu_req_i.addr[31:2]);
  assign req_block_be = block_be(lsu_req_i.addr[2:0], lsu_req_i.size);
  assign req_block_wdata = block_wdata(lsu_req_i.wdata, lsu_req_i.wdata_hi, lsu_req_i.size);

  // A request of the hart whose previous request is in the request stage may be discarded
  // (that response may replay, fault or complete a FENCE.I, which the pipeline flushes the
  // request for; see idscp_lsu_decide). A load is sent anyway: a TCM read changes nothing, and
  // a discarded load's response is dropped in cycle 1. A write, SC or AMO sends no TCM request
  // (its write could not be withdrawn) and replays. The condition is registered state and the
  // request's operation only.
  assign req_b2b = rq_valid_q && (rq_q.hart == lsu_req_i.hart) && (lsu_req_i.op != LsuLoad);

  // The request stage's LR or SC of the same hart updates the reservation only at the end of
  // this cycle: a DTCM SC behind it is not sent and replays (wake in the next cycle).
  assign req_resv_hazard = rq_valid_q && (rq_q.hart == lsu_req_i.hart) &&
                           ((rq_q.op == LsuLr) || (rq_q.op == LsuSc));

  // An SC without its reservation, and atomics outside the DTCM, never reach the TCM.
  assign req_tcm_want = lsu_req_valid_i && !req_fence && !req_cancel && !req_b2b &&
                       ((req_region == RegionItcm) || (req_region == RegionDtcm)) &&
                       (!req_atomic || (req_region == RegionDtcm)) &&
                       ((lsu_req_i.op != LsuSc) || (req_resv_ok && !req_resv_hazard));
  assign req_tcm_try = req_tcm_want && req_tcm_allow;
  assign req_tcm_gnt_o = req_tcm_try && tcm_req_ready_i;

  // A grant passes the hart's turn unless the request stage holds a request of the same hart
  // that the TCM did not take: that request replays, so this younger one is discarded in
  // cycle 1 (registered state only).
  assign req_pass_ok = !(rq_valid_q && (rq_q.hart == lsu_req_i.hart) && !rq_tcm_gnt_q);

  idscp_lsu_tcm_turn #(
      .NumHarts(NumHarts)
  ) u_tcm_turn (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .hart_cancel_i(hart_cancel_i),
      .req_want_i   (req_tcm_want),
      .req_h_i      (req_h),
      .req_itcm_i   (req_region == RegionItcm),
      .req_gnt_i    (req_tcm_gnt_o),
      .req_pass_ok_i(req_pass_ok),
      .req_allow_o  (req_tcm_allow)
  );

  always_comb begin
    tcm_req_o          = '0;
    tcm_req_o.addr     = lsu_req_i.addr;
    tcm_req_o.we       = (lsu_req_i.op == LsuStore) || (lsu_req_i.op == LsuSc);
    tcm_req_o.be       = req_block_be;  // all eight for an 8-byte access
    tcm_req_o.wdata    = req_block_wdata;
    tcm_req_o.amo      = (lsu_req_i.op == LsuAmo) ? lsu_req_i.amo : AmoNone;
    tcm_req_o.src.kind = SrcHart;
    tcm_req_o.src.hart = lsu_req_i.hart;
  end

  assign tcm_req_valid_o = req_tcm_try;
  assign req_region_o    = req_region;
  assign req_fence_o     = req_fence;

  // ------------------------------------------------------------------------------------------
  // Request stage (cycle 1)
  // ------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rq_valid_q <= 1'b0;
    end else begin
      rq_valid_q <= lsu_req_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (lsu_req_valid_i) begin
      rq_q             <= lsu_req_i;
      rq_region_q      <= req_region;
      rq_tcm_gnt_q     <= req_tcm_gnt_o;
      rq_resv_ok_q     <= req_resv_ok;
      rq_resv_hazard_q <= req_resv_hazard;
    end
  end

  logic rq_h_ok;

  assign rq_h_ok          = (32'(rq_q.hart) < NumHarts);
  assign rq_h_o           = rq_h_ok ? HartW'(rq_q.hart) : '0;
  assign rq_line_o        = rq_q.addr[31:LineOffW];
  assign rq_set_o         = rq_q.addr[LineOffW+:IdxW];
  assign rq_cancel_o      = !rq_h_ok || hart_cancel_i[rq_h_o];
  assign rq_word_be_o     = word_be(rq_q.addr[1:0], rq_q.size);
  assign rq_word_wdata_o  = word_wdata(rq_q.wdata, rq_q.size);
  assign rq_block_be_o    = block_be(rq_q.addr[2:0], rq_q.size);
  assign rq_block_wdata_o = block_wdata(rq_q.wdata, rq_q.wdata_hi, rq_q.size);
  assign rq_valid_o       = rq_valid_q;
  assign rq_o             = rq_q;
  assign rq_region_o      = rq_region_q;
  assign rq_tcm_gnt_o     = rq_tcm_gnt_q;
  assign rq_resv_ok_o     = rq_resv_ok_q;
  assign rq_resv_hazard_o = rq_resv_hazard_q;

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
  `IDSCP_ASSERT(ReqHartInRange, lsu_req_valid_i |-> (32'(lsu_req_i.hart) < NumHarts))
  `IDSCP_ASSERT(TcmGntNeedsTry, req_tcm_gnt_o |-> tcm_req_valid_o)
  `IDSCP_ASSERT(TcmTryWanted, tcm_req_valid_o |-> req_tcm_want)
  `IDSCP_ASSERT_KNOWN(TcmReqValidKnown, tcm_req_valid_o)
  `IDSCP_ASSERT_KNOWN_IF(TcmReqKnown, tcm_req_o, tcm_req_valid_o)
  `IDSCP_ASSERT_KNOWN(RqValidKnown, rq_valid_o)

endmodule
