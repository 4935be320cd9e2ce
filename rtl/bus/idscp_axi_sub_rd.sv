// AXI4 subordinate read engine: AR and R channel FIFOs, beat issue and data return.
//
// AR bursts are taken in order from a two-entry FIFO and split into beats, one per cycle at
// most. A TCM beat is offered on tcm_valid_o and issued when tcm_gnt_i (arbitration and the TCM
// subsystem's ready) is high; its data arrives on tcm_rsp_*_i in the next cycle. A register beat
// is offered on reg_valid_o; the engine then waits for its response before the next beat. A beat
// of an error burst is issued at once and returns its error in the next cycle. Returned beats go
// into the R FIFO (four entries); a credit counter reserves a FIFO entry for every issued beat,
// so returns are never refused. R comes from the FIFO registers, ar_ready from the AR FIFO's
// "not full" flag (while ax_open_i): no combinational path from AXI inputs to outputs. Beats,
// and so bursts and IDs, return in issue order. While tgt_rst_i is high no target beat is
// offered, the beat in flight is answered SLVERR (its target's answer is lost) and the burst
// tracker turns the bursts into error bursts, whose beats return SLVERR.
module idscp_axi_sub_rd
  import idscp_pkg::*;
  import idscp_axi_pkg::*;
  import idscp_axi_sub_pkg::*;
