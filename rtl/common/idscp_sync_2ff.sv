// Two-flop synchronizer into the clk_i domain.
//
// For single-bit levels or Gray-coded values only: each bit is synchronized independently, so a
// multi-bit value that changes in more than one bit at a time may be seen torn. Latency: two to
// three clk_i edges. Both flops reset asynchronously to ResetVal. This cell is the place where
// the timing constraints of a level crossing attach (the first flop is sync_meta_q).
module idscp_sync_2ff #(
    parameter int unsigned             Width    = 1,
    parameter logic        [Width-1:0] ResetVal = '0
) (
    input  logic             clk_i,   // destination clock
    input  logic             rst_ni,  // destination reset
    input  logic [Width-1:0] d_i,     // asynchronous input
    output logic [Width-1:0] q_o      // synchronized output
);

  `include "idscp_assert.svh"

  `IDSCP_PARAM_CHECK(gen_width_check, Width >= 1, "idscp_sync_2ff: Width must be at least 1")

  (* async_reg = "true" *)logic [Width-1:0] sync_meta_q;
  (* async_reg = "true" *)logic [Width-1:0] sync_out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_meta_q <= ResetVal;
      sync_out_q  <= ResetVal;
    end else begin
      sync_meta_q <= d_i;
      sync_out_q  <= sync_meta_q;
    end
  end

  assign q_o = sync_out_q;

  `IDSCP_ASSERT_KNOWN(QKnown, q_o)

endmodule
