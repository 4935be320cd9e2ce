// Register-file error injection of one compute hart (error management unit register
// InjRegfile0 + hart).
//
// While inj_i.arm is high, the hart's next register write (we_i: a write of x1 to x31 by WB,
// the divider or debug) stores its 33-bit word {parity, data} with bit bit_a inverted, and also
// bit_b when double_err (the same index twice inverts it once); an index past 32 inverts
// nothing and still completes. flip_o is combinational from we_i and the armed state, into the
// register file's write data (one XOR). done_o pulses one cycle after the injected write, from
// a flop; the unit clears arm on it, and until arm falls no further write is injected.
module idscp_cmp_rf_inj
  import idscp_pkg::*;
(
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  idscp_err_inj_t        inj_i,
    input  logic                  we_i,    // a register write of the hart in this cycle
    output logic           [32:0] flip_o,  // bits of the stored word to invert
    output logic                  done_o
);

  `include "idscp_assert.svh"

  logic        used_q;
  logic        done_q;
  logic        fire;
  logic [32:0] mask;

  always_comb begin
    for (int unsigned b = 0; b < 33; b++) begin
      mask[b] = (inj_i.bit_a == 7'(b)) || (inj_i.double_err && (inj_i.bit_b == 7'(b)));
    end
  end

  assign fire   = inj_i.arm && !used_q && we_i;
  assign flip_o = fire ? mask : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q <= 1'b0;
      done_q <= 1'b0;
    end else begin
      used_q <= (used_q || fire) && inj_i.arm;
      done_q <= fire;
    end
  end

  assign done_o = done_q;

  `IDSCP_ASSERT_KNOWN(ArmKnown, inj_i.arm)
  `IDSCP_ASSERT_KNOWN(DoneKnown, done_o)
  `IDSCP_ASSERT(OncePerArm, done_q |-> !fire)

endmodule
