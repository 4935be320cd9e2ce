// Exhaustive testbench of the compressed-instruction expander (idscp_cmp_fe_rvc_expand).
// Every 16-bit parcel whose bits 1:0 are not 11 (49,152 parcels) is applied and the expansion
// is compared with tb_rvc_ref_pkg::rvc_expand, an independent expander written from the RISC-V
// C extension specification: insn_o must equal the reference, and illegal_o must be high exactly
// when the reference is the illegal all-zero instruction. Four 32-bit parcels (bits 1:0 = 11)
// check that the output is then zero and not illegal. The expander is combinational; the
// testbench steps a clock only for the watchdog.
// Test: rvc_exhaustive.
module tb_rvc #(
    parameter int unsigned Config = 0
);

  logic        clk;
  logic [15:0] rvc;
  logic [31:0] insn;
  logic        illegal;

  initial begin
    clk = 1'b0;
    forever #1250ps clk = ~clk;
  end

  idscp_dv_watchdog #(.DefaultMaxCycles(200_000)) u_watchdog (.clk_i(clk));

  idscp_cmp_fe_rvc_expand u_dut (
      .rvc_i    (rvc),
      .insn_o   (insn),
      .illegal_o(illegal)
  );

  `include "test_rvc_exhaustive.sv"

  initial begin
    string test_name;
    if (!$value$plusargs("test=%s", test_name)) test_name = "rvc_exhaustive";
    rvc = '0;
    if (test_name == "rvc_exhaustive") begin
      test_rvc_exhaustive();
    end else begin
      idscp_dv_pkg::idscp_dv_report::error("tb_rvc", {"unknown test ", test_name});
    end
    idscp_dv_pkg::idscp_dv_report::finish_test(rvc_checks);
  end

endmodule
