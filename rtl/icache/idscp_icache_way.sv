// One way of the instruction cache: metadata RAM and data RAM with parity.
//
// Metadata RAM (idscp_ram_2p): one row per set, {data parity of the line's four 8-byte words
// (8 bits), parity, valid, tag}, even parity over valid and tag, written whole. Data RAM
// (idscp_ram_2p): Sets * 4 8-byte words. Read: rd_req_i in cycle 0 gives the tag of rd_set_i
// and the data word rd_set_i/rd_word_i in cycle 1, with the parity checks (tag_perr_o,
// data_perr_o: the word's two parity bits from the metadata) combinational on the RAM outputs.
// Writes: one metadata write (a whole set word: tag, valid and the line's data parity) and one
// data write per cycle. The metadata write is registered before the RAM (address and data
// leave flops) and reaches it one cycle after meta_we_i; a read in the cycle of meta_we_i
// returns the word before the write, a read in any later cycle the written word. The RAMs'
// output for a read of the row being written is undefined: a metadata read of the set whose
// registered write reaches the RAM takes the registered word instead (the whole row, since a
// row holds one set), and the data RAM's word being written belongs to a line whose metadata
// is invalid (the refill invalidates its victim before the first beat), so a lookup and the
// scrubber ignore it. Contents are not reset. meta_wr_flip_i inverts bits of the written
// {parity, valid, tag} (error injection; data injection is applied by the caller to the data
// word and its parity bits).
module idscp_icache_way
  import idscp_icache_pkg::*;
