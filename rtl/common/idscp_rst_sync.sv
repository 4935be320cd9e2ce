// Reset synchronizer: asynchronous assertion, synchronous release.
//
// rst_no falls asynchronously with rst_ni and rises on the second clk_i edge after rst_ni
// rises. The output comes straight from a flop (or, in test mode, straight from rst_ni), so it
// cannot glitch. test_mode_i bypasses the synchronizer so that scan test controls the reset
// directly; it is a static signal.
module idscp_rst_sync (
    input  logic clk_i,        // clock of the reset domain
    input  logic rst_ni,       // asynchronous reset in
    input  logic test_mode_i,  // bypass: rst_no follows rst_ni
    output logic rst_no        // reset out, released synchronously to clk_i
);

  `include "idscp_assert.svh"

  (* async_reg = "true" *)logic rst_meta_q;
  (* async_reg = "true" *)logic rst_out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rst_meta_q <= 1'b0;
      rst_out_q  <= 1'b0;
    end else begin
      rst_meta_q <= 1'b1;
      rst_out_q  <= rst_meta_q;
    end
  end

  assign rst_no = test_mode_i ? rst_ni : rst_out_q;

  `IDSCP_ASSERT_KNOWN(TestModeKnown, test_mode_i)
  `IDSCP_ASSERT_KNOWN(RstKnown, rst_no)

endmodule
