// Load-store unit data cache: one way.
//
// The way's tag RAM ({parity, valid, tag}), its shadow copy (read only by the prefetcher's
// probe), its line-wide data RAM (eight 39-bit SECDED codes, bit write mask) and its
// prefetched-line bits (flops, one per set). Cycle 0: rd_valid_i reads the tag and the whole
// line of rd_set_i. Cycle 1: tag parity check and compare with lk_tag_i (a way the caller marks
// lk_inv_i counts as invalid), SECDED decode of both words of block lk_blk_i, each replaced by
// the forwarded word of the write register when the caller's fwd_wr_i compare matched. Writes
// (chosen by the caller: sweep, invalidation or refill for the tag; refill or write register
// for the data) take effect at the end of their cycle. A read of an entry written in the same
// cycle returns undefined data (RAM wrappers): the caller marks such a tag read lk_inv_i, and
// such a data read lk_row_fwd_i, which decodes the block from lk_row_i (the row as written, a
// register of the caller) in place of the RAM's output. line_o is the RAM's line. Every tag
// write also writes the set's prefetched bit (tag_wr_pf_i); pf_clear_i clears the lookup set's
// bit. The probe (pf_rd_*) compares the shadow tag in the cycle after its read; a shadow parity
// error counts as a valid, matching line.
module idscp_lsu_dcache_way
  import idscp_lsu_pkg::*;
