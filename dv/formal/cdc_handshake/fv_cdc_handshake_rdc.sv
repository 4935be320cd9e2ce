// Formal harness of the CDC handshake's source reset domain (idscp_cdc_handshake with
// SrcUserReset = 1): two free clocks, the transfer and destination reset at the start, and the
// source user's reset user_rst_ni free after it, asserting and releasing at any time. Model of
// the user (the logic that drives src_valid_i and src_data_i, reset by user_rst_ni): its valid
// is low at the first source edge after an edge that saw its reset (its ready flop resets
// low) and in the cycle after an acceptance; otherwise valid and data are free. Model of a
// reset that asserts inside the setup window of a source edge: at the first source edge that
// samples the reset low, valid and data may be anything (tear), as the inputs of the
// capturing flops change inside their window; the user reset's flops are cleared by then.
// Property: idscp_cdc_handshake_rdc_chk.
module fv_cdc_handshake_rdc #(
    parameter int unsigned Width = 3
) (
    input logic             src_clk_i,
    input logic             dst_clk_i,
    input logic             rst_ni,
    input logic             user_rst_ni,
    input logic             src_valid_i,
    input logic [Width-1:0] src_data_i,
    input logic             dst_ready_i
);

  logic             src_ready;
  logic             dst_valid;
  logic [Width-1:0] dst_data;
  logic             started_q = 1'b0;
  logic             rst_seen_q = 1'b1;  // the user's reset was low at the last source edge
  logic             accepted_q = 1'b0;  // the last source edge accepted a value
  logic             tear;

  always_ff @(posedge src_clk_i) started_q <= 1'b1;
  always_comb if (!started_q) assume (!rst_ni && !user_rst_ni);
  always_comb if (started_q) assume (rst_ni);

  always_ff @(posedge src_clk_i) begin
    rst_seen_q <= !user_rst_ni;
    accepted_q <= src_valid_i && src_ready;
  end

  // The first source edge that samples the user's reset low.
  assign tear = !user_rst_ni && !rst_seen_q;

  always_comb if (!tear && (rst_seen_q || accepted_q)) assume (!src_valid_i);

  idscp_cdc_handshake #(
      .Width       (Width),
      .SrcUserReset(1'b1)
  ) u_dut (
      .src_clk_i,
      .src_rst_ni     (rst_ni),
      .src_user_rst_ni(user_rst_ni),
      .src_valid_i,
      .src_ready_o    (src_ready),
      .src_data_i,
      .dst_clk_i,
      .dst_rst_ni     (rst_ni),
      .dst_valid_o    (dst_valid),
      .dst_ready_i,
      .dst_data_o     (dst_data)
  );

  idscp_cdc_handshake_rdc_chk #(
      .Width(Width)
  ) u_chk (
      .src_clk_i,
      .src_rst_ni (rst_ni),
      .src_valid_i,
      .src_ready_o(src_ready),
      .src_data_i,
      .tear_i     (tear),
      .dst_clk_i,
      .dst_rst_ni (rst_ni),
      .dst_valid_o(dst_valid),
      .dst_data_o (dst_data)
  );

endmodule
