// Reset-state flag: a register that tells whether a reset domain is out of reset.
//
// released_o is cleared asynchronously with rst_ni and set on the first clk_i edge after rst_ni
// rises, so it follows the domain's reset release by one edge. A reader samples this flop, never
// the reset net itself: a reset net drives every flop of its domain and stays unbuffered until
// clock-tree synthesis, so as data it would have neither a bounded delay nor a timing check.
// The flag falls asynchronously with the reset, so a reader in another reset domain takes it
// through a synchronizer (idscp_sync_2ff). The output comes straight from the flop.
module idscp_rst_state (
    input  logic clk_i,      // clock of the reset domain
    input  logic rst_ni,     // the domain's reset (asynchronous assertion, synchronous release)
    output logic released_o  // 1: the domain is out of reset
);

  `include "idscp_assert.svh"

  logic released_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      released_q <= 1'b0;
    end else begin
      released_q <= 1'b1;
    end
  end

  assign released_o = released_q;

  `IDSCP_ASSERT_KNOWN(ReleasedKnown, released_o)

endmodule
