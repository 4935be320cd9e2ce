// Four-phase request/acknowledge transfer of a multi-bit value between asynchronous domains.
//
// Source: a value is accepted when src_valid_i && src_ready_o and captured in a source
// register that stays stable until the transfer completes; a request level rises and crosses
// through idscp_sync_2ff. The destination presents dst_valid_o with the held value (dst_data_o
// is the source register) and raises the acknowledge when dst_valid_o && dst_ready_i; it
// crosses back, the source drops the request, the destination drops the acknowledge when it
// sees the request low, and src_ready_o rises when the source sees the acknowledge low. One
// transfer at a time; a round trip takes about two synchronizer delays in each domain. After
// its reset the destination presents nothing until it has seen the request low, so a request
// left high by a source not yet reset is never taken as a new one.
// SrcUserReset = 1: src_valid_i and src_data_i come from logic reset by src_user_rst_ni,
// asserted asynchronously to src_rst_ni. The request then rises one source edge after the
// capture, from a flag that src_user_rst_ni clears: a user reset inside the setup window of
// the accepting edge (which can tear the captured value) clears it before the request could
// rise; one inside the window of the next edge meets a value held since the edge before. A
// whole value crosses or none. src_valid_i must be low, through the user reset too, in the
// cycle after an acceptance (a valid qualified by the user's own ready flop).
module idscp_cdc_handshake #(
    parameter int unsigned Width        = 32,
    parameter bit          SrcUserReset = 1'b0
) (
    // Source domain
    input  logic             src_clk_i,
    // verilator lint_off SYNCASYNCNET
    input  logic             src_rst_ni,       // transfer state; also sampled by disable iff
    // verilator lint_on SYNCASYNCNET
    input  logic             src_user_rst_ni,  // reset of the source's user (SrcUserReset)
    input  logic             src_valid_i,
    output logic             src_ready_o,      // idle: no transfer in progress
    input  logic [Width-1:0] src_data_i,
    // Destination domain
    input  logic             dst_clk_i,
    input  logic             dst_rst_ni,
    output logic             dst_valid_o,
    input  logic             dst_ready_i,
    output logic [Width-1:0] dst_data_o        // stable while dst_valid_o is high
);

  `include "idscp_assert.svh"

  `IDSCP_PARAM_CHECK(gen_width_check, Width >= 1, "idscp_cdc_handshake: Width must be >= 1")

  logic             src_req_q;
  logic             src_req_set;
  logic             src_busy_q;
  logic             src_ack;
  logic [Width-1:0] src_data_q;
  logic             dst_req;
  logic             dst_ack_q;
  logic             dst_armed_q;
  logic             src_fire;
  logic             dst_fire;

  // Source side: idle when no value is captured, the request is low and the returned
  // acknowledge is low.
  assign src_ready_o = !src_busy_q && !src_req_q && !src_ack;
  assign src_fire    = src_valid_i && src_ready_o;

  if (SrcUserReset) begin : gen_user_reset
    // src_busy_q (transfer state) marks the cycle after the capture, so the capture enable
    // does not depend on the user reset; src_pend_q (user reset) is the flag that raises the
    // request.
    logic src_pend_q;

    always_ff @(posedge src_clk_i or negedge src_rst_ni) begin
      if (!src_rst_ni) begin
        src_busy_q <= 1'b0;
      end else begin
        src_busy_q <= src_fire;
      end
    end

    always_ff @(posedge src_clk_i or negedge src_user_rst_ni) begin
      if (!src_user_rst_ni) begin
        src_pend_q <= 1'b0;
      end else begin
        src_pend_q <= src_fire;
      end
    end

    assign src_req_set = src_busy_q && src_pend_q;

    // The request never rises on the edge that captures the value.
    `IDSCP_ASSERT(ReqAfterCapture, src_fire |=> !src_req_q, src_clk_i, src_rst_ni)
  end else begin : gen_no_user_reset
    logic unused_user_rst;
    assign unused_user_rst = src_user_rst_ni;
    assign src_busy_q      = 1'b0;
    assign src_req_set     = src_fire;
  end

  always_ff @(posedge src_clk_i or negedge src_rst_ni) begin
    if (!src_rst_ni) begin
      src_req_q <= 1'b0;
    end else if (src_req_set) begin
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

  // Destination side: present the value while the request is seen and not yet acknowledged,
  // once the request has been seen low after the reset.
  assign dst_valid_o = dst_req && !dst_ack_q && dst_armed_q;
  assign dst_fire    = dst_valid_o && dst_ready_i;
  assign dst_data_o  = src_data_q;

  always_ff @(posedge dst_clk_i or negedge dst_rst_ni) begin
    if (!dst_rst_ni) begin
      dst_ack_q   <= 1'b0;
      dst_armed_q <= 1'b0;
    end else begin
      dst_armed_q <= dst_armed_q || !dst_req;
      if (dst_fire) begin
        dst_ack_q <= 1'b1;
      end else if (!dst_req) begin
        dst_ack_q <= 1'b0;
      end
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
  // The held value changes only on an accepting edge, never while a transfer is in progress.
  `IDSCP_ASSERT(HeldWhileBusy, !src_ready_o |=> $stable(src_data_q), src_clk_i, src_rst_ni)

endmodule
