// Compute hart register file: x1 to x31, 32 bits plus one parity bit per word, in an even and
// an odd bank (idscp_cmp_rf_bank), each with two read ports, a scrub read port and a write port.
//
// A register r is word r[4:1] of the bank r[0]. Read port A (rs1, or debug) reads both banks
// at rd_a_addr_i[4:1] and selects by bit 0. Read port B reads both banks at rd_b_addr_i[4:1]:
// rd_b is the register rd_b_addr_i (rs2), rd_c the odd register of its pair (rs2 + 1 of a
// Zilsd SD, whose rs2 is even), so a store of a pair reads rs1, rs2 and rs2 + 1 in one cycle.
// The write port writes one register (wr_addr_i), or with wr_pair_i the pair {wr_addr_i + 1,
// wr_addr_i} (a Zilsd LD, wr_addr_i even): wr_data_i into the even bank and wr_data_hi_i into
// the odd bank in the same cycle. Combinational reads; a write is seen by a read in the next
// cycle. wr_flip_i inverts bits of the stored word of wr_addr_i (error injection). x0 reads as
// zero and is never written. Parity errors are reported per word read. The scrubber
// (idscp_cmp_rf_scrub) checks every word through a third read port of each bank and requests
// an event per failing register (scrub_req_o, held until scrub_gnt_i).
module idscp_cmp_regfile
  import idscp_cmp_pipe_pkg::*;
(
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                clear_i,       // hart reset: every word reads as zero again
    // Read port A
    input  logic [RegAddrW-1:0] rd_a_addr_i,
    output logic [        31:0] rd_a_data_o,
    output logic                rd_a_perr_o,   // parity error on this read
    // Read port B: the register and the odd register of its pair
    input  logic [RegAddrW-1:0] rd_b_addr_i,
    output logic [        31:0] rd_b_data_o,
    output logic                rd_b_perr_o,
    output logic [        31:0] rd_c_data_o,   // register pair_hi(rd_b_addr_i)
    output logic                rd_c_perr_o,
    // Write port
    input  logic                wr_en_i,
    input  logic [RegAddrW-1:0] wr_addr_i,
    input  logic                wr_pair_i,     // write wr_addr_i and wr_addr_i + 1
    input  logic [        31:0] wr_data_i,
    input  logic [        31:0] wr_data_hi_i,  // the word of wr_addr_i + 1
    input  logic [        32:0] wr_flip_i,     // bits of the stored word of wr_addr_i to invert
    // Scrubber event request, and the registers a read's stop event names in this cycle
    output logic                scrub_req_o,
    output logic [RegAddrW-1:0] scrub_reg_o,
    input  logic                scrub_gnt_i,
    input  logic [        31:0] scrub_mark_i
);

  `include "idscp_assert.svh"

  logic [31:0] even_a_data;
  logic        even_a_perr;
  logic [31:0] even_b_data;
  logic        even_b_perr;
  logic [31:0] odd_a_data;
  logic        odd_a_perr;
  logic [31:0] odd_b_data;
  logic        odd_b_perr;
  logic        even_we;
  logic        odd_we;
  logic [31:0] odd_wdata;
  logic [32:0] even_flip;
  logic [32:0] odd_flip;
  logic [ 3:0] scrub_idx;
  logic        even_s_perr;
  logic        odd_s_perr;

  // A pair writes both banks; a single write goes to the bank of its register.
  assign even_we   = wr_en_i && (wr_pair_i || !wr_addr_i[0]);
  assign odd_we    = wr_en_i && (wr_pair_i || wr_addr_i[0]);
  assign odd_wdata = wr_pair_i ? wr_data_hi_i : wr_data_i;
  assign even_flip = wr_addr_i[0] ? '0 : wr_flip_i;
  assign odd_flip  = wr_addr_i[0] ? wr_flip_i : '0;

  idscp_cmp_rf_bank #(
      .HasZero(1'b1)
  ) u_even (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .rd_a_idx_i (rd_a_addr_i[RegAddrW-1:1]),
      .rd_a_data_o(even_a_data),
      .rd_a_perr_o(even_a_perr),
      .rd_b_idx_i (rd_b_addr_i[RegAddrW-1:1]),
      .rd_b_data_o(even_b_data),
      .rd_b_perr_o(even_b_perr),
      .rd_s_idx_i (scrub_idx),
      .rd_s_perr_o(even_s_perr),
      .wr_en_i    (even_we),
      .wr_idx_i   (wr_addr_i[RegAddrW-1:1]),
      .wr_data_i  (wr_data_i),
      .wr_flip_i  (even_flip)
  );

  idscp_cmp_rf_bank #(
      .HasZero(1'b0)
  ) u_odd (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .rd_a_idx_i (rd_a_addr_i[RegAddrW-1:1]),
      .rd_a_data_o(odd_a_data),
      .rd_a_perr_o(odd_a_perr),
      .rd_b_idx_i (rd_b_addr_i[RegAddrW-1:1]),
      .rd_b_data_o(odd_b_data),
      .rd_b_perr_o(odd_b_perr),
      .rd_s_idx_i (scrub_idx),
      .rd_s_perr_o(odd_s_perr),
      .wr_en_i    (odd_we),
      .wr_idx_i   (wr_addr_i[RegAddrW-1:1]),
      .wr_data_i  (odd_wdata),
      .wr_flip_i  (odd_flip)
  );

  idscp_cmp_rf_scrub u_scrub (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .clear_i  (clear_i),
      .rd_idx_o (scrub_idx),
      .rd_perr_i({odd_s_perr, even_s_perr}),
      .wr_en_i  (wr_en_i),
      .wr_addr_i(wr_addr_i),
      .wr_pair_i(wr_pair_i),
      .mark_i   (scrub_mark_i),
      .req_o    (scrub_req_o),
      .req_reg_o(scrub_reg_o),
      .gnt_i    (scrub_gnt_i)
  );

  assign rd_a_data_o = rd_a_addr_i[0] ? odd_a_data : even_a_data;
  assign rd_a_perr_o = rd_a_addr_i[0] ? odd_a_perr : even_a_perr;
  assign rd_b_data_o = rd_b_addr_i[0] ? odd_b_data : even_b_data;
  assign rd_b_perr_o = rd_b_addr_i[0] ? odd_b_perr : even_b_perr;
  assign rd_c_data_o = odd_b_data;
  assign rd_c_perr_o = odd_b_perr;

  `IDSCP_ASSERT(PairWriteEven, wr_en_i && wr_pair_i |-> !wr_addr_i[0])
  `IDSCP_ASSERT_KNOWN_IF(WrPairKnown, wr_pair_i, wr_en_i)

endmodule
