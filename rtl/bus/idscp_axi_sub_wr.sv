// AXI4 subordinate write engine: AW, W and B channel FIFOs, beat issue, ITCM write combining.
//
// AW bursts are taken in order from a two-entry FIFO, each only when a B FIFO entry can be
// reserved for it (credit), and split into beats, each issued with the next W beat of the W
// FIFO, one beat per cycle at most. TCM beats go out on tcm_valid_o (issued on tcm_gnt_i, answer
// in the next cycle), register beats on reg_valid_o (the engine waits for the answer), beats of
// an error burst consume their W beat and return their error in the next cycle. Two full-strobe
// 32-bit beats of an INCR burst that fill one 64-bit ITCM word are sent as one full-word write:
// the first is held, and the held beat goes alone (partial write) if the second has partial
// strobes. B carries the worst response of the burst once its last beat's answer is back.
// WLAST is checked against the burst length: on an early or missing WLAST the beat is not
// written, the burst ends its W data at the W beat with WLAST (early: its remaining beats take
// no W beat; missing: W beats are discarded up to WLAST), B is SLVERR and err_o is raised.
// aw_ready and w_ready are FIFO "not full" flags (while ax_open_i, w_open_i) and B comes from
// the B FIFO registers. While tgt_rst_i is high no target beat is offered and no ITCM word is
// held, the beat in flight is answered SLVERR (its target's answer is lost) and the burst
// tracker turns the bursts into error bursts: their beats take their W beats and answer
// SLVERR, no WLAST event is raised.
module idscp_axi_sub_wr
  import idscp_pkg::*;
  import idscp_axi_pkg::*;
  import idscp_axi_sub_pkg::*;
