// Watchdog, core-domain register interface: offset decode, access-rights check (requester
// kind, own hart, kick key and byte enables), the source side of the request crossing, the
// response and the access-event output.
//
// Handshake: req_ready_o comes from a flop; it is high while no access is in progress and the
// request handshake is idle (or given up), low from the accepting cycle until the cycle after
// the response. A refused access, a KICK read by the control core, a HEARTBEAT read by its own
// hart and a crossing access while the always-on side is unavailable are answered here, one
// cycle after acceptance; every other access is handed to the request handshake in the
// accepting cycle and answered two cycles after the response handshake delivers the always-on
// result: the result is held one cycle and given only if the always-on side is still up
// (if_up_i), otherwise the access is answered as unavailable, so a result launched as the
// always-on reset asserts is never given. The unit waits at most WdtAonTimeout cycles for the
// always-on side: a waiting access is answered with err when the always-on reset is seen
// (if_up_i low) or at the time-out, and after a time-out the side counts as unavailable until
// the request handshake is idle again. A response that no access waits for is dropped. Every
// err answer also raises err_access_o, a single-cycle event from flops in the cycle of the
// response. if_up_i and the handshake outputs read here change only on clk_i edges (the
// interface reset is asserted and released on clk_i edges).
module idscp_wdt_regif
  import idscp_pkg::*;
  import idscp_reg_pkg::*;
  import idscp_wdt_pkg::*;
