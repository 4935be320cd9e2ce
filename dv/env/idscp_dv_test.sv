// Base test: the testbench module creates one test (selected by +test=<name>), calls run() and
// then finish(), which runs the environment's final checks and prints the verdict line.
class idscp_dv_test;

  string       name;
  idscp_dv_env env;
  int unsigned extra_checks = 0;  // checks made by the test itself, outside scoreboards

  function new(string name);
    this.name = name;
  endfunction

  // A value checked by the test itself.
  function bit check(bit cond, string msg);
    extra_checks++;
    return idscp_dv_report::check(cond, name, msg);
  endfunction

  virtual task run();
  endtask

  function void finish();
    int unsigned checks = extra_checks;
    if (env != null) begin
      env.final_check();
      checks += env.total_checks();
    end
    idscp_dv_report::finish_test(checks);
  endfunction

endclass