#(
    parameter int unsigned Sets = 256,
    parameter int unsigned TagW = 18,
    // Derived, do not override
    parameter int unsigned IdxW = $clog2(Sets)
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    // Lookup read (cycle 0) and result (cycle 1)
    input  logic                             rd_req_i,
    input  logic [                 IdxW-1:0] rd_set_i,
    input  logic [             WordSelW-1:0] rd_word_i,
    output logic                             tag_valid_o,
    output logic [                 TagW-1:0] tag_o,
    output logic                             tag_perr_o,       // tag word parity error
    output logic [                     63:0] data_o,
    output logic [             DataParW-1:0] data_perr_o,      // parity error per 32 bits
    // Metadata write (invalidation, line fill)
    input  logic                             meta_we_i,
    input  logic [                 IdxW-1:0] meta_wr_set_i,
    input  logic                             meta_wr_valid_i,
    input  logic [                 TagW-1:0] meta_wr_tag_i,
    input  logic [BeatsPerLine*DataParW-1:0] meta_wr_dpar_i,   // data parity of the line
    input  logic [                 TagW+1:0] meta_wr_flip_i,   // bits of {parity, valid, tag}
    // Data write (refill beat, injection already applied)
    input  logic                             data_we_i,
    input  logic [        IdxW+WordSelW-1:0] data_wr_addr_i,
    input  logic [                     63:0] data_wr_i
);

  `include "idscp_assert.svh"

  localparam int unsigned TagWordW = TagW + 2;
  localparam int unsigned MetaW = TagWordW + LineParW;

  `IDSCP_PARAM_CHECK(gen_sets_check, (Sets >= 2) && idscp_cfg_pkg::is_pow2(Sets),
                     "idscp_icache_way: Sets must be a power of two, 2 or more")
  `IDSCP_PARAM_CHECK(gen_idxw_check, IdxW == $clog2(Sets),
                     "idscp_icache_way: IdxW is derived and must not be overridden")

  logic [   MetaW-1:0] meta_wr_word;
  logic [   MetaW-1:0] meta_ram_word;  // RAM output: the set word of the last read
  logic [   MetaW-1:0] meta_rd_word;
  logic [TagWordW-1:0] tag_wr_word;
  logic [TagWordW-1:0] tag_rd_word;
  logic [LineParW-1:0] line_par;
  logic [DataParW-1:0] word_par;
  logic [WordSelW-1:0] rd_word_q;  // word of the last read: its data parity bits
  logic                meta_wr_pend_q;  // metadata write registered, reaching the RAM now
  logic [    IdxW-1:0] meta_wr_set_q;
  logic [   MetaW-1:0] meta_wr_word_q;
  logic                rd_fwd_q;  // the last read was of the set of the registered write
  logic [   MetaW-1:0] rd_fwd_word_q;

  assign tag_wr_word  = {^{meta_wr_valid_i, meta_wr_tag_i}, meta_wr_valid_i, meta_wr_tag_i} ^
                        meta_wr_flip_i;
  assign meta_wr_word = {meta_wr_dpar_i, tag_wr_word};

  // Metadata write register: the write reaches the RAM one cycle after meta_we_i.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_wr_pend_q <= 1'b0;
    end else begin
      meta_wr_pend_q <= meta_we_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (meta_we_i) begin
      meta_wr_set_q  <= meta_wr_set_i;
      meta_wr_word_q <= meta_wr_word;
    end
  end

  // A read in the cycle in which the registered write reaches the RAM gets an undefined row
  // when it reads that set: it takes the registered word, which is the whole row. Reads of
  // other sets read other rows. The select and the word are held with the RAM output.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_fwd_q <= 1'b0;
    end else if (rd_req_i) begin
      rd_fwd_q <= meta_wr_pend_q && (meta_wr_set_q == rd_set_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_req_i && meta_wr_pend_q) begin
      rd_fwd_word_q <= meta_wr_word_q;
    end
  end

  idscp_ram_2p #(
      .Width(MetaW),
      .Depth(Sets)
  ) u_meta_ram (
      .clk_i    (clk_i),
      .rd_req_i (rd_req_i),
      .rd_addr_i(rd_set_i),
      .rd_data_o(meta_ram_word),
      .wr_req_i (meta_wr_pend_q),
      .wr_addr_i(meta_wr_set_q),
      .wr_data_i(meta_wr_word_q)
  );

  idscp_ram_2p #(
      .Width(64),
      .Depth(Sets * BeatsPerLine)
  ) u_data_ram (
      .clk_i    (clk_i),
      .rd_req_i (rd_req_i),
      .rd_addr_i({rd_set_i, rd_word_i}),
      .rd_data_o(data_o),
      .wr_req_i (data_we_i),
      .wr_addr_i(data_wr_addr_i),
      .wr_data_i(data_wr_i)
  );

  // Word of the last read (datapath, held with the RAM outputs).
  always_ff @(posedge clk_i) begin
    if (rd_req_i) begin
      rd_word_q <= rd_word_i;
    end
  end

  assign meta_rd_word = rd_fwd_q ? rd_fwd_word_q : meta_ram_word;
  assign tag_rd_word = meta_rd_word[TagWordW-1:0];
  assign line_par = meta_rd_word[MetaW-1:TagWordW];
  assign word_par = line_par[rd_word_q*DataParW+:DataParW];
  assign tag_o = tag_rd_word[TagW-1:0];
  assign tag_valid_o = tag_rd_word[TagW];
  assign tag_perr_o = ^tag_rd_word;
  assign data_perr_o[1] = word_par[1] ^ (^data_o[63:32]);
  assign data_perr_o[0] = word_par[0] ^ (^data_o[31:0]);

  // A data word read in the cycle in which it is written (undefined output) belongs to a line
  // whose metadata reads as invalid, or fails its parity, so no lookup or scrubber check uses
  // it.
  `IDSCP_ASSERT(DataRdwUnused, $past
                               (rd_req_i && data_we_i && (data_wr_addr_i == {rd_set_i, rd_word_i}))
                               |-> !(tag_valid_o && !tag_perr_o), clk_i, rst_ni)
  `IDSCP_ASSERT_KNOWN(MetaWeKnown, meta_we_i, clk_i, rst_ni)
  `IDSCP_ASSERT_KNOWN_IF(MetaWrSetKnown, meta_wr_set_i, meta_we_i, clk_i, rst_ni)
  `IDSCP_ASSERT_KNOWN(DataWeKnown, data_we_i, clk_i, rst_ni)

endmodule
