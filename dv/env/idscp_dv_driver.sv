// Base driver: takes transactions from its mailbox and drives them on an interface. run() is
// started once by the agent and runs until the end of the test.
class idscp_dv_driver #(
    type T = idscp_dv_transaction
);

  string       name;
  mailbox #(T) seq_mbx;

  function new(string name);
    this.name = name;
    seq_mbx   = new();
  endfunction

  virtual task run();
  endtask

endclass
