// Register-bus agent: the requester driver of one register target and a blocking access for
// tests. The environment's cycle engine runs the driver (drive() and handshake() each cycle);
// access() queues an access and returns once it is answered, dropped or withdrawn.
class idscp_reg_agent extends idscp_dv_agent;

  idscp_reg_driver     driver;
  virtual idscp_reg_if vif;

  function new(string name, virtual idscp_reg_if vif, idscp_reg_driver driver);
    super.new(name);
    this.vif    = vif;
    this.driver = driver;
  endfunction

  task access (idscp_reg_txn t);
    driver.add(t);
    while (!t.done) @(posedge vif.clk_i);
  endtask

endclass
