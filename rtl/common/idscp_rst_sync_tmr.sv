// Triplicated reset synchronizer: asynchronous assertion, synchronous release, majority output.
//
// Three independent two-flop chains, each as in idscp_rst_sync, all cleared asynchronously by
// rst_ni and released through their own flops. rst_no is the bitwise majority of the three chain
// outputs: it is asserted (low) only while at least two chains are in reset, so an upset of any
// single flop (a chain dropping to reset, or a chain released early) leaves the output alone.
// Assertion: rst_no falls within the voter delay after rst_ni falls. Release: when rst_ni rises,
// each chain releases on the second clk_i edge; rst_no rises when the second chain does, on the
// second edge as in idscp_rst_sync (or the third, where the rising rst_ni was too close to the
// first edge for two chains). Glitch freedom: the voter is the sum of the three pair products;
// while one input changes the other two hold the output through their own product, and during a
// reset all inputs move in one direction, so rst_no makes one clean transition each way. The
// release path (chain flop to voter to the reset pins) is a timed path: it belongs to the reset
// recovery check of the domain. test_mode_i bypasses the synchronizer (a static signal). The
// three chains and the voter carry keep attributes so synthesis cannot merge them.
module idscp_rst_sync_tmr (
    input  logic clk_i,        // clock of the reset domain
    input  logic rst_ni,       // asynchronous reset in
    input  logic test_mode_i,  // bypass: rst_no follows rst_ni
    output logic rst_no        // reset out, released synchronously to clk_i
);

  `include "idscp_assert.svh"

  localparam int unsigned NumChains = 3;

  (* keep *)
  logic [NumChains-1:0] chain_out;
  (* keep *)
  logic                 rst_vote;

  for (genvar c = 0; c < NumChains; c++) begin : gen_chain
    (* async_reg = "true", keep *)logic rst_meta_q;
    (* async_reg = "true", keep *)logic rst_out_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rst_meta_q <= 1'b0;
        rst_out_q  <= 1'b0;
      end else begin
        rst_meta_q <= 1'b1;
        rst_out_q  <= rst_meta_q;
      end
    end

    assign chain_out[c] = rst_out_q;
  end

  // Majority of the three chains: low only while two or three chains are in reset.
  assign rst_vote = (chain_out[0] & chain_out[1]) | (chain_out[1] & chain_out[2]) |
                    (chain_out[0] & chain_out[2]);

  assign rst_no = test_mode_i ? rst_ni : rst_vote;

  // No assertion compares the chains: they disagree exactly when an upset is being outvoted,
  // or for a cycle when metastability releases one chain an edge later than the others.
  `IDSCP_ASSERT_KNOWN(TestModeKnown, test_mode_i)
  `IDSCP_ASSERT_KNOWN(RstKnown, rst_no)

endmodule
