// Core testbench options from plusargs, shared by the control-core and compute-core
// testbenches.
//
//   +hex=<file>          program image (objcopy -O verilog)
//   +test=<name>         test name (selects directed sequences such as fault injection)
//   +poison=<a>[,<a>]    hex addresses of words holding an uncorrectable ECC error
//   +axierr=<a>[,<a>]    hex addresses of words whose AXI4 access answers SLVERR
//   +stall=<percent>     probability that a port is not ready in a cycle (default 25)
//   +max_cycles=<n>      watchdog (default 2000000)
class core_tb_args;

  string                  hex;
  string                  test;
  logic            [31:0] poison     [$];
  logic            [31:0] axierr     [$];
  int unsigned            stall_pct;
  longint unsigned        max_cycles;

  function new();
    string s;
    hex        = "";
    test       = "";
    stall_pct  = 25;
    max_cycles = 2_000_000;
    void'($value$plusargs("hex=%s", hex));
    void'($value$plusargs("test=%s", test));
    void'($value$plusargs("stall=%d", stall_pct));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    if ($value$plusargs("poison=%s", s)) parse_list(s, poison);
    if ($value$plusargs("axierr=%s", s)) parse_list(s, axierr);
  endfunction

  // Comma-separated hexadecimal numbers.
  static function void parse_list(string s, ref logic [31:0] out[$]);
    int start;
    start = 0;
    for (int i = 0; i <= s.len(); i++) begin
      if ((i == s.len()) || (s[i] == ",")) begin
        if (i > start) out.push_back(s.substr(start, i - 1).atohex());
        start = i + 1;
      end
    end
  endfunction

  // Marks the poisoned and bus-error words in a memory image.
  function void apply(idscp_model_pkg::idscp_model_mem mem);
    foreach (poison[i]) mem.set_poison(poison[i]);
    foreach (axierr[i]) mem.set_axi_err(axierr[i]);
  endfunction

  // Loads the program image into the testbench's memory and into the model's, and marks the
  // poisoned and bus-error words in both. Returns 0 when +hex is missing or cannot be read.
  function bit load_program(idscp_model_pkg::idscp_model_mem dut_mem,
                            idscp_model_pkg::idscp_model_mem model_mem);
    if ((hex == "") || (dut_mem.load_hex(hex) <= 0) || (model_mem.load_hex(hex) <= 0)) return 1'b0;
    apply(dut_mem);
    apply(model_mem);
    return 1'b1;
  endfunction

endclass
