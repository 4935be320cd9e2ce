// Base of the hart run controller tests: holds the environment and adds its per-cycle
// comparisons to the test's own checks at the end.
class hrc_test_base extends idscp_dv_test;

  hrc_env e;

  function new(string name, hrc_env e);
    super.new(name);
    this.e = e;
  endfunction

  function void finish_hrc();
    extra_checks += e.checks;
    finish();
  endfunction

  // Lets the hart stand-ins settle for n cycles.
  task automatic idle(int unsigned n);
    repeat (n) @(negedge e.vif.clk_i);
  endtask

endclass
