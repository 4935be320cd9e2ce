// Test ctq_force: an upset of one copy of a voted flop, by hierarchical force for one cycle.
// Placeholder until the unit's flop names are known.
class test_ctq_force extends ctq_test_base;

  function new(ctq_env env_c);
    super.new("ctq_force", env_c);
  endfunction

  virtual task run();
    void'(check(1'b0, "force test not written yet"));
  endtask

endclass
