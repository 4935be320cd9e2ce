// Control-core trigger match (combinational, part of MEM/WB).
//
// Compares the four triggers of the debug module with the instruction in the first cycle of
// MEM/WB: execute triggers with its pc, load and store triggers with the bytes of its access
// (the trigger address's byte within the aligned word of the access address, among the bytes
// the access covers). Inputs are flops (the trigger configuration from the debug module's
// registers, the EX/MEM register); the compares run in parallel with the data PMP check:
// a 31-bit and a 30-bit equality per trigger and a byte select, about 6 gate levels.
module idscp_ctrl_trig
  import idscp_pkg::*;
  import idscp_ctrl_pkg::*;
(
    input  idscp_dbg_trig_t               trig_i,
    input  logic            [       31:1] pc_i,
    input  logic            [       31:2] addr_i,      // word of the data address
    input  logic                          load_i,
    input  logic                          store_i,
    input  logic            [        3:0] bytes_i,     // bytes of the access within its word
    output logic            [NumTrig-1:0] exec_hit_o,
    output logic            [NumTrig-1:0] data_hit_o
);

  `include "idscp_assert.svh"

  always_comb begin : p_match
    for (int unsigned t = 0; t < NumTrig; t++) begin
      logic word_eq;
      logic byte_in;
      word_eq = (trig_i.addr[t][31:2] == addr_i[31:2]);
      byte_in = bytes_i[trig_i.addr[t][1:0]];
      exec_hit_o[t] = trig_i.exec_en[t] && (trig_i.addr[t] == {pc_i, 1'b0});
      data_hit_o[t] = ((trig_i.load_en[t] && load_i) || (trig_i.store_en[t] && store_i)) &&
                      word_eq && byte_in;
    end
  end

  // The action is applied by MEM/WB.
  logic unused_action;
  assign unused_action = ^trig_i.action_exc;

  // A hit needs its trigger enabled for that kind of access; the hits are known for known
  // inputs.
  for (genvar t = 0; t < NumTrig; t++) begin : g_assert
    `IDSCP_ASSERT_COMB(TrigExecEnabled, !exec_hit_o[t] || trig_i.exec_en[t])
    `IDSCP_ASSERT_COMB(
        TrigDataEnabled,
        !data_hit_o[t] || (trig_i.load_en[t] && load_i) || (trig_i.store_en[t] && store_i))
  end
  `IDSCP_ASSERT_COMB_KNOWN_IF(TrigHitKnown, {exec_hit_o, data_hit_o}, !$isunknown
                              ({trig_i, pc_i, addr_i, load_i, store_i, bytes_i}))

endmodule