#(
    parameter idscp_cfg_pkg::idscp_cfg_t Cfg = idscp_cfg_pkg::ServerMain
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    // The targets are in reset; the AW and the W channel may take a transfer
    input  logic             tgt_rst_i,
    input  logic             ax_open_i,
    input  logic             w_open_i,
    // Firewall lock (system control SUB_LOCK)
    input  logic             lock_i,
    // AXI4 write address, write data and write response channels
    input  logic             aw_valid_i,
    output logic             aw_ready_o,
    input  axi_sub_ax_t      aw_i,
    input  logic             w_valid_i,
    output logic             w_ready_o,
    input  axi_sub_w_t       w_i,
    output logic             b_valid_o,
    input  logic             b_ready_i,
    output axi_sub_b_t       b_o,
    // Beat requests to the shared ports
    output logic             tcm_valid_o,
    input  logic             tcm_gnt_i,        // the TCM beat was accepted this cycle
    output logic             reg_valid_o,
    input  logic             reg_gnt_i,        // the register beat was accepted this cycle
    output sub_beat_t        beat_o,
    // Responses
    input  logic             tcm_rsp_valid_i,  // response to the TCM beat accepted last cycle
    input  idscp_tcm_rsp_t   tcm_rsp_i,
    input  logic             reg_rsp_valid_i,  // response to this engine's register beat
    input  idscp_reg_rsp_t   reg_rsp_i,
    // Burst error event
    output idscp_err_event_t err_o
);

  `include "idscp_assert.svh"

  localparam int unsigned AxW = $bits(axi_sub_ax_t);
  localparam int unsigned WW = $bits(axi_sub_w_t);
  localparam int unsigned BW = $bits(axi_sub_b_t);
  localparam int unsigned CreditW = $clog2(SubBDepth + 1);
  localparam logic [SubStrbW-1:0] FullStrb = '1;

  // ------------------------------------------------------------------------------------------
  // AW and W FIFOs, burst tracker
  // ------------------------------------------------------------------------------------------
  logic                                        aw_head_valid;
  logic             [                 AxW-1:0] aw_head_bits;
  logic             [$clog2(SubAxDepth+1)-1:0] aw_count;
  logic                                        w_head_valid;
  logic             [                  WW-1:0] w_head_bits;
  axi_sub_w_t                                  w_head;
  logic             [ $clog2(SubWDepth+1)-1:0] w_count;
  logic                                        w_pop;
  logic                                        load;
  logic                                        next;
  logic                                        active;
  logic             [                    31:0] beat_addr;
  logic                                        beat_last;
  logic             [              SubIdW-1:0] beat_id;
  sub_tgt_e                                    tgt;
  axi_resp_e                                   err_resp;
  logic                                        itcm_pair;
  logic             [             CreditW-1:0] credit_q;
  logic             [                    31:0] burst_addr_q;  // start address (WLAST event)
  axi_sub_ax_t                                 aw_head;
  idscp_err_event_t                            burst_err;  // burst tracker's event
  logic                                        aw_push_ready;
  logic                                        w_push_ready;

  assign aw_ready_o = aw_push_ready && ax_open_i;
  assign w_ready_o  = w_push_ready && w_open_i;

  idscp_fifo_sync #(
      .Width      (AxW),
      .Depth      (SubAxDepth),
      .FallThrough(1'b0)
  ) u_aw_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(aw_valid_i && ax_open_i),
      .push_ready_o(aw_push_ready),
      .push_data_i (aw_i),
      .pop_valid_o (aw_head_valid),
      .pop_ready_i (load),
      .pop_data_o  (aw_head_bits),
      .count_o     (aw_count)
  );

  idscp_fifo_sync #(
      .Width      (WW),
      .Depth      (SubWDepth),
      .FallThrough(1'b0)
  ) u_w_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(w_valid_i && w_open_i),
      .push_ready_o(w_push_ready),
      .push_data_i (w_i),
      .pop_valid_o (w_head_valid),
      .pop_ready_i (w_pop),
      .pop_data_o  (w_head_bits),
      .count_o     (w_count)
  );

  assign w_head  = axi_sub_w_t'(w_head_bits);
  assign aw_head = axi_sub_ax_t'(aw_head_bits);

  idscp_axi_sub_burst #(
      .Cfg    (Cfg),
      .IsWrite(1'b1)
  ) u_burst (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .cut_i      (tgt_rst_i),
      .lock_i     (lock_i),
      .load_i     (load),
      .ax_i       (aw_head),
      .next_i     (next),
      .active_o   (active),
      .addr_o     (beat_addr),
      .last_o     (beat_last),
      .id_o       (beat_id),
      .tgt_o      (tgt),
      .err_resp_o (err_resp),
      .itcm_pair_o(itcm_pair),
      .err_o      (burst_err)
  );

  // ------------------------------------------------------------------------------------------
  // Beat issue
  // ------------------------------------------------------------------------------------------
  logic                    hold_valid_q;  // first word of a 64-bit ITCM pair, held
  logic       [      31:0] hold_data_q;
  logic                    inflight_valid_q;
  sub_tgt_e                inflight_tgt_q;
  logic                    inflight_last_q;
  logic       [SubIdW-1:0] inflight_id_q;
  axi_resp_e               inflight_resp_q;
  logic                    reg_wait;
  logic                    beat_ok;
  logic                    full_strb;
  logic                    do_hold;  // take the W beat into the hold register, nothing issued
  logic                    do_alone;  // issue the held word alone, keep the current W beat
  logic                    do_pair;  // issue the held word and the current W beat as 64 bits
  logic                    issue;  // a request or an error beat leaves this cycle
  logic                    issue_last;
  sub_wsync_e              wsync_d;
  sub_wsync_e              wsync_q;
  logic                    w_needed;  // this beat takes a W beat
  logic                    w_mis;  // the W beat's WLAST disagrees with the burst length
  logic                    pair_ok;  // the current W beat completes the held 64-bit word
  logic                    own_err;  // the engine answers this beat itself: WLAST error
  logic                    beat_done;  // the beat (or a hold) leaves, using its W beat if any
  logic                    hold_burst;  // W beat used, the burst stays at its last beat
  logic                    wlast_err;  // WLAST mismatch found in this cycle

  assign reg_wait = inflight_valid_q && (inflight_tgt_q == SubTgtReg);
  assign w_needed = (wsync_q != WSyncSkip);
  assign beat_ok = active && (w_head_valid || !w_needed) && !reg_wait;
  assign full_strb = (w_head.strb == FullStrb);
  assign w_mis = (wsync_q == WSyncAligned) && (w_head.last != beat_last);
  assign pair_ok = full_strb && !w_mis;

  // A WLAST mismatch (a held word first goes out alone), and every beat after it in the burst,
  // are answered by the engine: no target request.
  assign own_err = beat_ok && ((wsync_q != WSyncAligned) || (w_mis && !hold_valid_q));

  // ITCM pairing. A held word is always followed by the second word of its pair, or goes alone
  // when that beat has partial strobes or a WLAST error.
  assign do_pair = beat_ok && hold_valid_q && pair_ok;
  assign do_alone = beat_ok && hold_valid_q && !pair_ok;
  assign do_hold   = beat_ok && !hold_valid_q && (wsync_q == WSyncAligned) && itcm_pair &&
                     full_strb && !w_mis && !tgt_rst_i;

  always_comb begin
    beat_o = '0;
    beat_o.we = 1'b1;
    if (hold_valid_q) begin
      beat_o.addr  = {beat_addr[31:3], 3'b000};
      beat_o.be    = pair_ok ? 8'hFF : 8'h0F;
      beat_o.wdata = {w_head.data, hold_data_q};
    end else begin
      beat_o.addr  = beat_addr;
      beat_o.be    = beat_addr[2] ? {w_head.strb, 4'h0} : {4'h0, w_head.strb};
      beat_o.wdata = {w_head.data, w_head.data};
    end
  end

  assign tcm_valid_o = beat_ok && !do_hold && !own_err && !tgt_rst_i && (tgt == SubTgtTcm);
  assign reg_valid_o = beat_ok && !own_err && !tgt_rst_i && (tgt == SubTgtReg);
  assign issue       = (beat_ok && ((tgt == SubTgtErr) || own_err)) ||
                       (tcm_valid_o && tcm_gnt_i) || (reg_valid_o && reg_gnt_i);

  // The beat leaves unless the held word goes alone; it uses its W beat except while skipping.
  // A missing WLAST keeps the burst at its last beat until the W beat with WLAST is discarded,
  // which then ends it (and so carries the burst's B).
  assign beat_done = do_hold || (issue && !do_alone);
  assign hold_burst = own_err && (((wsync_q == WSyncAligned) && beat_last) ||
                                  ((wsync_q == WSyncDrain) && !w_head.last));
  assign next = beat_done && !hold_burst;
  assign w_pop = beat_done && w_needed;
  assign issue_last = beat_last && !do_alone && !hold_burst;

  // W stream alignment.
  always_comb begin
    wsync_d   = wsync_q;
    wlast_err = 1'b0;
    unique case (wsync_q)
      // W beats line up with the burst: a WLAST mismatch is answered and realigns at WLAST.
      WSyncAligned: begin
        if (own_err) begin
          wlast_err = 1'b1;
          wsync_d   = beat_last ? WSyncDrain : WSyncSkip;
        end
      end
      // WLAST came early: the remaining beats of the burst are answered without W beats.
      WSyncSkip: begin
        if (next && beat_last) begin
          wsync_d = WSyncAligned;
        end
      end
      // WLAST missing: W beats are discarded up to and including the one with WLAST.
      WSyncDrain: begin
        if (w_pop && w_head.last) begin
          wsync_d = WSyncAligned;
        end
      end
      default: begin
        wsync_d = WSyncAligned;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wsync_q <= WSyncAligned;
    end else begin
      wsync_q <= wsync_d;
    end
  end

  // A new burst is taken when idle or when its last beat leaves, and only with a B credit.
  assign load = aw_head_valid && (credit_q != '0) && (!active || (next && beat_last));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_valid_q <= 1'b0;
    end else begin
      // A word held when the targets enter reset is dropped: the rest of its burst is answered
      // with SLVERR.
      if (do_hold) begin
        hold_valid_q <= 1'b1;
      end else if (issue || tgt_rst_i) begin
        hold_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (do_hold) begin
      hold_data_q <= w_head.data;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      burst_addr_q <= aw_head.addr;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Beat in flight, response accumulation, B
  // ------------------------------------------------------------------------------------------
  logic                                 inflight_done;
  axi_resp_e                            beat_resp;
  axi_resp_e                            worst_resp;
  axi_resp_e                            acc_resp_q;
  logic                                 b_push;
  logic                                 b_push_ready;
  axi_sub_b_t                           b_push_data;
  logic       [                 BW-1:0] b_head_bits;
  logic       [$clog2(SubBDepth+1)-1:0] b_count;
  logic                                 b_pop;
  axi_resp_e                            own_resp;

  // An engine-answered beat gets SLVERR, or the burst's own error if that is worse.
  assign own_resp = (err_resp > RespSlvErr) ? err_resp : RespSlvErr;

  // A target beat whose answer is due while the targets are in reset is answered here: SLVERR.
  logic inflight_lost;

  assign inflight_lost = inflight_valid_q && tgt_rst_i && (inflight_tgt_q != SubTgtErr);
  assign inflight_done = inflight_valid_q &&
                         ((inflight_tgt_q != SubTgtReg) || reg_rsp_valid_i || tgt_rst_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inflight_valid_q <= 1'b0;
      inflight_tgt_q   <= SubTgtErr;
    end else begin
      if (issue) begin
        inflight_valid_q <= 1'b1;
        inflight_tgt_q   <= own_err ? SubTgtErr : tgt;
      end else if (inflight_done) begin
        inflight_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      inflight_last_q <= issue_last;
      inflight_id_q   <= beat_id;
      inflight_resp_q <= own_err ? own_resp : err_resp;
    end
  end

  always_comb begin
    if (inflight_lost) begin
      beat_resp = RespSlvErr;
    end else begin
      unique case (inflight_tgt_q)
        SubTgtTcm: beat_resp = (tcm_rsp_i.err || tcm_rsp_i.poison) ? RespSlvErr : RespOkay;
        SubTgtReg: beat_resp = reg_rsp_i.err ? RespSlvErr : RespOkay;
        default:   beat_resp = inflight_resp_q;
      endcase
    end
  end

  // DECERR over SLVERR over OKAY: the encodings are ordered.
  assign worst_resp = (beat_resp > acc_resp_q) ? beat_resp : acc_resp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_resp_q <= RespOkay;
    end else if (inflight_done) begin
      acc_resp_q <= inflight_last_q ? RespOkay : worst_resp;
    end
  end

  assign b_push           = inflight_done && inflight_last_q;
  assign b_push_data.id   = inflight_id_q;
  assign b_push_data.resp = worst_resp;

  idscp_fifo_sync #(
      .Width      (BW),
      .Depth      (SubBDepth),
      .FallThrough(1'b0)
  ) u_b_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(b_push),
      .push_ready_o(b_push_ready),
      .push_data_i (b_push_data),
      .pop_valid_o (b_valid_o),
      .pop_ready_i (b_ready_i),
      .pop_data_o  (b_head_bits),
      .count_o     (b_count)
  );

  assign b_o   = axi_sub_b_t'(b_head_bits);
  assign b_pop = b_valid_o && b_ready_i;

  // B credits: one per free B FIFO entry not yet promised to a loaded burst.
  logic [CreditW-1:0] credit_d;

  always_comb begin
    credit_d = credit_q;
    if (load && !b_pop) begin
      credit_d = credit_q - 1'b1;
    end else if (!load && b_pop) begin
      credit_d = credit_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= CreditW'(SubBDepth);
    end else begin
      credit_q <= credit_d;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Error event: the burst tracker's (unmapped or malformed burst, the cycle after its load) or
  // a WLAST mismatch on a burst the tracker accepted (the cycle after the mismatch). They never
  // coincide: a mismatch is found at least one cycle after its burst's load, and the next
  // burst loads at least one cycle after the mismatch.
  // ------------------------------------------------------------------------------------------
  logic             wl_err_valid_q;
  idscp_err_event_t wl_err_q;
  logic             wl_err_raise;

  assign wl_err_raise = wlast_err && (tgt != SubTgtErr) && !tgt_rst_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wl_err_valid_q <= 1'b0;
    end else begin
      wl_err_valid_q <= wl_err_raise;
    end
  end

  always_ff @(posedge clk_i) begin
    if (wl_err_raise) begin
      wl_err_q.valid     <= 1'b1;
      wl_err_q.src       <= ErrSrcSubordinate;
      wl_err_q.sev       <= SevUncorrectable;
      wl_err_q.addr      <= PhysAddrW'(burst_addr_q);
      wl_err_q.syndrome  <= 8'(RespSlvErr);
      wl_err_q.requester <= '{kind: SrcAxiSub, hart: '0};
    end
  end

  always_comb begin
    if (burst_err.valid) begin
      err_o = burst_err;
    end else begin
      err_o       = wl_err_q;
      err_o.valid = wl_err_valid_q;
    end
  end

  // Write answers carry no data.
  logic unused_w;
  assign unused_w = ^{aw_count, w_count, tcm_rsp_i.rdata, reg_rsp_i.rdata};

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
  `IDSCP_ASSERT_EXPR(credit_range_a, credit_q <= CreditW'(SubBDepth))
  `IDSCP_ASSERT_EXPR(b_push_fits_a, !b_push || b_push_ready)
  `IDSCP_ASSERT_EXPR(b_credit_covers_a, 32'(credit_q) + 32'(b_count) <= SubBDepth)
  `IDSCP_ASSERT_EXPR(pair_ops_onehot_a, $onehot0({do_hold, do_pair, do_alone}))
  `IDSCP_ASSERT_EXPR(hold_only_itcm_a, !hold_valid_q || (active && (tgt == SubTgtTcm)))
  `IDSCP_ASSERT_EXPR(hold_second_word_a, !hold_valid_q || beat_addr[2])
  `IDSCP_ASSERT_EXPR(hold_only_aligned_a, !hold_valid_q || (wsync_q == WSyncAligned))
  // The normal case: while aligned, every W beat a beat takes carries WLAST exactly on the
  // burst's last beat; and whatever happened, a burst that ends on a W beat ends on WLAST.
  `IDSCP_ASSERT_EXPR(
      wlast_matches_a,
      !(w_pop && (wsync_q == WSyncAligned) && !own_err) || (w_head.last == beat_last))
  `IDSCP_ASSERT_EXPR(burst_ends_on_wlast_a, !(w_pop && next && beat_last) || w_head.last)
  `IDSCP_ASSERT_EXPR(skip_takes_no_w_a, !((wsync_q == WSyncSkip) && w_pop))
  `IDSCP_ASSERT_EXPR(err_events_apart_a, !(burst_err.valid && wl_err_valid_q))
  `IDSCP_ASSERT_EXPR(
      tcm_rsp_expected_a,
      tgt_rst_i || !(inflight_valid_q && (inflight_tgt_q == SubTgtTcm)) || tcm_rsp_valid_i)
  `IDSCP_ASSERT_EXPR(no_aw_closed_a, ax_open_i || !aw_ready_o)
  `IDSCP_ASSERT_EXPR(no_w_closed_a, w_open_i || !w_ready_o)
  `IDSCP_ASSERT_EXPR(reg_rsp_expected_a, !reg_rsp_valid_i || reg_wait)
  `IDSCP_ASSERT_EXPR(one_request_a, !(tcm_valid_o && reg_valid_o))
  `IDSCP_ASSERT_EXPR(tcm_gnt_needs_valid_a, !(tcm_gnt_i && !tcm_valid_o))
  `IDSCP_ASSERT_EXPR(reg_gnt_needs_valid_a, !(reg_gnt_i && !reg_valid_o))
  `IDSCP_ASSERT(b_hold_a, (b_valid_o && !b_ready_i) |=> (b_valid_o && $stable(b_o)))
  `IDSCP_ASSERT_KNOWN(aw_ready_known_a, aw_ready_o)
  `IDSCP_ASSERT_KNOWN(w_ready_known_a, w_ready_o)
  `IDSCP_ASSERT_KNOWN(b_valid_known_a, b_valid_o)
  `IDSCP_ASSERT_KNOWN_IF(b_known_a, b_o, b_valid_o)
  `IDSCP_ASSERT_KNOWN(req_valid_known_a, {tcm_valid_o, reg_valid_o})
  `IDSCP_ASSERT_KNOWN(wsync_known_a, wsync_q)
  `IDSCP_ASSERT_KNOWN(err_valid_known_a, err_o.valid)
  `IDSCP_ASSERT_KNOWN_IF(beat_ctrl_known_a, {beat_o.addr, beat_o.we, beat_o.be},
                         tcm_valid_o || reg_valid_o)

endmodule
