// Checker of the CDC handshake's source reset domain (idscp_cdc_handshake with SrcUserReset):
// whatever the source user's reset does, the destination presents only a value that the user
// offered whole and that was accepted last. src_value_q holds the value of the last acceptance
// and src_clean_q whether that acceptance was clean (tear_i low: the user's reset did not
// assert inside the setup window of the accepting edge, which can tear the captured value);
// while dst_valid_o is high, dst_data_o is that value and it was clean.
// Used by the formal harness fv_cdc_handshake_rdc (immediate assertions, tear_i from the
// harness's model of the window) and bound to the watchdog's request handshake in the watchdog
// testbench (concurrent assertions, tear_i low: the testbench tears the held register itself).
module idscp_cdc_handshake_rdc_chk #(
    parameter int unsigned Width = 32
) (
    input logic             src_clk_i,
    input logic             src_rst_ni,
    input logic             src_valid_i,
    input logic             src_ready_o,
    input logic [Width-1:0] src_data_i,
    input logic             tear_i,
    input logic             dst_clk_i,
    input logic             dst_rst_ni,
    input logic             dst_valid_o,
    input logic [Width-1:0] dst_data_o
);

  `include "idscp_assert.svh"

  logic [Width-1:0] src_value_q;
  logic             src_clean_q;

  always_ff @(posedge src_clk_i) begin
    if (src_valid_i && src_ready_o) begin
      src_value_q <= src_data_i;
    end
  end

  always_ff @(posedge src_clk_i or negedge src_rst_ni) begin
    if (!src_rst_ni) begin
      src_clean_q <= 1'b0;
    end else if (src_valid_i && src_ready_o) begin
      src_clean_q <= !tear_i;
    end
  end

  `IDSCP_ASSERT_EXPR(DstOnlyWholeValue,
                     !dst_valid_o || (src_clean_q && (dst_data_o == src_value_q)), dst_clk_i,
                     dst_rst_ni)

endmodule
