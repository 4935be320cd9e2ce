// hrc_timeout: the time-outs of the unit page ("Restart sequence"). With RESTART_TIMEOUT = 20
// and a hart that never quiesces, the quiesce phase lasts 21 cycles, then the reset phase
// forces cancellation and HART_STATUS.QUIESCE_TIMEOUT reads 1; with a memory side that never
// reports idle, the reset phase ends after 21 cycles with CANCEL_TIMEOUT; a time-out of 0
// forces cancellation in the second cycle; a new restart clears both flags. The sequence never
// hangs. Every output is compared with the model in every cycle.
class test_hrc_timeout extends hrc_test_base;

  function new(hrc_env e);
    super.new("hrc_timeout", e);
  endfunction

  virtual task run();
    logic            [31:0] v;
    int unsigned            h;
    longint unsigned        start;
    h = e.num_harts - 1;
    e.wr(12'(16 * h), 32'h2);
    e.wr(12'h040, 32'd20);
    // Never quiesces.
    e.resp[h].quiesce_delay = -1;
    start = e.cycle;
    e.wr(12'(16 * h), 32'h0000_000A);
    e.wait_state(h, 2, 40);
    void'(check(
        (e.cycle - start) >= 21, $sformatf("quiesce ended after %0d cycles", e.cycle - start)
    ));
    e.wait_state(h, 0, 20);
    e.rd(12'(16 * h + 8), v);
    void'(check(v[7:6] == 2'b01, $sformatf("flags %b after a forced cancel", v[7:6])));
    // Memory side never idle.
    e.resp[h].quiesce_delay = 1;
    e.resp[h].mem_busy      = -1;
    e.resp[h].cancel_delay  = -1;
    e.wr(12'(16 * h), 32'h0000_000A);
    e.wait_state(h, 0, 60);
    e.rd(12'(16 * h + 8), v);
    void'(check(v[6] && v[7], $sformatf("flags %b without memory idle", v[7:6])));
    // Time-out 0, clean restart clears the flags.
    e.resp[h].mem_busy      = 0;
    e.resp[h].cancel_delay  = 1;
    e.resp[h].quiesce_delay = -1;
    e.wr(12'h040, 32'd0);
    e.wr(12'(16 * h), 32'h0000_000A);
    e.wait_state(h, 0, 20);
    e.resp[h].quiesce_delay = 1;
    e.wr(12'h040, 32'd100);
    e.wr(12'(16 * h), 32'h0000_000A);
    e.wait_state(h, 0, 40);
    e.rd(12'(16 * h + 8), v);
    void'(check(v[7:6] == 2'b00, $sformatf("flags %b after a clean restart", v[7:6])));
    idle(4);
  endtask

endclass