#(
    parameter idscp_cfg_pkg::idscp_cfg_t Cfg = idscp_cfg_pkg::ServerMain
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    // The targets are in reset; the AR channel may take a burst
    input  logic             tgt_rst_i,
    input  logic             ax_open_i,
    // Firewall lock (system control SUB_LOCK)
    input  logic             lock_i,
    // AXI4 read address and read data channels
    input  logic             ar_valid_i,
    output logic             ar_ready_o,
    input  axi_sub_ax_t      ar_i,
    output logic             r_valid_o,
    input  logic             r_ready_i,
    output axi_sub_r_t       r_o,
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
  localparam int unsigned RW = $bits(axi_sub_r_t);
  localparam int unsigned CreditW = $clog2(SubRDepth + 1);

  // ------------------------------------------------------------------------------------------
  // AR FIFO and burst tracker
  // ------------------------------------------------------------------------------------------
  logic                                 ar_head_valid;
  logic      [                 AxW-1:0] ar_head_bits;
  logic      [$clog2(SubAxDepth+1)-1:0] ar_count;
  logic                                 load;
  logic                                 issue;
  logic                                 active;
  logic      [                    31:0] beat_addr;
  logic                                 beat_last;
  logic      [              SubIdW-1:0] beat_id;
  sub_tgt_e                             tgt;
  axi_resp_e                            err_resp;
  logic                                 unused_pair;
  logic                                 ar_push_ready;

  assign ar_ready_o = ar_push_ready && ax_open_i;

  idscp_fifo_sync #(
      .Width      (AxW),
      .Depth      (SubAxDepth),
      .FallThrough(1'b0)
  ) u_ar_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(ar_valid_i && ax_open_i),
      .push_ready_o(ar_push_ready),
      .push_data_i (ar_i),
      .pop_valid_o (ar_head_valid),
      .pop_ready_i (load),
      .pop_data_o  (ar_head_bits),
      .count_o     (ar_count)
  );

  idscp_axi_sub_burst #(
      .Cfg    (Cfg),
      .IsWrite(1'b0)
  ) u_burst (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .cut_i      (tgt_rst_i),
      .lock_i     (lock_i),
      .load_i     (load),
      .ax_i       (axi_sub_ax_t'(ar_head_bits)),
      .next_i     (issue),
      .active_o   (active),
      .addr_o     (beat_addr),
      .last_o     (beat_last),
      .id_o       (beat_id),
      .tgt_o      (tgt),
      .err_resp_o (err_resp),
      .itcm_pair_o(unused_pair),
      .err_o      (err_o)
  );

  // ------------------------------------------------------------------------------------------
  // Beat issue
  // ------------------------------------------------------------------------------------------
  logic      [CreditW-1:0] credit_q;
  logic      [CreditW-1:0] credit_d;
  logic                    r_pop;
  logic                    inflight_valid_q;
  sub_tgt_e                inflight_tgt_q;
  logic                    inflight_last_q;
  logic      [ SubIdW-1:0] inflight_id_q;
  logic                    inflight_half_q;
  axi_resp_e               inflight_resp_q;
  logic                    reg_wait;
  logic                    can_issue;
  logic                    inflight_done;

  // A register beat blocks the next beat until its response; TCM and error beats return in
  // the cycle after issue, in order with the next issue.
  assign reg_wait = inflight_valid_q && (inflight_tgt_q == SubTgtReg);
  assign can_issue = active && (credit_q != '0) && !reg_wait;

  assign tcm_valid_o = can_issue && !tgt_rst_i && (tgt == SubTgtTcm);
  assign reg_valid_o = can_issue && !tgt_rst_i && (tgt == SubTgtReg);
  assign issue       = can_issue && ((tgt == SubTgtErr) ||
                                     ((tgt == SubTgtTcm) && tcm_gnt_i) ||
                                     ((tgt == SubTgtReg) && reg_gnt_i));

  // A new burst is taken when idle or when the last beat of the current one is issued.
  assign load = ar_head_valid && (!active || (issue && beat_last));

  always_comb begin
    beat_o       = '0;
    beat_o.addr  = beat_addr;
    beat_o.we    = 1'b0;
    beat_o.be    = beat_addr[2] ? 8'hF0 : 8'h0F;
    beat_o.wdata = '0;
  end

  // ------------------------------------------------------------------------------------------
  // Beat in flight and return. A target beat whose answer is due while the targets are in reset
  // is answered here: SLVERR, data zero.
  // ------------------------------------------------------------------------------------------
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
        inflight_tgt_q   <= tgt;
      end else if (inflight_done) begin
        inflight_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      inflight_last_q <= beat_last;
      inflight_id_q   <= beat_id;
      inflight_half_q <= beat_addr[2];
      inflight_resp_q <= err_resp;
    end
  end

  axi_sub_r_t                           r_push;
  logic                                 r_push_ready;
  logic       [                 RW-1:0] r_head_bits;
  logic       [$clog2(SubRDepth+1)-1:0] r_count;

  always_comb begin
    r_push      = '0;
    r_push.id   = inflight_id_q;
    r_push.last = inflight_last_q;
    if (inflight_lost) begin
      r_push.resp = RespSlvErr;
    end else begin
      unique case (inflight_tgt_q)
        SubTgtTcm: begin
          r_push.data = inflight_half_q ? tcm_rsp_i.rdata[63:32] : tcm_rsp_i.rdata[31:0];
          r_push.resp = (tcm_rsp_i.err || tcm_rsp_i.poison) ? RespSlvErr : RespOkay;
        end
        SubTgtReg: begin
          r_push.data = reg_rsp_i.rdata;
          r_push.resp = reg_rsp_i.err ? RespSlvErr : RespOkay;
        end
        default: begin
          r_push.resp = inflight_resp_q;
        end
      endcase
    end
  end

  idscp_fifo_sync #(
      .Width      (RW),
      .Depth      (SubRDepth),
      .FallThrough(1'b0)
  ) u_r_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(inflight_done),
      .push_ready_o(r_push_ready),
      .push_data_i (r_push),
      .pop_valid_o (r_valid_o),
      .pop_ready_i (r_ready_i),
      .pop_data_o  (r_head_bits),
      .count_o     (r_count)
  );

  assign r_o   = axi_sub_r_t'(r_head_bits);
  assign r_pop = r_valid_o && r_ready_i;

  // R credits: one per free FIFO entry not yet promised to an issued beat.
  always_comb begin
    credit_d = credit_q;
    if (issue && !r_pop) begin
      credit_d = credit_q - 1'b1;
    end else if (!issue && r_pop) begin
      credit_d = credit_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= CreditW'(SubRDepth);
    end else begin
      credit_q <= credit_d;
    end
  end

  logic unused_count;
  assign unused_count = ^{ar_count, r_count, unused_pair};

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
  `IDSCP_ASSERT_EXPR(credit_range_a, credit_q <= CreditW'(SubRDepth))
  `IDSCP_ASSERT_EXPR(credit_covers_fifo_a,
                     32'(credit_q) + 32'(r_count) + 32'(inflight_valid_q) == SubRDepth)
  `IDSCP_ASSERT_EXPR(r_push_fits_a, !inflight_done || r_push_ready)
  `IDSCP_ASSERT_EXPR(
      tcm_rsp_expected_a,
      tgt_rst_i || !(inflight_valid_q && (inflight_tgt_q == SubTgtTcm)) || tcm_rsp_valid_i)
  `IDSCP_ASSERT_EXPR(reg_rsp_expected_a, !reg_rsp_valid_i || reg_wait)
  `IDSCP_ASSERT_EXPR(no_ar_closed_a, ax_open_i || !ar_ready_o)
  `IDSCP_ASSERT_EXPR(one_request_a, !(tcm_valid_o && reg_valid_o))
  `IDSCP_ASSERT_EXPR(tcm_gnt_needs_valid_a, !(tcm_gnt_i && !tcm_valid_o))
  `IDSCP_ASSERT_EXPR(reg_gnt_needs_valid_a, !(reg_gnt_i && !reg_valid_o))
  `IDSCP_ASSERT(r_hold_a, (r_valid_o && !r_ready_i) |=> (r_valid_o && $stable(r_o)))
  `IDSCP_ASSERT_KNOWN(ar_ready_known_a, ar_ready_o)
  `IDSCP_ASSERT_KNOWN(r_valid_known_a, r_valid_o)
  `IDSCP_ASSERT_KNOWN_IF(r_ctrl_known_a, {r_o.id, r_o.resp, r_o.last}, r_valid_o)
  `IDSCP_ASSERT_KNOWN(req_valid_known_a, {tcm_valid_o, reg_valid_o})
  `IDSCP_ASSERT_KNOWN_IF(beat_known_a, beat_o, tcm_valid_o || reg_valid_o)

endmodule
