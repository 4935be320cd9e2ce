// Formal harness of the CDC handshake (idscp_cdc_handshake): two free clocks (multiclock, any
// interleaving of edges), free valid, ready and data, one reset for both domains, applied at
// the start (the source user's reset is the same reset). The properties are those of
// idscp_cdc_handshake_chk, for the request raised on the accepting edge and, with SrcUserReset,
// on the edge after it.
module fv_cdc_handshake #(
    parameter int unsigned Width        = 3,
    parameter bit          SrcUserReset = 1'b0
) (
    input logic             src_clk_i,
    input logic             dst_clk_i,
    input logic             rst_ni,
    input logic             src_valid_i,
    input logic [Width-1:0] src_data_i,
    input logic             dst_ready_i
);

  logic             src_ready;
  logic             dst_valid;
  logic [Width-1:0] dst_data;
  logic             started_q = 1'b0;

  always_ff @(posedge src_clk_i) started_q <= 1'b1;
  always_comb if (!started_q) assume (!rst_ni);

  idscp_cdc_handshake #(
      .Width       (Width),
      .SrcUserReset(SrcUserReset)
  ) u_dut (
      .src_clk_i,
      .src_rst_ni     (rst_ni),
      .src_user_rst_ni(rst_ni),
      .src_valid_i,
      .src_ready_o    (src_ready),
      .src_data_i,
      .dst_clk_i,
      .dst_rst_ni     (rst_ni),
      .dst_valid_o    (dst_valid),
      .dst_ready_i,
      .dst_data_o     (dst_data)
  );

  idscp_cdc_handshake_chk #(
      .Width(Width)
  ) u_chk (
      .src_clk_i,
      .src_rst_ni (rst_ni),
      .src_valid_i,
      .src_ready_o(src_ready),
      .src_data_i,
      .dst_clk_i,
      .dst_rst_ni (rst_ni),
      .dst_valid_o(dst_valid),
      .dst_ready_i,
      .dst_data_o (dst_data)
  );

endmodule
