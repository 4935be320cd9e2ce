// Self-tests of the verification agents (no design): AXI4 requester against the AXI4 memory
// agent, APB agent against a trivial completer, interrupt agent against a trivial servicer.
// Tests: axi_loopback (+data_bytes=4|8, +txns=N), apb_selftest, irq_selftest.
module tb_agents #(
    parameter int unsigned Config = 0
);

  import idscp_dv_pkg::*;

  `include "tb_agents_resp_model.sv"
  `include "test_axi_loopback.sv"
  `include "test_apb_selftest.sv"
  `include "test_irq_selftest.sv"

  logic clk;
  logic rst_n;
  int unsigned data_bytes;
  bit [63:0] edge_mask;

  initial begin
    clk = 1'b0;
    forever #1250ps clk = ~clk;
  end

  idscp_axi_if axi (
      .clk_i (clk),
      .rst_ni(rst_n)
  );
  idscp_apb_if apb (
      .clk_i (clk),
      .rst_ni(rst_n)
  );
  idscp_irq_if irq (
      .clk_i (clk),
      .rst_ni(rst_n)
  );

  assign axi.max_size = 3'($clog2(data_bytes));

  tb_apb_responder u_apb_resp (.apb(apb));
  tb_irq_responder u_irq_resp (
      .irq(irq),
      .edge_mask(edge_mask)
  );

  idscp_dv_watchdog #(.DefaultMaxCycles(400_000)) u_watchdog (.clk_i(clk));

  initial begin
    string        test_name;
    int unsigned  txns;
    idscp_dv_test test;
    if (!$value$plusargs("test=%s", test_name)) test_name = "axi_loopback";
    if (!$value$plusargs("data_bytes=%d", data_bytes)) data_bytes = 8;
    if (!$value$plusargs("txns=%d", txns)) txns = 400;
    edge_mask = {$urandom, $urandom};
    // Idle requester-side signals until the agents start.
    {axi.aw_valid, axi.w_valid, axi.ar_valid, axi.b_ready, axi.r_ready} = '0;
    {axi.aw_ready, axi.w_ready, axi.ar_ready, axi.b_valid, axi.r_valid} = '0;
    {apb.psel, apb.penable} = '0;
    irq.src = '0;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    case (test_name)
      "axi_loopback": begin
        automatic test_axi_loopback t = new(axi, data_bytes, txns);
        test = t;
      end
      "apb_selftest": begin
        automatic test_apb_selftest t = new(apb, txns);
        test = t;
      end
      "irq_selftest": begin
        automatic test_irq_selftest t = new(irq, edge_mask, txns);
        test = t;
      end
      default: begin
        $display("TEST FAILED: unknown test %s", test_name);
        $finish;
      end
    endcase
    test.run();
    test.finish();
  end

endmodule
