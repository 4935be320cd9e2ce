// Triplicated register with majority vote and scrubbing feedback.
//
// Three copies of a Width-bit register. q_o is the bitwise majority of the copies. On every
// clock edge each copy loads en_i ? d_i : q_o, so a single upset in one copy is overwritten by
// the voted value on the next edge whether or not the register is enabled. mismatch_o is high
// in a cycle in which any bit of the three copies disagrees (combinational from the copies).
// Latency: one cycle, as a plain register. All copies reset asynchronously to ResetVal.
// The copies carry keep attributes (and the flops keep, for Yosys) so that synthesis cannot
// merge them; each copy is a separate named signal so fault injection can force one of them.
module idscp_tmr_reg #(
    parameter int unsigned             Width    = 1,
    parameter logic        [Width-1:0] ResetVal = '0
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    // Load interface
    input  logic             en_i,       // load d_i on this edge
    input  logic [Width-1:0] d_i,
    // Voted state
    output logic [Width-1:0] q_o,        // bitwise majority of the three copies
    output logic             mismatch_o  // some bit of the copies disagrees
);

  `include "idscp_assert.svh"

  `IDSCP_PARAM_CHECK(gen_width_check, Width >= 1, "idscp_tmr_reg: Width must be at least 1")

  (* keep *)
  logic [Width-1:0] copy_a_q;
  (* keep *)
  logic [Width-1:0] copy_b_q;
  (* keep *)
  logic [Width-1:0] copy_c_q;
  logic [Width-1:0] vote;
  logic [Width-1:0] next_state;

  // Bitwise majority of the three copies.
  always_comb begin
    vote = (copy_a_q & copy_b_q) | (copy_a_q & copy_c_q) | (copy_b_q & copy_c_q);
  end

  // Every copy loads the new value or, when not enabled, the voted value (scrubbing).
  always_comb begin
    next_state = en_i ? d_i : vote;
  end

  (* keep *)
  always_ff @(posedge clk_i or negedge rst_ni) begin : p_copy_a
    if (!rst_ni) begin
      copy_a_q <= ResetVal;
    end else begin
      copy_a_q <= next_state;
    end
  end

  (* keep *)
  always_ff @(posedge clk_i or negedge rst_ni) begin : p_copy_b
    if (!rst_ni) begin
      copy_b_q <= ResetVal;
    end else begin
      copy_b_q <= next_state;
    end
  end

  (* keep *)
  always_ff @(posedge clk_i or negedge rst_ni) begin : p_copy_c
    if (!rst_ni) begin
      copy_c_q <= ResetVal;
    end else begin
      copy_c_q <= next_state;
    end
  end

  assign q_o        = vote;
  assign mismatch_o = |((copy_a_q ^ copy_b_q) | (copy_a_q ^ copy_c_q));

  `IDSCP_ASSERT_KNOWN(QKnown, q_o)
  `IDSCP_ASSERT_KNOWN(MismatchKnown, mismatch_o)
  `IDSCP_ASSERT_KNOWN(EnKnown, en_i)

endmodule
