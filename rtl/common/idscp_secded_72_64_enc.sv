// Hsiao (72,64) SECDED encoder.
//
// code_o = {check, data}: the 8 check bits sit above the 64 data bits. Check bit i is the
// XOR of the data bits selected by Secded7264DataMask[i] (generated table in
// idscp_secded_pkg). Combinational, no handshake; about four XOR levels deep.
module idscp_secded_72_64_enc
  import idscp_secded_pkg::*;
(
    input  logic [63:0] data_i,  // data word
    output logic [71:0] code_o   // {check, data}
);

  `include "idscp_assert.svh"

  localparam int unsigned DataW = Secded7264DataW;
  localparam int unsigned CheckW = Secded7264CheckW;

  `IDSCP_PARAM_CHECK(gen_width_check, (DataW == 64) && (CheckW == 8),
                     "idscp_secded_72_64_enc: table widths do not match the code")

  logic [CheckW-1:0] check;

  always_comb begin
    for (int unsigned i = 0; i < CheckW; i++) begin
      check[i] = ^(data_i & Secded7264DataMask[i]);
    end
  end

  assign code_o = {check, data_i};

endmodule