#(
    parameter int unsigned NumHarts = 4
) (
    input  logic             clk_i,            // clk_core
    // verilator lint_off SYNCASYNCNET
    input  logic             rst_ni,           // core reset, also sampled by assertions
    // verilator lint_on SYNCASYNCNET
    // Register target port
    input  logic             req_valid_i,
    output logic             req_ready_o,
    input  idscp_reg_req_t   req_i,
    output logic             rsp_valid_o,
    output idscp_reg_rsp_t   rsp_o,
    // Request handshake, source side
    output logic             aon_req_valid_o,
    input  logic             aon_req_ready_i,
    output wdt_aon_req_t     aon_req_o,
    // Response handshake, destination side (always taken)
    input  logic             aon_rsp_valid_i,
    input  wdt_aon_rsp_t     aon_rsp_i,
    // The interface reset, a clk_i level: low while the always-on side is in reset
    input  logic             if_up_i,
    // Refused-access event
    output idscp_err_event_t err_access_o
);

  `include "idscp_assert.svh"

  `IDSCP_PARAM_CHECK(gen_harts_check, (NumHarts >= 1) && (NumHarts <= WdtHeartbeatCount),
                     "idscp_wdt_regif: NumHarts must be 1 to 4")
  localparam bit LayoutOk = (WdtHeartbeatBase == 16'h0020) && (WdtHeartbeatStride == 16'h0004) &&
                            (WdtHeartbeatCount == 4);

  `IDSCP_PARAM_CHECK(gen_layout_check, LayoutOk,
                     "idscp_wdt_regif: the decode assumes four heartbeat words at 0x020")

  // ------------------------------------------------------------------------------------------
  // Offset decode
  // ------------------------------------------------------------------------------------------
  logic     [11:0] offset;
  logic            mapped;
  wdt_reg_e        sel;
  logic     [ 1:0] beat_idx;
  logic     [ 7:0] kind_bit;  // one-hot requester kind, to match the generated masks

  assign offset   = req_i.addr[11:0];
  assign beat_idx = offset[3:2];
  assign kind_bit = 8'(1) << req_i.src.kind;

  always_comb begin
    mapped = 1'b1;
    sel    = WdtRegCtrl;
    if (offset[11:4] == WdtHeartbeatBase[11:4]) begin
      sel = WdtRegHeartbeat;
    end else begin
      unique case ({
        4'h0, offset
      })
        WdtCtrlOffs:        sel = WdtRegCtrl;
        WdtTimeoutOffs:     sel = WdtRegTimeout;
        WdtSecondStageOffs: sel = WdtRegSecond;
        WdtKickOffs:        sel = WdtRegKick;
        WdtStatusOffs:      sel = WdtRegStatus;
        WdtCountOffs:       sel = WdtRegCount;
        WdtWindowOffs:      sel = WdtRegWindow;
        default:            mapped = 1'b0;
      endcase
    end
  end

  // ------------------------------------------------------------------------------------------
  // Rights check: to_aon (performed in clk_aon), or answer here with or without err
  // ------------------------------------------------------------------------------------------
  logic     rd_ok;
  logic     wr_ok;
  logic     own_hart;
  logic     key_ok;
  logic     to_aon;
  logic     refuse;
  wdt_log_e refuse_log;

  always_comb begin
    unique case (sel)
      WdtRegCtrl: begin
        rd_ok = |(kind_bit & WdtCtrlRdSrcMask);
        wr_ok = |(kind_bit & WdtCtrlWrSrcMask);
      end
      WdtRegTimeout: begin
        rd_ok = |(kind_bit & WdtTimeoutRdSrcMask);
        wr_ok = |(kind_bit & WdtTimeoutWrSrcMask);
      end
      WdtRegSecond: begin
        rd_ok = |(kind_bit & WdtSecondStageRdSrcMask);
        wr_ok = |(kind_bit & WdtSecondStageWrSrcMask);
      end
      WdtRegWindow: begin
        rd_ok = |(kind_bit & WdtWindowRdSrcMask);
        wr_ok = |(kind_bit & WdtWindowWrSrcMask);
      end
      WdtRegStatus: begin
        rd_ok = |(kind_bit & WdtStatusRdSrcMask);
        wr_ok = |(kind_bit & WdtStatusWrSrcMask);
      end
      WdtRegCount: begin
        rd_ok = |(kind_bit & WdtCountRdSrcMask);
        wr_ok = 1'b0;  // all fields read only
      end
      default: begin
        rd_ok = 1'b0;
        wr_ok = 1'b0;
      end
    endcase
  end

  // The own hart of HEARTBEAT[i] is SrcHart with hart index i; slots past NumHarts have none.
  assign own_hart = (req_i.src.kind == SrcHart) && (req_i.src.hart == beat_idx) &&
                    (32'(beat_idx) < NumHarts);
  assign key_ok = (req_i.src.kind == SrcCtrl) && (req_i.be == 4'hF) && (req_i.wdata == WdtKickKey);

  always_comb begin
    to_aon     = 1'b0;
    refuse     = 1'b0;
    refuse_log = WdtLogNone;
    if (!mapped) begin
      refuse     = 1'b1;
      refuse_log = WdtLogOtherRefused;
    end else if (sel == WdtRegKick) begin
      // A write with the key is a kick; a read by the control core reads zero here.
      to_aon     = req_i.we && key_ok;
      refuse     = req_i.we ? !key_ok : (req_i.src.kind != SrcCtrl);
      refuse_log = refuse ? WdtLogKickRefused : WdtLogNone;
    end else if (sel == WdtRegHeartbeat) begin
      // A write by the own hart crosses; its read reads zero here.
      to_aon     = req_i.we && own_hart;
      refuse     = !own_hart;
      refuse_log = refuse ? WdtLogBeatRefused : WdtLogNone;
    end else begin
      to_aon     = req_i.we ? wr_ok : rd_ok;
      refuse     = !to_aon;
      refuse_log = refuse ? WdtLogOtherRefused : WdtLogNone;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Availability of the always-on side: reset seen, or a wait given up
  // ------------------------------------------------------------------------------------------
  // lost_q: a wait for the always-on side timed out while the request handshake was busy (its
  // clock stopped, or a request that cannot cross); cleared once the handshake is idle, which
  // is after the late answer of that access has arrived (the always-on side launches its
  // answer on the edge that acknowledges the request, before the four-phase return).
  logic                      unavail;
  logic                      lost_q;
  logic                      lost_d;
  logic                      tmo_count;
  logic                      tmo_expired;
  logic [WdtAonTimeoutW-1:0] tmo_q;
  logic [WdtAonTimeoutW-1:0] tmo_d;

  assign unavail = !if_up_i || lost_q;

  // ------------------------------------------------------------------------------------------
  // Access state
  // ------------------------------------------------------------------------------------------
  logic accept;
  logic do_cross;
  logic accept_local;
  logic local_err;
  logic rsp_from_aon;
  logic rsp_confirm;
  logic rsp_lost;
  logic arrived_q;
  logic wait_abort;
  logic ready_q;
  logic wait_q;
  logic wait_d;
  logic rsp_valid_d;

  assign do_cross = to_aon && !unavail;
  assign accept = req_valid_i && ready_q;
  assign accept_local = accept && !do_cross;
  assign local_err = refuse || to_aon;  // refused, or to cross while unavailable
  assign aon_req_valid_o = accept && do_cross;
  assign rsp_from_aon = wait_q && aon_rsp_valid_i;
  // The result that arrived last cycle is given if the always-on side is still up; a response
  // launched as the always-on reset asserted can arrive before if_up_i falls (both cross
  // through two flops), and is then replaced by the unavailable answer.
  assign rsp_confirm = arrived_q && if_up_i;
  assign rsp_lost = arrived_q && !if_up_i;
  // The always-on reset, or the time-out, ends a wait whose answer has not arrived.
  assign wait_abort = wait_q && !aon_rsp_valid_i && (!if_up_i || tmo_expired);
  assign wait_d = (wait_q && !aon_rsp_valid_i && !wait_abort) || aon_req_valid_o;
  assign rsp_valid_d = accept_local || arrived_q || wait_abort;

  // The time-out counts the cycles of one wait for the always-on side: for the answer, then
  // for the request handshake's return to idle; it restarts at each of the two.
  assign tmo_count = wait_q || (!aon_req_ready_i && !lost_q);
  assign tmo_expired = tmo_count && (tmo_q == WdtAonTimeoutW'(WdtAonTimeout - 1));
  assign tmo_d       = (!tmo_count || aon_req_valid_o || rsp_from_aon || tmo_expired) ? '0 :
                       tmo_q + WdtAonTimeoutW'(1);
  assign lost_d = (lost_q || tmo_expired) && !aon_req_ready_i;

  // Ready again once nothing is accepted, waited for, arrived or answered, and the request
  // handshake has finished its four-phase return (it only leaves idle by this unit's own
  // request), or the always-on side counts as unavailable.
  logic ready_d;

  assign ready_d = !accept && !wait_d && !rsp_from_aon && !rsp_valid_d &&
                   (aon_req_ready_i || lost_d);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q   <= 1'b0;
      wait_q    <= 1'b0;
      arrived_q <= 1'b0;
      lost_q    <= 1'b0;
      tmo_q     <= '0;
    end else begin
      ready_q   <= ready_d;
      wait_q    <= wait_d;
      arrived_q <= rsp_from_aon;
      lost_q    <= lost_d;
      tmo_q     <= tmo_d;
    end
  end

  always_comb begin
    aon_req_o.sel   = sel;
    aon_req_o.we    = req_i.we;
    aon_req_o.hart  = beat_idx;
    aon_req_o.be    = req_i.be;
    aon_req_o.wdata = req_i.wdata;
  end

  // ------------------------------------------------------------------------------------------
  // Response and access event
  // ------------------------------------------------------------------------------------------
  logic              rsp_valid_q;
  logic              rsp_err_q;
  logic       [31:0] rsp_rdata_q;
  logic              ev_valid_q;
  wdt_log_e          ev_log_q;
  logic       [31:0] acc_addr_q;
  idscp_src_t        acc_src_q;
  logic              ev_valid_d;

  assign ev_valid_d = (accept_local && local_err) || (rsp_confirm && rsp_err_q) || rsp_lost ||
                      wait_abort;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
      ev_valid_q  <= 1'b0;
    end else begin
      rsp_valid_q <= rsp_valid_d;
      ev_valid_q  <= ev_valid_d;
    end
  end

  // Datapath registers: the response payload, and the accepted request's address and
  // requester, held until its response for the event record.
  always_ff @(posedge clk_i) begin
    if (accept_local) begin
      rsp_err_q   <= local_err;
      rsp_rdata_q <= '0;
      ev_log_q    <= refuse ? refuse_log : (to_aon ? WdtLogNoAnswer : WdtLogNone);
    end else if (wait_abort || rsp_lost) begin
      rsp_err_q   <= 1'b1;
      rsp_rdata_q <= '0;
      ev_log_q    <= WdtLogNoAnswer;
    end else if (rsp_from_aon) begin
      rsp_err_q   <= aon_rsp_i.err;
      rsp_rdata_q <= aon_rsp_i.err ? '0 : aon_rsp_i.rdata;
      ev_log_q    <= aon_rsp_i.log;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      acc_addr_q <= req_i.addr;
      acc_src_q  <= req_i.src;
    end
  end

  assign req_ready_o = ready_q;
  assign rsp_valid_o = rsp_valid_q;
  assign rsp_o.rdata = rsp_rdata_q;
  assign rsp_o.err   = rsp_err_q;

  always_comb begin
    err_access_o           = ErrEventNone;
    err_access_o.valid     = ev_valid_q;
    err_access_o.src       = ErrSrcWatchdog;
    err_access_o.sev       = SevUncorrectable;
    err_access_o.addr      = PhysAddrW'(acc_addr_q);
    err_access_o.syndrome  = WdtSyndAccess | 8'(ev_log_q);
    err_access_o.requester = acc_src_q;
  end

  `IDSCP_ASSERT_KNOWN(ReqValidKnown, req_valid_i)
  `IDSCP_ASSERT_KNOWN_IF(ReqKnown, req_i, req_valid_i)
  `IDSCP_ASSERT_KNOWN(ReadyKnown, req_ready_o)
  `IDSCP_ASSERT_KNOWN(RspValidKnown, rsp_valid_o)
  `IDSCP_ASSERT_KNOWN_IF(RspKnown, rsp_o, rsp_valid_o)
  `IDSCP_ASSERT_KNOWN(EventValidKnown, err_access_o.valid)
  `IDSCP_ASSERT_KNOWN_IF(EventKnown, err_access_o, err_access_o.valid)
  // One access at a time: the request handshake is idle whenever a request is handed to it.
  `IDSCP_ASSERT(HandshakeIdleOnRequest, aon_req_valid_o |-> aon_req_ready_i)
  `IDSCP_ASSERT(NoReadyWhileBusy, (wait_q || arrived_q || rsp_valid_q) |-> !req_ready_o)
  `IDSCP_ASSERT(ArrivedAnsweredNext, arrived_q |=> rsp_valid_o)
  `IDSCP_ASSERT(LocalAnswerNextCycle, accept_local |=> rsp_valid_o)
  `IDSCP_ASSERT(RefusedNeverCrosses, (accept && refuse) |-> !aon_req_valid_o)
  `IDSCP_ASSERT(NoCrossingUnavailable, aon_req_valid_o |-> (if_up_i && !lost_q))
  `IDSCP_ASSERT(WaitBounded, wait_q |-> (32'(tmo_q) < WdtAonTimeout))
  `IDSCP_ASSERT(LostOnlyBusy, lost_q |-> $past(!aon_req_ready_i))
  `IDSCP_ASSERT_KNOWN(IfUpKnown, if_up_i)
  `IDSCP_ASSERT(EventOnlyWithErr, err_access_o.valid |-> (rsp_valid_o && rsp_o.err))
  `IDSCP_ASSERT(ErrHasEvent, (rsp_valid_o && rsp_o.err) |-> err_access_o.valid)

endmodule
