// Bitwise majority voter of three copies: the technology wrapper of a majority gate.
//
// y_o[i] is the majority of a_i[i], b_i[i] and c_i[i]. Latency: combinational, one gate level.
// This is the behavioural model, read by simulation and lint (rtl/common/vote.f). Synthesis
// reads the asap7 wrapper in its place (syn/cells/vote.f), which instantiates one library
// majority cell per bit: a library cell is not merged with an identical one by synthesis, so
// the three voters of a triplicated register stay three cells in the netlist, and the netlist
// check can find each of them by its cell type. The function is symmetric; callers connect the
// inputs in a different order for each copy's voter so that no two instances are identical.
module idscp_tmr_vote #(
    parameter int unsigned Width = 1
) (
    input  logic [Width-1:0] a_i,  // first copy
    input  logic [Width-1:0] b_i,  // second copy
    input  logic [Width-1:0] c_i,  // third copy
    output logic [Width-1:0] y_o   // bitwise majority
);

  `include "idscp_assert.svh"

  `IDSCP_PARAM_CHECK(gen_width_check, Width >= 1, "idscp_tmr_vote: Width must be at least 1")

  assign y_o = (a_i & b_i) | (a_i & c_i) | (b_i & c_i);

  // Wherever two copies agree the output is their value (the single-upset guarantee), written
  // per pair of copies rather than as the sum of products above.
  `IDSCP_ASSERT_COMB(VoteAbAgree, ((~(a_i ^ b_i)) & (y_o ^ a_i)) == '0)
  `IDSCP_ASSERT_COMB(VoteAcAgree, ((~(a_i ^ c_i)) & (y_o ^ a_i)) == '0)
  `IDSCP_ASSERT_COMB(VoteBcAgree, ((~(b_i ^ c_i)) & (y_o ^ b_i)) == '0)

endmodule
