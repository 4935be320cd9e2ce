// Compute pipeline two-stage multiplier (MUL, MULH, MULHSU, MULHU).
//
// Stage 1 (EX): both operands are extended to 33-bit signed numbers (sign or zero per op_i)
// and split into a signed upper part (17 bits) and an unsigned lower 16 bits; the four 17x17
// signed partial products (about 1.5 ns at the slow corner) are registered when en_i is high.
// Stage 2 (MEM): result_o sums the registered partial products (carry-save and one 64-bit add)
// and selects the lower or upper word; it is valid in the cycle after en_i and is registered by
// the pipeline's WB stage. Datapath registers only: no reset, loaded with en_i.
module idscp_cmp_mul
  import idscp_cmp_pipe_pkg::*;
(
    input  logic           clk_i,
    input  logic           rst_ni,   // for the assertions only: the registers have no reset
    // Stage 1
    input  logic           en_i,     // a multiply is in EX
    input  mul_op_e        op_i,
    input  logic    [31:0] a_i,
    input  logic    [31:0] b_i,
    // Stage 2
    output logic    [31:0] result_o  // product word of the multiply loaded in the previous cycle
);

  `include "idscp_assert.svh"

  localparam int unsigned HalfW = 16;
  localparam int unsigned PartW = 2 * (HalfW + 1);  // 17x17 signed product

  logic                    a_signed;
  logic                    b_signed;
  logic signed [  HalfW:0] a_hi;
  logic signed [  HalfW:0] a_lo;
  logic signed [  HalfW:0] b_hi;
  logic signed [  HalfW:0] b_lo;
  logic signed [PartW-1:0] pp_ll;
  logic signed [PartW-1:0] pp_lh;
  logic signed [PartW-1:0] pp_hl;
  logic signed [PartW-1:0] pp_hh;

  assign a_signed = (op_i == MulH) || (op_i == MulHsu);
  assign b_signed = (op_i == MulH);

  assign a_hi = $signed({a_signed & a_i[31], a_i[31:16]});
  assign b_hi = $signed({b_signed & b_i[31], b_i[31:16]});
  assign a_lo = $signed({1'b0, a_i[15:0]});
  assign b_lo = $signed({1'b0, b_i[15:0]});

  assign pp_ll = a_lo * b_lo;
  assign pp_lh = a_lo * b_hi;
  assign pp_hl = a_hi * b_lo;
  assign pp_hh = a_hi * b_hi;

  // Stage 1 registers.
  logic signed [PartW-1:0] mul_pp_ll;
  logic signed [PartW-1:0] mul_pp_lh;
  logic signed [PartW-1:0] mul_pp_hl;
  logic signed [PartW-1:0] mul_pp_hh;
  mul_op_e                 mul_op;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      mul_pp_ll <= pp_ll;
      mul_pp_lh <= pp_lh;
      mul_pp_hl <= pp_hl;
      mul_pp_hh <= pp_hh;
      mul_op    <= op_i;
    end
  end

  // Stage 2: product = ll + (lh + hl) * 2^16 + hh * 2^32, modulo 2^64.
  logic signed [63:0] product;

  assign product = 64'(mul_pp_ll) + (64'(mul_pp_lh) <<< HalfW) + (64'(mul_pp_hl) <<< HalfW) +
                   (64'(mul_pp_hh) <<< (2 * HalfW));

  assign result_o = (mul_op == MulLo) ? product[31:0] : product[63:32];

  // ------------------------------------------------------------------------------------------
  // Assertions (no reset: the checks follow a cycle with en_i): a known operation with en_i,
  // and a known stage-2 word after known operands.
  // ------------------------------------------------------------------------------------------
  `IDSCP_ASSERT_KNOWN_IF(MulOpKnown, op_i, en_i, clk_i, 1'b1)

  // The product word against the M extension's definition, computed on 33-bit operands
  // extended by the operation's signedness (the partial-product split above is not used).
`ifndef SYNTHESIS
  function automatic logic [31:0] ref_product(mul_op_e op, logic [31:0] a, logic [31:0] b);
    logic signed [32:0] a_ext;
    logic signed [32:0] b_ext;
    logic signed [63:0] full;
    a_ext = $signed({((op == MulH) || (op == MulHsu)) && a[31], a});
    b_ext = $signed({(op == MulH) && b[31], b});
    full  = 64'(a_ext) * 64'(b_ext);
    return (op == MulLo) ? full[31:0] : full[63:32];
  endfunction
`endif
  `IDSCP_ASSERT(MulProductMatches, $past(en_i) |-> (result_o == ref_product(
                                   $past(op_i), $past(a_i), $past(b_i))))
  `IDSCP_ASSERT_KNOWN_IF(MulResultKnown, result_o, $past(en_i) && !$isunknown($past({a_i, b_i})),
                         clk_i, 1'b1)

endmodule
