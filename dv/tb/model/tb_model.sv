// Idaho-SCP reference-model self test: runs a program on the model alone.
//
// Loads +hex=<file> into the model's memory and executes it on the control-core model
// (program names starting ctrl_) or on compute hart 0's model (cmp_), with no DUT: the values
// the model takes from a DUT read as zero. It writes every retirement to trace.log in the
// trace format of the test plan and ends when the program writes tohost (the high word).
// The test passes when tohost holds 1 (the program's own checks passed); with the runner's
// `qemu` flag, qemu_compare.py then checks the model's stream against QEMU's, which
// validates the model independently of the RTL.
module tb_model #(
    parameter int unsigned Config = 0
);

  import idscp_model_pkg::*;

  localparam longint unsigned MaxSteps = 2_000_000;
  localparam logic [31:0] TohostCtrl = 32'h0010_0000;
  localparam logic [31:0] TohostCmp = 32'h8001_0000;
  localparam logic [31:0] BootCtrl = 32'h0000_0000;
  localparam logic [31:0] BootCmp = 32'h8000_0000;

  initial begin : run
    idscp_model_complex             cpx;
    idscp_model_hart                hart;
    idscp_pkg::idscp_trace_t        dut;
    idscp_pkg::idscp_trace_t        rec;
    string                          hex;
    string                          base;
    logic                    [31:0] tohost;
    int                             fd;
    int                             n;
    bit                             done;
    bit                             is_cmp;
    longint unsigned                steps;
    cpx = new(Config);
    if (!$value$plusargs("hex=%s", hex)) begin
      $display("TEST FAILED: no +hex=<file>");
      $finish;
    end
    n = hex.len();
    base = hex;
    for (int i = n - 1; i >= 0; i--) begin
      if (hex[i] == "/") begin
        base = hex.substr(i + 1, n - 1);
        break;
      end
    end
    is_cmp = (base.len() > 4) && (base.substr(0, 3) == "cmp_");
    if (cpx.mem.load_hex(hex) <= 0) begin
      $display("TEST FAILED: cannot load %s", hex);
      $finish;
    end
    if (is_cmp) begin
      hart   = cpx.cmp[0];
      tohost = TohostCmp;
      hart.reset(BootCmp);
    end else begin
      hart   = cpx.ctrl;
      tohost = TohostCtrl;
      hart.reset(BootCtrl);
    end
    fd    = $fopen("trace.log", "w");
    dut   = '0;
    done  = 1'b0;
    steps = 0;
    while (!done && (steps < MaxSteps)) begin
      hart.step(dut, rec);
      $fdisplay(fd, "%s", idscp_model_retire::line(hart.core_name, hart.hartid, rec));
      steps++;
      if (!rec.trap && rec.mem_valid && rec.mem_we && (rec.mem_addr == tohost + 4)) done = 1'b1;
    end
    $fclose(fd);
    if (!done) begin
      $display("TEST FAILED: no tohost write within %0d instructions", MaxSteps);
    end else if (cpx.mem.read(tohost, 4) != 32'h1) begin
      $display("TEST FAILED: tohost = %08h (check %0d failed)", cpx.mem.read(tohost, 4),
               cpx.mem.read(tohost, 4) >> 1);
    end else begin
      $display("model: %0d instructions", steps);
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
