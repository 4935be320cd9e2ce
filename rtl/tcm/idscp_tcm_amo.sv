// TCM atomic memory operation arithmetic.
//
// Computes the value an AMO writes back from the old memory word and the operand (RISC-V A
// extension, 32-bit: swap, add, xor, and, or, signed and unsigned min and max). Combinational,
// no handshake. Longest path: one 33-bit subtract for the compares or the 32-bit add, then a
// result mux; it sits after the SECDED decoder in the bank's read-data stage.
module idscp_tcm_amo
  import idscp_pkg::*;
(
    input  idscp_amo_e        op_i,       // operation; AmoNone returns the old word
    input  logic       [31:0] old_i,      // corrected old memory word
    input  logic       [31:0] operand_i,  // rs2 value
    output logic       [31:0] result_o    // value to write back
);

  `include "idscp_assert.svh"

  logic [31:0] sum;
  logic        old_lt_signed;
  logic        old_lt_unsigned;

  assign sum = old_i + operand_i;

  // One unsigned compare (a 32-bit borrow chain) serves both: with differing signs the sign
  // of old decides the signed order, otherwise the unsigned compare does.
  assign old_lt_unsigned = (old_i < operand_i);
  assign old_lt_signed = (old_i[31] != operand_i[31]) ? old_i[31] : old_lt_unsigned;

  always_comb begin
    result_o = old_i;
    unique case (op_i)
      AmoSwap: result_o = operand_i;
      AmoAdd:  result_o = sum;
      AmoXor:  result_o = old_i ^ operand_i;
      AmoAnd:  result_o = old_i & operand_i;
      AmoOr:   result_o = old_i | operand_i;
      AmoMin:  result_o = old_lt_signed ? old_i : operand_i;
      AmoMax:  result_o = old_lt_signed ? operand_i : old_i;
      AmoMinu: result_o = old_lt_unsigned ? old_i : operand_i;
      AmoMaxu: result_o = old_lt_unsigned ? operand_i : old_i;
      default: result_o = old_i;
    endcase
  end

  // Each result against the A extension's definition of the operation, written independently
  // of the shared compare above; known for known inputs.
  `IDSCP_ASSERT_COMB(AmoAddMatches, (op_i != AmoAdd) || (result_o == old_i + operand_i))
  `IDSCP_ASSERT_COMB(AmoSwapMatches, (op_i != AmoSwap) || (result_o == operand_i))
  `IDSCP_ASSERT_COMB(AmoMinMatches, (op_i != AmoMin) || (result_o == (($signed(old_i) < $signed
                     (operand_i)) ? old_i : operand_i)))
  `IDSCP_ASSERT_COMB(AmoMaxMatches, (op_i != AmoMax) || (result_o == (($signed(old_i) < $signed
                     (operand_i)) ? operand_i : old_i)))
  `IDSCP_ASSERT_COMB(AmoMinuMatches,
                     (op_i != AmoMinu) || (result_o == ((old_i < operand_i) ? old_i : operand_i)))
  `IDSCP_ASSERT_COMB_KNOWN_IF(AmoResultKnown, result_o, !$isunknown({op_i, old_i, operand_i}))

endmodule
