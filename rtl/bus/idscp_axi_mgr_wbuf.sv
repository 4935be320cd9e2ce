// Write buffer of one AXI4 manager client: its AW and W requests before they reach the bus.
//
// The client's AW enters a one-entry and its W a two-entry fall-through FIFO (idscp_fifo_sync);
// aw_ready_o and w_ready_o are "not full", from registers only, so the client's write
// handshakes depend on nothing another client does. The AW at the head (or arriving, when the
// FIFO is empty) is offered for issue (issue_valid_o) once the W data of its burst is at hand:
// its last beat is buffered or arrives in this cycle, or the W FIFO is full with its first beats
// (a burst longer than the FIFO then streams its remaining beats behind the issued AW). The offer
// depends on this client's own requests and registered counts only. issue_i takes the AW (the
// manager granted it and put it into its W order); w_pop_i takes the W head (arriving beat when
// empty) while the manager's W order points at this client. Latency: an AW offered with its W is
// issued in the cycle it arrives; a write not granted then waits in the FIFOs, and the client
// sees aw_ready low until it is issued. flush_i (the client in reset) empties both FIFOs and
// the burst counts, takes nothing from the client and offers nothing; the manager makes the W
// beats of an AW it has issued by then.
module idscp_axi_mgr_wbuf
  import idscp_axi_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        flush_i,        // the client is in reset: drop everything buffered
    // Client write channels
    input  logic        aw_valid_i,
    input  axi_mgr_ax_t aw_i,
    output logic        aw_ready_o,
    input  logic        w_valid_i,
    input  axi_mgr_w_t  w_i,
    output logic        w_ready_o,
    // Issue of the buffered AW
    output logic        issue_valid_o,  // head AW with its W data buffered
    output axi_mgr_ax_t issue_aw_o,
    input  logic        issue_i,        // granted: pop the AW
    // Buffered W beats
    output logic        w_valid_o,
    output axi_mgr_w_t  w_o,
    input  logic        w_pop_i
);

  `include "idscp_assert.svh"

  localparam int unsigned WDepth = 2;
  localparam int unsigned AxW = $bits(axi_mgr_ax_t);
  localparam int unsigned WW = $bits(axi_mgr_w_t);

  logic           aw_head_valid;
  logic [AxW-1:0] aw_head;
  logic           aw_count;
  logic [ WW-1:0] w_head;
  logic [    1:0] w_count;
  logic           w_full;
  logic           w_in;  // a beat is taken from the client
  logic           w_last_in;  // ... and it ends a burst
  logic           issue_partial;  // the issued AW's burst is not all buffered
  logic [    1:0] lasts_q;  // buffered complete bursts whose AW is not issued
  logic [    1:0] lasts_d;
  logic           open_q;  // an issued AW's burst still lacks its last beat
  logic           open_d;
  logic           aw_fifo_ready;
  logic           w_fifo_ready;

  assign aw_ready_o = aw_fifo_ready && !flush_i;
  assign w_ready_o  = w_fifo_ready && !flush_i;

  idscp_fifo_sync #(
      .Width      (AxW),
      .Depth      (1),
      .FallThrough(1'b1)
  ) u_aw_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush_i),
      .push_valid_i(aw_valid_i),
      .push_ready_o(aw_fifo_ready),
      .push_data_i (aw_i),
      .pop_valid_o (aw_head_valid),
      .pop_ready_i (issue_i),
      .pop_data_o  (aw_head),
      .count_o     (aw_count)
  );

  idscp_fifo_sync #(
      .Width      (WW),
      .Depth      (WDepth),
      .FallThrough(1'b1)
  ) u_w_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush_i),
      .push_valid_i(w_valid_i),
      .push_ready_o(w_fifo_ready),
      .push_data_i (w_i),
      .pop_valid_o (w_valid_o),
      .pop_ready_i (w_pop_i),
      .pop_data_o  (w_head),
      .count_o     (w_count)
  );

  assign w_full = (32'(w_count) == WDepth);
  assign w_in = w_valid_i && w_ready_o;
  assign w_last_in = w_in && w_i.last;
  assign issue_aw_o = axi_mgr_ax_t'(aw_head);
  assign w_o = axi_mgr_w_t'(w_head);

  // Bursts complete in order, so while an issued burst is open no later burst is complete: the
  // offer needs no open burst and a complete one (counting a last beat arriving now, which ends
  // the head AW's burst when none is complete), or a W FIFO full of the head burst's beats.
  assign issue_valid_o = aw_head_valid && !open_q && !flush_i &&
                         ((lasts_q != '0) || w_last_in || w_full);
  assign issue_partial = issue_i && (lasts_q == '0);

  always_comb begin
    lasts_d = lasts_q;
    open_d  = open_q;
    if (issue_i) begin
      if (lasts_q != '0) begin
        lasts_d = lasts_d - 2'd1;
      end else begin
        open_d = 1'b1;
      end
    end
    // A last beat closes the oldest open burst: the issued one if any, else a new complete one.
    if (w_last_in) begin
      if (open_q || issue_partial) begin
        open_d = 1'b0;
      end else begin
        lasts_d = lasts_d + 2'd1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lasts_q <= '0;
      open_q  <= 1'b0;
    end else if (flush_i) begin
      lasts_q <= '0;
      open_q  <= 1'b0;
    end else begin
      lasts_q <= lasts_d;
      open_q  <= open_d;
    end
  end

  logic unused_count;
  assign unused_count = ^aw_count;

  `IDSCP_ASSERT(IssueOnlyOffered, issue_i |-> issue_valid_o)
  `IDSCP_ASSERT(LastsInRange, 32'(lasts_q) <= WDepth)
  `IDSCP_ASSERT(NoCompleteWhileOpen, open_q |-> (lasts_q == '0))
  `IDSCP_ASSERT(PopOnlyValid, w_pop_i |-> w_valid_o)
  `IDSCP_ASSERT_KNOWN(AwReadyKnown, aw_ready_o)
  `IDSCP_ASSERT_KNOWN(WReadyKnown, w_ready_o)
  `IDSCP_ASSERT_KNOWN(IssueValidKnown, issue_valid_o)
  `IDSCP_ASSERT_KNOWN_IF(IssueAwKnown, issue_aw_o, issue_valid_o)

endmodule
