// Base agent: owns a driver and a monitor of one interface and starts both. An agent is active
// (drives) or passive (monitor only).
class idscp_dv_agent;

  string name;
  bit    is_active = 1'b1;

  function new(string name);
    this.name = name;
  endfunction

  // Starts the agent's processes; returns at once.
  virtual task start();
  endtask

  // End-of-test checks (outstanding transactions, protocol counters).
  virtual function void final_check();
  endfunction

endclass
