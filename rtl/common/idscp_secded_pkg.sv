// Idaho-SCP SECDED parity-check tables.
//
// GENERATED FILE, do not edit: written by util/gen_secded.py.
// Hsiao (39,32) and (72,64) codes. Code word layout: {check, data}, check bits
// on top. <Code>DataMask[i] selects the data bits whose XOR is check bit i;
// <Code>Column[j] is the syndrome of a single error in data bit j. A single
// error in check bit i gives the unit syndrome (1 << i).
package idscp_secded_pkg;

  // (39,32): 32 data bits, 7 check bits; row weights 14, 14, 14, 14, 14, 13, 13.
  localparam int unsigned Secded3932DataW = 32;
  localparam int unsigned Secded3932CheckW = 7;

  localparam logic [6:0][31:0] Secded3932DataMask = {
    32'h3254ca54,  // check bit 6
    32'h49932952,  // check bit 5
    32'ha62ca54a,  // check bit 4
    32'h995294aa,  // check bit 3
    32'h64ca5329,  // check bit 2
    32'h53294ca5,  // check bit 1
    32'h8ca53295  // check bit 0
  };

  localparam logic [31:0][6:0] Secded3932Column = {
    7'h19,  // data bit 31
    7'h26,  // data bit 30
    7'h54,  // data bit 29
    7'h4a,  // data bit 28
    7'h29,  // data bit 27
    7'h15,  // data bit 26
    7'h52,  // data bit 25
    7'h2a,  // data bit 24
    7'h25,  // data bit 23
    7'h4c,  // data bit 22
    7'h13,  // data bit 21
    7'h68,  // data bit 20
    7'h16,  // data bit 19
    7'h51,  // data bit 18
    7'h2c,  // data bit 17
    7'h23,  // data bit 16
    7'h58,  // data bit 15
    7'h46,  // data bit 14
    7'h31,  // data bit 13
    7'h0d,  // data bit 12
    7'h62,  // data bit 11
    7'h1a,  // data bit 10
    7'h45,  // data bit 9
    7'h34,  // data bit 8
    7'h0b,  // data bit 7
    7'h70,  // data bit 6
    7'h0e,  // data bit 5
    7'h61,  // data bit 4
    7'h1c,  // data bit 3
    7'h43,  // data bit 2
    7'h38,  // data bit 1
    7'h07  // data bit 0
  };

  // (72,64): 64 data bits, 8 check bits; row weights 26, 26, 26, 26, 26, 26, 26, 26.
  localparam int unsigned Secded7264DataW = 64;
  localparam int unsigned Secded7264CheckW = 8;

  localparam logic [7:0][63:0] Secded7264DataMask = {
    64'hdaed348d221a4420,  // check bit 7
    64'hd6daaa4a91152210,  // check bit 6
    64'hb6b65926488c9108,  // check bit 5
    64'hb571c711c4438884,  // check bit 4
    64'had0fc0f03c207842,  // check bit 3
    64'h6d003ff003e007c1,  // check bit 2
    64'h6b00000fffe0003f,  // check bit 1
    64'h5b000000001fffff  // check bit 0
  };

  localparam logic [63:0][7:0] Secded7264Column = {
    8'hf8,  // data bit 63
    8'hc7,  // data bit 62
    8'h3e,  // data bit 61
    8'hf1,  // data bit 60
    8'h8f,  // data bit 59
    8'h7c,  // data bit 58
    8'he3,  // data bit 57
    8'h1f,  // data bit 56
    8'he0,  // data bit 55
    8'hd0,  // data bit 54
    8'hb0,  // data bit 53
    8'h70,  // data bit 52
    8'hc8,  // data bit 51
    8'ha8,  // data bit 50
    8'h68,  // data bit 49
    8'h98,  // data bit 48
    8'h58,  // data bit 47
    8'h38,  // data bit 46
    8'hc4,  // data bit 45
    8'ha4,  // data bit 44
    8'h64,  // data bit 43
    8'h94,  // data bit 42
    8'h54,  // data bit 41
    8'h34,  // data bit 40
    8'h8c,  // data bit 39
    8'h4c,  // data bit 38
    8'h2c,  // data bit 37
    8'h1c,  // data bit 36
    8'hc2,  // data bit 35
    8'ha2,  // data bit 34
    8'h62,  // data bit 33
    8'h92,  // data bit 32
    8'h52,  // data bit 31
    8'h32,  // data bit 30
    8'h8a,  // data bit 29
    8'h4a,  // data bit 28
    8'h2a,  // data bit 27
    8'h1a,  // data bit 26
    8'h86,  // data bit 25
    8'h46,  // data bit 24
    8'h26,  // data bit 23
    8'h16,  // data bit 22
    8'h0e,  // data bit 21
    8'hc1,  // data bit 20
    8'ha1,  // data bit 19
    8'h61,  // data bit 18
    8'h91,  // data bit 17
    8'h51,  // data bit 16
    8'h31,  // data bit 15
    8'h89,  // data bit 14
    8'h49,  // data bit 13
    8'h29,  // data bit 12
    8'h19,  // data bit 11
    8'h85,  // data bit 10
    8'h45,  // data bit 9
    8'h25,  // data bit 8
    8'h15,  // data bit 7
    8'h0d,  // data bit 6
    8'h83,  // data bit 5
    8'h43,  // data bit 4
    8'h23,  // data bit 3
    8'h13,  // data bit 2
    8'h0b,  // data bit 1
    8'h07  // data bit 0
  };

endpackage
