// Base of the hart run controller tests: holds the environment, whose per-cycle comparisons
// count with the test's own checks at the end.
class hrc_test_base extends idscp_dv_test;

  hrc_env e;

  function new(string name, hrc_env e);
    super.new(name);
    this.e   = e;
    this.env = e;
  endfunction

  // Lets the hart stand-ins settle for n cycles.
  task automatic idle(int unsigned n);
    repeat (n) @(negedge e.vif.clk_i);
  endtask

endclass
