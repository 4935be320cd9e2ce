// Reset-domain crossing: the asynchronous reset of another domain, brought into the clk_i
// domain as a reset that asserts and releases on clk_i edges.
//
// rst_ni may fall at any time and for any length. A reset synchronizer (idscp_rst_sync) holds
// it until the second clk_i edge after rst_ni rises; two assertion flops then take that level
// on clk_i edges. rst_no falls two to three clk_i edges after rst_ni falls and rises four edges
// after rst_ni rises; it comes straight from a flop, so logic of clk_i that reads it, or is
// reset by it, sees the other domain's reset only as a change launched by a clk_i edge (timed
// like data), never inside the setup window of its own edges. The only clk_i flops that see
// rst_ni itself are the reset synchronizer's, at their asynchronous reset. The assertion flops
// have no reset: a reset would make the assertion asynchronous again. They reach the reset
// state two edges after rst_ni falls, so clk_i must run while rst_ni is low, as for the release
// of any reset synchronizer. test_mode_i passes rst_ni through to rst_no (static, for scan
// test). up_o is the same level from a flop of its own, for logic that reads it as data, so
// that no net is both a reset and data.
module idscp_rdc_sync (
    input  logic clk_i,        // clock of the domain that receives the reset
    input  logic rst_ni,       // the other domain's reset, asynchronous
    input  logic test_mode_i,  // bypass: rst_no follows rst_ni
    output logic rst_no,       // rst_ni, asserted and released on clk_i edges
    output logic up_o          // rst_no as a level: high while the other domain is out of reset
);

  `include "idscp_assert.svh"

  logic rst_held_n;

  idscp_rst_sync u_rst_sync (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .test_mode_i(1'b0),
      .rst_no     (rst_held_n)
  );

  (* async_reg = "true" *)logic assert_meta_q;
  (* async_reg = "true" *)logic assert_out_q;
  logic up_q;

  always_ff @(posedge clk_i) begin
    assert_meta_q <= rst_held_n;
    assert_out_q  <= assert_meta_q;
    up_q          <= assert_meta_q;
  end

  assign rst_no = test_mode_i ? rst_ni : assert_out_q;
  assign up_o   = up_q;

  // Known once the held reset has been low for two edges, that is from its release on (and
  // rst_ni high, so that a first edge before the reset reached the synchronizer is not taken).
  `IDSCP_ASSERT_KNOWN(RstKnown, {rst_no, up_o}, clk_i, rst_ni && rst_held_n)
  `IDSCP_ASSERT(UpIsReset, test_mode_i || (up_o == rst_no), clk_i, rst_ni && rst_held_n)

endmodule
