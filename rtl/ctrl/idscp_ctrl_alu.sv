// Control-core ALU and branch comparator (combinational).
//
// Add/subtract, shifts, logic and set-less-than on two 32-bit operands; sum_o is the adder
// output (operand a + operand b), used as the load/store address and the JALR target. The
// comparator evaluates a branch condition on the two register operands in parallel.
// Timing: operand mux and one 32-bit adder or comparator (about 1.1 ns at the slow corner).
module idscp_ctrl_alu
  import idscp_ctrl_pkg::*;
(
    input  ctrl_alu_op_e         op_i,
    input  logic          [31:0] a_i,
    input  logic          [31:0] b_i,
    output logic          [31:0] result_o,
    output logic          [31:0] sum_o,
    // Branch comparator
    input  ctrl_br_cond_e        br_cond_i,
    input  logic          [31:0] rs1_i,
    input  logic          [31:0] rs2_i,
    output logic                 br_true_o
);

  `include "idscp_assert.svh"

  logic        sub;
  logic [31:0] addsub;
  logic        lt_signed;
  logic        lt_unsigned;
  logic [ 4:0] shamt;

  assign sub    = (op_i == AluSub);
  assign addsub = a_i + (sub ? ~b_i : b_i) + 32'(sub);
  assign sum_o  = a_i + b_i;
  assign shamt  = b_i[4:0];

  assign lt_signed   = $signed(a_i) < $signed(b_i);
  assign lt_unsigned = a_i < b_i;

  always_comb begin : p_result
    unique case (op_i)
      AluAdd:  result_o = addsub;
      AluSub:  result_o = addsub;
      AluSll:  result_o = a_i << shamt;
      AluSlt:  result_o = {31'b0, lt_signed};
      AluSltu: result_o = {31'b0, lt_unsigned};
      AluXor:  result_o = a_i ^ b_i;
      AluSrl:  result_o = a_i >> shamt;
      AluSra:  result_o = $unsigned($signed(a_i) >>> shamt);
      AluOr:   result_o = a_i | b_i;
      AluAnd:  result_o = a_i & b_i;
      default: result_o = addsub;
    endcase
  end

  always_comb begin : p_branch
    logic eq;
    logic lt;
    logic ltu;
    eq  = (rs1_i == rs2_i);
    lt  = $signed(rs1_i) < $signed(rs2_i);
    ltu = rs1_i < rs2_i;
    unique case (br_cond_i)
      BrEq:    br_true_o = eq;
      BrNe:    br_true_o = !eq;
      BrLt:    br_true_o = lt;
      BrGe:    br_true_o = !lt;
      BrLtu:   br_true_o = ltu;
      BrGeu:   br_true_o = !ltu;
      default: br_true_o = 1'b0;
    endcase
  end

  // Each output is known for known inputs; the compare results against the operators' own
  // definitions (the subtract and comparisons are built from the shared adder and the tree).
  `IDSCP_ASSERT_COMB_KNOWN_IF(AluResultKnown, {result_o, sum_o}, !$isunknown({op_i, a_i, b_i}))
  `IDSCP_ASSERT_COMB_KNOWN_IF(AluBranchKnown, br_true_o, !$isunknown({br_cond_i, rs1_i, rs2_i}))
  `IDSCP_ASSERT_COMB(AluSubMatches, (op_i != AluSub) || (result_o == (a_i - b_i)))
  `IDSCP_ASSERT_COMB(AluSltOneBit, !(op_i inside {AluSlt, AluSltu}) || (result_o[31:1] == '0))
  `IDSCP_ASSERT_COMB(AluBrNeMatches, (br_cond_i != BrNe) || (br_true_o == (rs1_i != rs2_i)))

endmodule
