// Four-phase request/acknowledge transfer of a multi-bit value between asynchronous domains.
//
// Source: a value is accepted when src_valid_i && src_ready_o; it is captured in a source
// register that stays stable until the transfer completes, and a request level rises. The
// request crosses through idscp_sync_2ff; the destination presents dst_valid_o with the held
// value (dst_data_o is driven by the source register, stable while dst_valid_o is high) and
// raises the acknowledge when dst_valid_o && dst_ready_i. The acknowledge crosses back, the
// source drops the request, the destination drops the acknowledge when it sees the request
// low, and src_ready_o rises again when the source sees the acknowledge low. One transfer at a
// time; a round trip takes about two synchronizer delays in each domain (4 to 6 edges each).
module idscp_cdc_handshake #(
    parameter int unsigned Width = 32
) (
    // Source domain
    input  logic             src_clk_i,
    // verilator lint_off SYNCASYNCNET
    input  logic             src_rst_ni,   // also sampled by the assertions' disable iff
    // verilator lint_on SYNCASYNCNET
    input  logic             src_valid_i,
    output logic             src_ready_o,  // idle: no transfer in progress
    input  logic [Width-1:0] src_data_i,
    // Destination domain
    input  logic             dst_clk_i,
    input  logic             dst_rst_ni,
    output logic             dst_valid_o,
    input  logic             dst_ready_i,
    output logic [Width-1:0] dst_data_o    // stable while dst_valid_o is high
);

  `include "idscp_assert.svh"

  `IDSCP_PARAM_CHECK(gen_width_check, Width >= 1, "idscp_cdc_handshake: Width must be >= 1")

  logic             src_req_q;
  logic             src_ack;
  logic [Width-1:0] src_data_q;
  logic             dst_req;
  logic             dst_ack_q;
  logic             src_fire;
  logic             dst_fire;

  // Source side: idle when neither the request nor the returned acknowledge is high.
  assign src_ready_o = !src_req_q && !src_ack;
  assign src_fire    = src_valid_i && src_ready_o;

  always_ff @(posedge src_clk_i or negedge src_rst_ni) begin
    if (!src_rst_ni) begin
      src_req_q <= 1'b0;
    end else if (src_fire) begin
      src_req_q <= 1'b1;
    end else if (src_ack) begin
      src_req_q <= 1'b0;
    end
  end

  // Held value: datapath register loaded only when idle.
  always_ff @(posedge src_clk_i) begin
    if (src_fire) begin
      src_data_q <= src_data_i;
    end
  end

  idscp_sync_2ff #(
      .Width   (1),
      .ResetVal(1'b0)
  ) u_sync_req (
      .clk_i (dst_clk_i),
      .rst_ni(dst_rst_ni),
      .d_i   (src_req_q),
      .q_o   (dst_req)
  );

  // Destination side: present the value while the request is seen and not yet acknowledged.
  assign dst_valid_o = dst_req && !dst_ack_q;
  assign dst_fire    = dst_valid_o && dst_ready_i;
  assign dst_data_o  = src_data_q;

  always_ff @(posedge dst_clk_i or negedge dst_rst_ni) begin
    if (!dst_rst_ni) begin
      dst_ack_q <= 1'b0;
    end else if (dst_fire) begin
      dst_ack_q <= 1'b1;
    end else if (!dst_req) begin
      dst_ack_q <= 1'b0;
    end
  end

  idscp_sync_2ff #(
      .Width   (1),
      .ResetVal(1'b0)
  ) u_sync_ack (
      .clk_i (src_clk_i),
      .rst_ni(src_rst_ni),
      .d_i   (dst_ack_q),
      .q_o   (src_ack)
  );

  `IDSCP_ASSERT_KNOWN(SrcValidKnown, src_valid_i, src_clk_i, src_rst_ni)
  `IDSCP_ASSERT_KNOWN(SrcReadyKnown, src_ready_o, src_clk_i, src_rst_ni)
  `IDSCP_ASSERT_KNOWN(DstValidKnown, dst_valid_o, dst_clk_i, dst_rst_ni)
  `IDSCP_ASSERT_KNOWN(DstReadyKnown, dst_ready_i, dst_clk_i, dst_rst_ni)
  `IDSCP_ASSERT_KNOWN_IF(DstDataKnown, dst_data_o, dst_valid_o, dst_clk_i, dst_rst_ni)
  `IDSCP_ASSERT(SrcDataHeld,
                (src_valid_i && !src_ready_o) |=> (!src_valid_i || src_ready_o || $stable
                (src_data_i)), src_clk_i, src_rst_ni)

endmodule