#(
    parameter int unsigned Sets = 256,
    // Derived, do not override
    parameter int unsigned IdxW = $clog2(Sets),
    parameter int unsigned TagW = 32 - IdxW - LineOffW,
    parameter int unsigned TagEntryW = TagW + 2,
    parameter int unsigned LineCodeW = LineWords * CodeW
) (
    input logic clk_i,
    input logic rst_ni,
    // Read (cycle 0)
    input logic rd_valid_i,
    input logic [IdxW-1:0] rd_set_i,
    // Tag write, and the prefetched bit written with it
    input logic tag_wr_req_i,
    input logic [IdxW-1:0] tag_wr_set_i,
    input logic [TagEntryW-1:0] tag_wr_data_i,
    input logic [TagEntryW-1:0] tag_inj_flip_i,  // inverted in the main copy only
    input logic tag_wr_pf_i,
    // Data write
    input logic data_wr_req_i,
    input logic [IdxW-1:0] data_wr_set_i,
    input logic [LineCodeW-1:0] data_wr_data_i,
    input logic [LineCodeW-1:0] data_wr_mask_i,
    // Prefetch probe of the shadow tag: read, then compare in the next cycle
    input logic pf_rd_valid_i,
    input logic [IdxW-1:0] pf_rd_set_i,
    input logic [TagW-1:0] pf_lk_tag_i,
    output logic pf_way_valid_o,
    output logic pf_way_hit_o,
    // Lookup (cycle 1)
    input logic [IdxW-1:0] lk_set_i,
    input logic [TagW-1:0] lk_tag_i,
    input logic [1:0] lk_blk_i,
    input logic lk_inv_i,  // an invalidation the read could not see
    output logic lk_tag_perr_o,
    output logic [TagW-1:0] lk_tag_o,  // the stored tag (scrubber's event address)
    output logic lk_way_valid_o,
    output logic lk_way_hit_o,
    output logic lk_pf_bit_o,  // the set's prefetched bit
    input logic pf_clear_i,  // clear the lookup set's prefetched bit
    // Forwarding of the write pipeline, per word of the block
    input logic [1:0] fwd_wr_i,
    input logic [63:0] fwd_wr_data_i,
    // The read of cycle 0 met a write of its row: the row as written, a register
    input logic lk_row_fwd_i,
    input logic [LineCodeW-1:0] lk_row_i,
    // The RAM's line (the caller's row register takes it for a store hit)
    output logic [LineCodeW-1:0] line_o,
    // Lower and upper word of the block, corrected or forwarded
    output logic [1:0][31:0] word_o,
    output logic [1:0] single_o,
    output logic [1:0] double_o,
    output logic [1:0][6:0] syndrome_o
);

  `include "idscp_assert.svh"

  logic [TagEntryW-1:0] tag_rd_data;
  logic [TagEntryW-1:0] pf_tag_rd_data;
  logic [LineCodeW-1:0] line_code;

  idscp_ram_2p #(
      .Width(TagEntryW),
      .Depth(Sets)
  ) u_tag_ram (
      .clk_i    (clk_i),
      .rd_req_i (rd_valid_i),
      .rd_addr_i(rd_set_i),
      .rd_data_o(tag_rd_data),
      .wr_req_i (tag_wr_req_i),
      .wr_addr_i(tag_wr_set_i),
      .wr_data_i(tag_wr_data_i ^ tag_inj_flip_i)
  );

  idscp_ram_2p #(
      .Width(TagEntryW),
      .Depth(Sets)
  ) u_tag_shadow_ram (
      .clk_i    (clk_i),
      .rd_req_i (pf_rd_valid_i),
      .rd_addr_i(pf_rd_set_i),
      .rd_data_o(pf_tag_rd_data),
      .wr_req_i (tag_wr_req_i),
      .wr_addr_i(tag_wr_set_i),
      .wr_data_i(tag_wr_data_i)
  );

  // A parity error in the shadow copy counts as a valid line: the probe then drops the
  // prefetch, which is always safe.
  assign pf_way_valid_o = pf_tag_rd_data[TagW] || (^pf_tag_rd_data);
  assign pf_way_hit_o   = (^pf_tag_rd_data) ||
                          (pf_tag_rd_data[TagW] && (pf_tag_rd_data[TagW-1:0] == pf_lk_tag_i));

  assign lk_tag_perr_o = (^tag_rd_data) && !lk_inv_i;
  assign lk_tag_o = tag_rd_data[TagW-1:0];
  assign lk_way_valid_o = tag_rd_data[TagW] && !(^tag_rd_data) && !lk_inv_i;
  assign lk_way_hit_o = lk_way_valid_o && (tag_rd_data[TagW-1:0] == lk_tag_i);

  idscp_ram_2p_mask #(
      .Width(LineCodeW),
      .Depth(Sets)
  ) u_data_ram (
      .clk_i    (clk_i),
      .rd_req_i (rd_valid_i),
      .rd_addr_i(rd_set_i),
      .rd_data_o(line_code),
      .wr_req_i (data_wr_req_i),
      .wr_addr_i(data_wr_set_i),
      .wr_data_i(data_wr_data_i),
      .wr_mask_i(data_wr_mask_i)
  );

  assign line_o = line_code;

  for (genvar k = 0; k < 2; k++) begin : gen_dec
    logic [CodeW-1:0] sel_code;
    logic [     31:0] dec_data;
    logic [      6:0] dec_syndrome;
    logic             dec_single;
    logic             dec_double;

    // The row register's block, selected by registers, meets the RAM output in one 2:1
    // multiplexer ahead of the decoder.
    assign sel_code = lk_row_fwd_i ? lk_row_i[{lk_blk_i, 1'(k)}*CodeW+:CodeW] :
                                     line_code[{lk_blk_i, 1'(k)}*CodeW+:CodeW];

    idscp_secded_39_32_dec u_dec (
        .code_i      (sel_code),
        .data_o      (dec_data),
        .syndrome_o  (dec_syndrome),
        .err_single_o(dec_single),
        .err_double_o(dec_double)
    );

    // The write register is younger than every word of the RAM or the row register.
    always_comb begin
      word_o[k]     = dec_data;
      single_o[k]   = dec_single;
      double_o[k]   = dec_double;
      syndrome_o[k] = dec_syndrome;
      if (fwd_wr_i[k]) begin
        word_o[k]   = fwd_wr_data_i[32*k+:32];
        single_o[k] = 1'b0;
        double_o[k] = 1'b0;
      end
    end
  end

  // Prefetched-line bits: written with every tag write (a prefetch refill sets it, a demand
  // refill, an invalidation and the sweep clear it) and cleared by the first demand hit.
  logic [Sets-1:0] pf_bit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pf_bit_q <= '0;
    end else begin
      if (pf_clear_i) begin
        pf_bit_q[lk_set_i] <= 1'b0;
      end
      if (tag_wr_req_i) begin
        pf_bit_q[tag_wr_set_i] <= tag_wr_pf_i;
      end
    end
  end

  assign lk_pf_bit_o = pf_bit_q[lk_set_i];

  `IDSCP_ASSERT_KNOWN_IF(TagWrSetKnown, tag_wr_set_i, tag_wr_req_i)
  `IDSCP_ASSERT_KNOWN(TagWrReqKnown, tag_wr_req_i)
  `IDSCP_ASSERT_KNOWN(DataWrReqKnown, data_wr_req_i)
  `IDSCP_ASSERT_KNOWN_IF(DataWrMaskKnown, data_wr_mask_i, data_wr_req_i)

endmodule
