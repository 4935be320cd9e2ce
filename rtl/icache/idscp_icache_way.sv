// One way of the instruction cache: tag RAM and data RAM with parity.
//
// Tag RAM: Sets words of {parity, valid, tag}, even parity over valid and tag. Data RAM:
// Sets * 4 words of {parity of 63:32, parity of 31:0, data}. Read: rd_req_i in cycle 0
// gives the tag word of rd_set_i and the data word rd_set_i/rd_word_i in cycle 1, with the
// parity checks (tag_perr_o, data_perr_o) combinational on the RAM outputs. Writes: one tag
// write and one data write per cycle through the RAMs' write ports; a read of the entry being
// written returns the old value. Arrays are idscp_ram_2p; contents are not reset. The flip
// masks invert bits of the stored word (parity included) for error injection.
module idscp_icache_way
  import idscp_icache_pkg::*;
#(
    parameter int unsigned Sets = 256,
    parameter int unsigned TagW = 18,
    // Derived, do not override
    parameter int unsigned IdxW = $clog2(Sets)
) (
    input  logic                     clk_i,
    // Lookup read (cycle 0) and result (cycle 1)
    input  logic                     rd_req_i,
    input  logic [         IdxW-1:0] rd_set_i,
    input  logic [     WordSelW-1:0] rd_word_i,
    output logic                     tag_valid_o,
    output logic [         TagW-1:0] tag_o,
    output logic                     tag_perr_o,      // tag word parity error
    output logic [             63:0] data_o,
    output logic [     DataParW-1:0] data_perr_o,     // parity error per 32-bit half
    // Tag write
    input  logic                     tag_we_i,
    input  logic [         IdxW-1:0] tag_wr_set_i,
    input  logic                     tag_wr_valid_i,
    input  logic [         TagW-1:0] tag_wr_tag_i,
    input  logic [         TagW+1:0] tag_wr_flip_i,   // bits of {parity, valid, tag} to invert
    // Data write (refill beat)
    input  logic                     data_we_i,
    input  logic [IdxW+WordSelW-1:0] data_wr_addr_i,
    input  logic [             63:0] data_wr_i,
    input  logic [     DataRamW-1:0] data_wr_flip_i   // bits of {parity, data} to invert
);

  `include "idscp_assert.svh"

  localparam int unsigned TagRamW = TagW + 2;

  `IDSCP_PARAM_CHECK(gen_sets_check, (Sets >= 2) && idscp_cfg_pkg::is_pow2(Sets),
                     "idscp_icache_way: Sets must be a power of two, 2 or more")
  `IDSCP_PARAM_CHECK(gen_idxw_check, IdxW == $clog2(Sets),
                     "idscp_icache_way: IdxW is derived and must not be overridden")

  logic [ TagRamW-1:0] tag_wr_word;
  logic [ TagRamW-1:0] tag_rd_word;
  logic [DataRamW-1:0] data_wr_word;
  logic [DataRamW-1:0] data_rd_word;

  assign tag_wr_word  = {^{tag_wr_valid_i, tag_wr_tag_i}, tag_wr_valid_i, tag_wr_tag_i} ^
                        tag_wr_flip_i;
  assign data_wr_word = {^data_wr_i[63:32], ^data_wr_i[31:0], data_wr_i} ^ data_wr_flip_i;

  idscp_ram_2p #(
      .Width(TagRamW),
      .Depth(Sets)
  ) u_tag_ram (
      .clk_i    (clk_i),
      .rd_req_i (rd_req_i),
      .rd_addr_i(rd_set_i),
      .rd_data_o(tag_rd_word),
      .wr_req_i (tag_we_i),
      .wr_addr_i(tag_wr_set_i),
      .wr_data_i(tag_wr_word)
  );

  idscp_ram_2p #(
      .Width(DataRamW),
      .Depth(Sets * BeatsPerLine)
  ) u_data_ram (
      .clk_i    (clk_i),
      .rd_req_i (rd_req_i),
      .rd_addr_i({rd_set_i, rd_word_i}),
      .rd_data_o(data_rd_word),
      .wr_req_i (data_we_i),
      .wr_addr_i(data_wr_addr_i),
      .wr_data_i(data_wr_word)
  );

  assign tag_o          = tag_rd_word[TagW-1:0];
  assign tag_valid_o    = tag_rd_word[TagW];
  assign tag_perr_o     = ^tag_rd_word;
  assign data_o         = data_rd_word[63:0];
  assign data_perr_o[1] = data_rd_word[65] ^ (^data_rd_word[63:32]);
  assign data_perr_o[0] = data_rd_word[64] ^ (^data_rd_word[31:0]);

endmodule
