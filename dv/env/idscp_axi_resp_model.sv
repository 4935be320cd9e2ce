// Expected AXI4 response of a transaction, for the memory scoreboard. The default answers
// OKAY everywhere; a testbench extends it with the address decode and the error rules of the
// unit under test.
class idscp_axi_resp_model;

  virtual function bit [1:0] expected(idscp_axi_txn t);
    return 2'b00;
  endfunction

  // Expected response of read beat 'beat'; the transaction's response unless overridden.
  virtual function bit [1:0] expected_beat(idscp_axi_txn t, int unsigned beat);
    return expected(t);
  endfunction

endclass
