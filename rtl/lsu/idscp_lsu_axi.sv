// Load-store unit AXI4 client port.
//
// Two read sources (MSHR refills, uncached reads) share AR and two write sources (store buffer,
// uncached writes) share AW and W, each pair through a round-robin arbiter (idscp_arb_rr). AR,
// AW and W leave through two-entry FIFOs (idscp_fifo_sync), so every output comes from a
// register, a source is accepted (ready) from registered FIFO state only, and one transfer per
// cycle is kept. A write source offers its address and its single data beat together; both go
// into their FIFOs in one cycle, so W beats stay in AW order. R and B are always accepted and
// routed by ID class: refills to the MSHRs, store-buffer writes to the store buffer, uncached
// accesses to the uncached slots. Latency: one cycle from a source to the AXI4 outputs.
module idscp_lsu_axi
  import idscp_axi_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    // Read sources
    input  logic         mshr_ar_valid_i,
    input  axi_mgr_ax_t  mshr_ar_i,
    output logic         mshr_ar_ready_o,
    input  logic         unc_ar_valid_i,
    input  axi_mgr_ax_t  unc_ar_i,
    output logic         unc_ar_ready_o,
    // Write sources (address with its single beat)
    input  logic         sb_wr_valid_i,
    input  axi_mgr_ax_t  sb_aw_i,
    input  axi_mgr_w_t   sb_w_i,
    output logic         sb_wr_ready_o,
    input  logic         unc_wr_valid_i,
    input  axi_mgr_ax_t  unc_aw_i,
    input  axi_mgr_w_t   unc_w_i,
    output logic         unc_wr_ready_o,
    // Routed responses
    output logic         mshr_r_valid_o,
    output logic         unc_r_valid_o,
    output axi_mgr_r_t   r_o,
    output logic         sb_b_valid_o,
    output logic         unc_b_valid_o,
    output axi_mgr_b_t   b_o,
    // AXI4 port
    output axi_mgr_req_t axi_req_o,
    input  axi_mgr_rsp_t axi_rsp_i
);

  `include "idscp_assert.svh"

  localparam int unsigned AxW = $bits(axi_mgr_ax_t);
  localparam int unsigned WW = $bits(axi_mgr_w_t);

  // ------------------------------------------------------------------------------------------
  // AR
  // ------------------------------------------------------------------------------------------
  logic        [    1:0] ar_req;
  logic        [    1:0] ar_gnt;
  logic                  ar_gnt_idx;
  logic                  ar_push_ready;
  logic                  ar_push;
  axi_mgr_ax_t           ar_push_data;
  logic                  ar_pop_valid;
  logic        [AxW-1:0] ar_pop_data;
  logic        [    1:0] ar_count;

  assign ar_req       = {unc_ar_valid_i, mshr_ar_valid_i};
  assign ar_push      = (|ar_req) && ar_push_ready;
  assign ar_push_data = ar_gnt_idx ? unc_ar_i : mshr_ar_i;

  idscp_arb_rr #(
      .N(2)
  ) u_ar_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (ar_req),
      .advance_i(ar_push),
      .gnt_o    (ar_gnt),
      .gnt_idx_o(ar_gnt_idx)
  );

  idscp_fifo_sync #(
      .Width      (AxW),
      .Depth      (2),
      .FallThrough(1'b0)
  ) u_ar_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(ar_push),
      .push_ready_o(ar_push_ready),
      .push_data_i (ar_push_data),
      .pop_valid_o (ar_pop_valid),
      .pop_ready_i (axi_rsp_i.ar_ready),
      .pop_data_o  (ar_pop_data),
      .count_o     (ar_count)
  );

  assign mshr_ar_ready_o = ar_push_ready && ar_gnt[0];
  assign unc_ar_ready_o  = ar_push_ready && ar_gnt[1];

  // ------------------------------------------------------------------------------------------
  // AW and W
  // ------------------------------------------------------------------------------------------
  logic        [    1:0] wr_req;
  logic        [    1:0] wr_gnt;
  logic                  wr_gnt_idx;
  logic                  aw_push_ready;
  logic                  w_push_ready;
  logic                  wr_push;
  axi_mgr_ax_t           aw_push_data;
  axi_mgr_w_t            w_push_data;
  logic                  aw_pop_valid;
  logic        [AxW-1:0] aw_pop_data;
  logic                  w_pop_valid;
  logic        [ WW-1:0] w_pop_data;
  logic        [    1:0] aw_count;
  logic        [    1:0] w_count;

  assign wr_req       = {unc_wr_valid_i, sb_wr_valid_i};
  assign wr_push      = (|wr_req) && aw_push_ready && w_push_ready;
  assign aw_push_data = wr_gnt_idx ? unc_aw_i : sb_aw_i;
  assign w_push_data  = wr_gnt_idx ? unc_w_i : sb_w_i;

  idscp_arb_rr #(
      .N(2)
  ) u_wr_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (wr_req),
      .advance_i(wr_push),
      .gnt_o    (wr_gnt),
      .gnt_idx_o(wr_gnt_idx)
  );

  idscp_fifo_sync #(
      .Width      (AxW),
      .Depth      (2),
      .FallThrough(1'b0)
  ) u_aw_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(wr_push),
      .push_ready_o(aw_push_ready),
      .push_data_i (aw_push_data),
      .pop_valid_o (aw_pop_valid),
      .pop_ready_i (axi_rsp_i.aw_ready),
      .pop_data_o  (aw_pop_data),
      .count_o     (aw_count)
  );

  idscp_fifo_sync #(
      .Width      (WW),
      .Depth      (2),
      .FallThrough(1'b0)
  ) u_w_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(wr_push),
      .push_ready_o(w_push_ready),
      .push_data_i (w_push_data),
      .pop_valid_o (w_pop_valid),
      .pop_ready_i (axi_rsp_i.w_ready),
      .pop_data_o  (w_pop_data),
      .count_o     (w_count)
  );

  assign sb_wr_ready_o  = aw_push_ready && w_push_ready && wr_gnt[0];
  assign unc_wr_ready_o = aw_push_ready && w_push_ready && wr_gnt[1];

  // ------------------------------------------------------------------------------------------
  // AXI4 request outputs
  // ------------------------------------------------------------------------------------------
  always_comb begin
    axi_req_o          = '0;
    axi_req_o.aw       = axi_mgr_ax_t'(aw_pop_data);
    axi_req_o.aw_valid = aw_pop_valid;
    axi_req_o.w        = axi_mgr_w_t'(w_pop_data);
    axi_req_o.w_valid  = w_pop_valid;
    axi_req_o.b_ready  = 1'b1;
    axi_req_o.ar       = axi_mgr_ax_t'(ar_pop_data);
    axi_req_o.ar_valid = ar_pop_valid;
    axi_req_o.r_ready  = 1'b1;
  end

  // ------------------------------------------------------------------------------------------
  // Response routing by ID class
  // ------------------------------------------------------------------------------------------
  assign r_o            = axi_rsp_i.r;
  assign mshr_r_valid_o = axi_rsp_i.r_valid && (axi_rsp_i.r.id.class_ == IdClassDcacheRefill);
  assign unc_r_valid_o  = axi_rsp_i.r_valid && (axi_rsp_i.r.id.class_ == IdClassCmpUncached);
  assign b_o            = axi_rsp_i.b;
  assign sb_b_valid_o   = axi_rsp_i.b_valid && (axi_rsp_i.b.id.class_ == IdClassStoreBuf);
  assign unc_b_valid_o  = axi_rsp_i.b_valid && (axi_rsp_i.b.id.class_ == IdClassCmpUncached);

  // Counts are only observed by the FIFOs' own assertions.
  logic unused_counts;
  assign unused_counts = ^{ar_count, aw_count, w_count};

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
  logic aw_stall;
  logic w_stall;
  logic ar_stall;

  assign aw_stall = axi_req_o.aw_valid && !axi_rsp_i.aw_ready;
  assign w_stall  = axi_req_o.w_valid && !axi_rsp_i.w_ready;
  assign ar_stall = axi_req_o.ar_valid && !axi_rsp_i.ar_ready;

  `IDSCP_ASSERT(ArGrantOneHot, $onehot0(ar_gnt))
  `IDSCP_ASSERT(WrGrantOneHot, $onehot0(wr_gnt))
  `IDSCP_ASSERT(RClassKnown, axi_rsp_i.r_valid |-> (mshr_r_valid_o || unc_r_valid_o))
  `IDSCP_ASSERT(BClassKnown, axi_rsp_i.b_valid |-> (sb_b_valid_o || unc_b_valid_o))
  `IDSCP_ASSERT(AwHeld, aw_stall |=> (axi_req_o.aw_valid && $stable(axi_req_o.aw)))
  `IDSCP_ASSERT(WHeld, w_stall |=> (axi_req_o.w_valid && $stable(axi_req_o.w)))
  `IDSCP_ASSERT(ArHeld, ar_stall |=> (axi_req_o.ar_valid && $stable(axi_req_o.ar)))
  `IDSCP_ASSERT_KNOWN(AwValidKnown, axi_req_o.aw_valid)
  `IDSCP_ASSERT_KNOWN(WValidKnown, axi_req_o.w_valid)
  `IDSCP_ASSERT_KNOWN(ArValidKnown, axi_req_o.ar_valid)
  `IDSCP_ASSERT_KNOWN_IF(AwKnown, axi_req_o.aw, axi_req_o.aw_valid)
  `IDSCP_ASSERT_KNOWN_IF(WKnown, axi_req_o.w, axi_req_o.w_valid)
  `IDSCP_ASSERT_KNOWN_IF(ArKnown, axi_req_o.ar, axi_req_o.ar_valid)

endmodule
