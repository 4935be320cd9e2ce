// Compute hart register file: 31 x 32 bits plus one parity bit per word.
//
// Flop array with two combinational read ports and one write port; a write is seen by a read
// in the next cycle (the pipeline forwards the value being written). Each word stores even
// parity over its 32 data bits; a read reports a parity error when the stored word and its
// parity bit disagree. A valid bit per word, reset and cleared by clear_i (hart reset), makes a
// word that was never written read as zero with no parity check, so the data flops need no
// reset. The valid bits are kept twice; a read whose two copies disagree reports a parity
// error, so an upset of a valid bit is detected like one of a data bit. x0 reads as zero and is
// never written. wr_flip_i inverts bits of the stored word {parity, data} (error injection);
// the parity of a write is always made from wr_data_i.
module idscp_cmp_regfile
  import idscp_cmp_pipe_pkg::*;
(
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                clear_i,      // hart reset: every word reads as zero again
    // Read port A
    input  logic [RegAddrW-1:0] rd_a_addr_i,
    output logic [        31:0] rd_a_data_o,
    output logic                rd_a_perr_o,  // parity error on this read
    // Read port B
    input  logic [RegAddrW-1:0] rd_b_addr_i,
    output logic [        31:0] rd_b_data_o,
    output logic                rd_b_perr_o,
    // Write port
    input  logic                wr_en_i,
    input  logic [RegAddrW-1:0] wr_addr_i,
    input  logic [        31:0] wr_data_i,
    input  logic [        32:0] wr_flip_i     // bits of the stored word to invert
);

  `include "idscp_assert.svh"

  localparam int unsigned WordW = 33;  // {parity, data}

  logic [WordW-1:0] mem_q[1:NumRegs-1];
  logic [NumRegs-1:0] valid_q;  // bit 0 (x0) stays clear
  logic [NumRegs-1:0] valid_d;
  (* keep = "true" *) logic [NumRegs-1:0] valid2_q;  // second copy, kept apart from valid_q

  // Words: written whole, no reset (guarded by the valid bits).
  always_ff @(posedge clk_i) begin
    if (wr_en_i && (wr_addr_i != '0)) begin
      mem_q[wr_addr_i] <= {^wr_data_i, wr_data_i} ^ wr_flip_i;
    end
  end

  always_comb begin
    valid_d = valid_q;
    valid_d[0] = 1'b0;
    if (clear_i) begin
      valid_d = '0;
    end else if (wr_en_i && (wr_addr_i != '0)) begin
      valid_d[wr_addr_i] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q  <= '0;
      valid2_q <= '0;
    end else begin
      valid_q  <= valid_d;
      valid2_q <= valid_d;
    end
  end

  // Read ports: zero for x0 or a word never written; parity checked on valid words only.
  // The array index is guarded: x0 has no storage and is never selected.
  logic [WordW-1:0] word_a;
  logic [WordW-1:0] word_b;
  logic             valid_a;
  logic             valid_b;

  assign valid_a = valid_q[rd_a_addr_i];
  assign valid_b = valid_q[rd_b_addr_i];
  assign word_a = valid_a ? mem_q[rd_a_addr_i] : '0;
  assign word_b = valid_b ? mem_q[rd_b_addr_i] : '0;

  assign rd_a_data_o = word_a[31:0];
  assign rd_a_perr_o = (^word_a) || (valid_a != valid2_q[rd_a_addr_i]);
  assign rd_b_data_o = word_b[31:0];
  assign rd_b_perr_o = (^word_b) || (valid_b != valid2_q[rd_b_addr_i]);

  `IDSCP_ASSERT_KNOWN(WrEnKnown, wr_en_i)
  `IDSCP_ASSERT_KNOWN_IF(WrAddrKnown, wr_addr_i, wr_en_i)
  `IDSCP_ASSERT_KNOWN_IF(WrDataKnown, wr_data_i, wr_en_i)
  `IDSCP_ASSERT_KNOWN_IF(WrFlipKnown, wr_flip_i, wr_en_i)
  `IDSCP_ASSERT_KNOWN(ValidKnown, valid_q)
  `IDSCP_ASSERT_KNOWN(Valid2Known, valid2_q)

endmodule
