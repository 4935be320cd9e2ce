// Idaho-SCP asap7 RAM macro selection.
//
// The table of the asap7 platform's RAM macros (words x bits and the area of the library
// view, in thousandths of a square micron) and the selection function used by the asap7
// versions of idscp_ram_1p, idscp_ram_2p and idscp_ram_2p_mask. An array of more than
// MacroMinBits bits is tiled from the macro kind of the smallest cost for its width and depth,
// the cost being the total macro area plus MacroCost per macro (placement halo, power straps
// and routing around it), so that a large array is not cut into many small macros; a smaller
// array stays in flops.
// One-port macros (fakeram*) have no write mask; the 1R1W register files (fakeregfile*) have a
// bit mask, which idscp_ram_2p drives all ones and idscp_ram_2p_mask from its write mask.
package idscp_ram_macro_pkg;

  localparam int unsigned MacroMinBits = 4096;
  localparam int unsigned MacroCost = 1000000;  // 1,000 square microns per macro

  typedef enum int unsigned {
    MacroNone   = 0,
    Fr7_2048x39,
    Fr7_256x32,
    Fr7_256x34,
    Fr7_128x64,
    Fr7_64x256,
    Fr7_256x256,
    Fr7_64x21,
    Fr7_64x25,
    Fr7_64x28,
    Fr_256x64,
    Fr_256x128,
    Fr_512x8,
    Fr_32x46,
    Fr_64x20,
    Fr_64x22,
    Rf_128x64,
    Rf_32x46,
    Rf_64x64
  } idscp_ram_macro_e;

  localparam int unsigned NumMacros1p = 15;
  localparam int unsigned NumMacros2p = 3;

  typedef struct packed {
    idscp_ram_macro_e kind;
    int unsigned      words;
    int unsigned      bits;
    int unsigned      area;   // library area x 1000
  } idscp_ram_macro_t;

  localparam idscp_ram_macro_t [NumMacros1p-1:0] Macros1p = '{
      '{kind: Fr_64x22, words: 64, bits: 22, area: 59122},
      '{kind: Fr_64x20, words: 64, bits: 20, area: 53748},
      '{kind: Fr_32x46, words: 32, bits: 46, area: 61810},
      '{kind: Fr_512x8, words: 512, bits: 8, area: 171993},
      '{kind: Fr_256x128, words: 256, bits: 128, area: 1375941},
      '{kind: Fr_256x64, words: 256, bits: 64, area: 687971},
      '{kind: Fr7_64x28, words: 64, bits: 28, area: 75247},
      '{kind: Fr7_64x25, words: 64, bits: 25, area: 67185},
      '{kind: Fr7_64x21, words: 64, bits: 21, area: 56435},
      '{kind: Fr7_256x256, words: 256, bits: 256, area: 2751883},
      '{kind: Fr7_64x256, words: 64, bits: 256, area: 1517411},
      '{kind: Fr7_128x64, words: 128, bits: 64, area: 343985},
      '{kind: Fr7_256x34, words: 256, bits: 34, area: 365484},
      '{kind: Fr7_256x32, words: 256, bits: 32, area: 343985},
      '{kind: Fr7_2048x39, words: 2048, bits: 39, area: 3353857}
  };

  localparam idscp_ram_macro_t [NumMacros2p-1:0] Macros2p = '{
      '{kind: Rf_64x64, words: 64, bits: 64, area: 229324},
      '{kind: Rf_32x46, words: 32, bits: 46, area: 82413},
      '{kind: Rf_128x64, words: 128, bits: 64, area: 275188}
  };

  function automatic int unsigned ceil_div(int unsigned num, int unsigned den);
    return (num + den - 1) / den;
  endfunction

  // Cost of tiling a Width x Depth array from one macro kind: area plus per-macro overhead.
  function automatic longint unsigned tile_area(int unsigned macro_bits, int unsigned macro_words,
                                                int unsigned macro_area, int unsigned width,
                                                int unsigned depth);
    return longint'(ceil_div(width, macro_bits)) * longint'(ceil_div(depth, macro_words)) *
        (longint'(macro_area) + longint'(MacroCost));
  endfunction

  // Macro of the smallest total area; MacroNone for arrays that stay in flops.
  function automatic idscp_ram_macro_t select_macro(bit two_port, int unsigned width,
                                                    int unsigned depth);
    idscp_ram_macro_t best;
    longint unsigned  best_area;
    longint unsigned  area;
    best      = '{kind: MacroNone, words: depth, bits: width, area: 0};
    best_area = '1;
    if (width * depth > MacroMinBits) begin
      if (two_port) begin
        for (int unsigned i = 0; i < NumMacros2p; i++) begin
          area = tile_area(Macros2p[i].bits, Macros2p[i].words, Macros2p[i].area, width, depth);
          if (area < best_area) begin
            best      = Macros2p[i];
            best_area = area;
          end
        end
      end else begin
        for (int unsigned i = 0; i < NumMacros1p; i++) begin
          area = tile_area(Macros1p[i].bits, Macros1p[i].words, Macros1p[i].area, width, depth);
          if (area < best_area) begin
            best      = Macros1p[i];
            best_area = area;
          end
        end
      end
    end
    return best;
  endfunction

endpackage
