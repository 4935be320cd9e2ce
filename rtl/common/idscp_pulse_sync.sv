// Single-cycle pulse transfer between asynchronous clock domains.
//
// A source pulse toggles a level in the source domain; the level crosses through
// idscp_sync_2ff and an edge detector in the destination domain turns each toggle back into a
// one-cycle dst_pulse_o. Latency: two to three destination edges after the source edge. Source
// pulses must be at least three destination cycles apart, otherwise two pulses merge or are lost.
module idscp_pulse_sync (
    // Source domain
    input  logic src_clk_i,
    input  logic src_rst_ni,
    input  logic src_pulse_i,  // one-cycle event
    // Destination domain
    input  logic dst_clk_i,
    input  logic dst_rst_ni,
    output logic dst_pulse_o   // one-cycle event
);

  `include "idscp_assert.svh"

  logic src_level_q;
  logic dst_level;
  logic dst_level_q;

  always_ff @(posedge src_clk_i or negedge src_rst_ni) begin
    if (!src_rst_ni) begin
      src_level_q <= 1'b0;
    end else if (src_pulse_i) begin
      src_level_q <= !src_level_q;
    end
  end

  idscp_sync_2ff #(
      .Width   (1),
      .ResetVal(1'b0)
  ) u_sync (
      .clk_i (dst_clk_i),
      .rst_ni(dst_rst_ni),
      .d_i   (src_level_q),
      .q_o   (dst_level)
  );

  always_ff @(posedge dst_clk_i or negedge dst_rst_ni) begin
    if (!dst_rst_ni) begin
      dst_level_q <= 1'b0;
    end else begin
      dst_level_q <= dst_level;
    end
  end

  assign dst_pulse_o = dst_level ^ dst_level_q;

  `IDSCP_ASSERT_KNOWN(SrcPulseKnown, src_pulse_i, src_clk_i, src_rst_ni)
  `IDSCP_ASSERT_KNOWN(DstPulseKnown, dst_pulse_o, dst_clk_i, dst_rst_ni)

endmodule
