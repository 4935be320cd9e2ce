// Hsiao (39,32) SECDED encoder.
//
// code_o = {check, data}: the 7 check bits sit above the 32 data bits. Check bit i is the
// XOR of the data bits selected by Secded3932DataMask[i] (generated table in
// idscp_secded_pkg). Combinational, no handshake; about four XOR levels deep.
module idscp_secded_39_32_enc
  import idscp_secded_pkg::*;
(
    input  logic [31:0] data_i,  // data word
    output logic [38:0] code_o   // {check, data}
);

  `include "idscp_assert.svh"

  localparam int unsigned DataW = Secded3932DataW;
  localparam int unsigned CheckW = Secded3932CheckW;

  `IDSCP_PARAM_CHECK(gen_width_check, (DataW == 32) && (CheckW == 7),
                     "idscp_secded_39_32_enc: table widths do not match the code")

  logic [CheckW-1:0] check;

  always_comb begin
    for (int unsigned i = 0; i < CheckW; i++) begin
      check[i] = ^(data_i & Secded3932DataMask[i]);
    end
  end

  assign code_o = {check, data_i};

endmodule
