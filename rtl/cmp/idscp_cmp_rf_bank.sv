// One bank of a compute hart's register file: 16 words of 32 bits plus one parity bit.
//
// The even bank holds x0, x2, ..., x30 (word i is x(2i); word 0 is x0, which has no storage,
// reads as zero and is never written), the odd bank x1, x3, ..., x31 (word i is x(2i + 1)).
// Flop array with two combinational read ports for the pipeline, a third for the scrubber (its
// own multiplexer, nothing shared with A and B) and one write port; a write is seen by a read
// in the next cycle (the pipeline forwards the value being written). Each word stores even
// parity over its 32 data bits; a read reports a parity error when the stored word and its
// parity bit disagree. A valid bit per word, reset and cleared by clear_i (hart reset), makes a
// word that was never written read as zero with no parity check, so the data flops need no
// reset. The valid bits are kept twice; a read whose two copies disagree reports a parity
// error, so an upset of a valid bit is detected like one of a data bit. wr_flip_i inverts bits
// of the stored word {parity, data} (error injection); the parity of a write is always made
// from wr_data_i.
module idscp_cmp_rf_bank #(
    parameter bit HasZero = 1'b0  // word 0 is x0 (the even bank)
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        clear_i,      // hart reset: every word reads as zero again
    // Read port A
    input  logic [ 3:0] rd_a_idx_i,
    output logic [31:0] rd_a_data_o,
    output logic        rd_a_perr_o,  // parity error on this read
    // Read port B
    input  logic [ 3:0] rd_b_idx_i,
    output logic [31:0] rd_b_data_o,
    output logic        rd_b_perr_o,
    // Scrub read port: the check only, no data
    input  logic [ 3:0] rd_s_idx_i,
    output logic        rd_s_perr_o,
    // Write port
    input  logic        wr_en_i,
    input  logic [ 3:0] wr_idx_i,
    input  logic [31:0] wr_data_i,
    input  logic [32:0] wr_flip_i     // bits of the stored word to invert
);

  `include "idscp_assert.svh"

  localparam int unsigned Words = 16;
  localparam int unsigned WordW = 33;  // {parity, data}
  localparam int unsigned First = HasZero ? 1 : 0;  // first word with storage

  logic [WordW-1:0] mem_q                                               [First:Words-1];
  logic [Words-1:0] valid_q;  // bit 0 of the even bank (x0) stays clear
  logic [Words-1:0] valid_d;
  (* keep = "true" *)logic [Words-1:0] valid2_q;  // second copy, kept apart from valid_q
  logic [Words-1:0] valid2_d;
  logic             wr_store;

  assign wr_store = wr_en_i && !(HasZero && (wr_idx_i == '0));

  // Words: written whole, no reset (guarded by the valid bits).
  always_ff @(posedge clk_i) begin
    if (wr_store) begin
      mem_q[wr_idx_i] <= {^wr_data_i, wr_data_i} ^ wr_flip_i;
    end
  end

  // Each copy of the valid bits is updated from its own state, so an upset of either copy
  // stays a disagreement until the word is written again or the hart is reset, and the next
  // read of the word reports it.
  function automatic logic [Words-1:0] valid_next(logic [Words-1:0] valid, logic clear, logic write,
                                                  logic [3:0] idx);
    logic [Words-1:0] next;
    next = valid;
    if (clear) begin
      next = '0;
    end else if (write) begin
      next[idx] = 1'b1;
    end
    if (HasZero) begin
      next[0] = 1'b0;
    end
    return next;
  endfunction

  assign valid_d  = valid_next(valid_q, clear_i, wr_store, wr_idx_i);
  assign valid2_d = valid_next(valid2_q, clear_i, wr_store, wr_idx_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q  <= '0;
      valid2_q <= '0;
    end else begin
      valid_q  <= valid_d;
      valid2_q <= valid2_d;
    end
  end

  // Read ports: zero for x0 or a word never written; parity checked on valid words only.
  // The array index is guarded: x0 has no storage and is never selected (its valid bit is 0).
  logic [WordW-1:0] word_a;
  logic [WordW-1:0] word_b;
  logic [WordW-1:0] word_s;
  logic             valid_a;
  logic             valid_b;
  logic             valid_s;

  assign valid_a = valid_q[rd_a_idx_i];
  assign valid_b = valid_q[rd_b_idx_i];
  assign word_a = valid_a ? mem_q[rd_a_idx_i] : '0;
  assign word_b = valid_b ? mem_q[rd_b_idx_i] : '0;
  assign valid_s = valid_q[rd_s_idx_i];
  assign word_s = valid_s ? mem_q[rd_s_idx_i] : '0;

  assign rd_a_data_o = word_a[31:0];
  assign rd_a_perr_o = (^word_a) || (valid_a != valid2_q[rd_a_idx_i]);
  assign rd_b_data_o = word_b[31:0];
  assign rd_b_perr_o = (^word_b) || (valid_b != valid2_q[rd_b_idx_i]);
  assign rd_s_perr_o = (^word_s) || (valid_s != valid2_q[rd_s_idx_i]);

  `IDSCP_ASSERT_KNOWN(WrEnKnown, wr_en_i)
  `IDSCP_ASSERT_KNOWN_IF(WrIdxKnown, wr_idx_i, wr_en_i)
  `IDSCP_ASSERT_KNOWN_IF(WrDataKnown, wr_data_i, wr_en_i)
  `IDSCP_ASSERT_KNOWN_IF(WrFlipKnown, wr_flip_i, wr_en_i)
  `IDSCP_ASSERT_KNOWN(ValidKnown, valid_q)
  `IDSCP_ASSERT_KNOWN(Valid2Known, valid2_q)
  `IDSCP_ASSERT_KNOWN(ScrubIdxKnown, rd_s_idx_i)

endmodule
