// Test-wide error and message reporting.
//
// Every checker reports through error(); the test ends with finish_test(), which prints exactly
// one line "TEST PASSED" or "TEST FAILED: <first error>" and calls $finish. Errors are printed
// on one line each with the simulation time, so a failure is a grep away. Static members only:
// there is one report per simulation.
class idscp_dv_report;

  static int unsigned errors      = 0;
  static int unsigned warnings    = 0;
  static int unsigned error_limit = 20;
  static string       first_error = "";
  static bit          verbose     = 1'b0;
  static bit          finished    = 1'b0;

  static function void error(string who, string msg);
    if (errors == 0) first_error = {who, ": ", msg};
    errors++;
    if (errors <= error_limit) $display("DV ERROR @%0t %s: %s", $time, who, msg);
  endfunction

  static function void warning(string who, string msg);
    warnings++;
    $display("DV WARNING @%0t %s: %s", $time, who, msg);
  endfunction

  static function void info(string who, string msg);
    $display("DV INFO @%0t %s: %s", $time, who, msg);
  endfunction

  static function void debug(string who, string msg);
    if (verbose) $display("DV DEBUG @%0t %s: %s", $time, who, msg);
  endfunction

  // Checks cond and reports msg as an error when it is false. Returns cond.
  static function bit check(bit cond, string who, string msg);
    if (!cond) error(who, msg);
    return cond;
  endfunction

  // Prints the verdict line and ends the simulation. A test that checked nothing fails.
  static function void finish_test(int unsigned checks);
    if (finished) return;
    finished = 1'b1;
    if (errors == 0 && checks == 0) begin
      $display("TEST FAILED: no value was checked");
    end else if (errors == 0) begin
      $display("DV INFO @%0t report: %0d checks, 0 errors", $time, checks);
      $display("TEST PASSED");
    end else begin
      $display("DV INFO @%0t report: %0d checks, %0d errors", $time, checks, errors);
      $display("TEST FAILED: %s", first_error);
    end
    $finish;
  endfunction

endclass
