// Base scoreboard: counts its checks and reports mismatches through idscp_dv_report.
class idscp_dv_scoreboard;

  string       name;
  int unsigned checks     = 0;
  int unsigned mismatches = 0;

  function new(string name);
    this.name = name;
  endfunction

  // One checked value: counts it and reports a mismatch.
  function bit check(bit cond, string msg);
    checks++;
    if (!cond) begin
      mismatches++;
      idscp_dv_report::error(name, msg);
    end
    return cond;
  endfunction

  virtual task run();
  endtask

  virtual function void final_check();
  endfunction

endclass
