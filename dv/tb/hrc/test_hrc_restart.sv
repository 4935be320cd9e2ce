// hrc_restart: the restart sequence of the unit page ("Restart sequence"), on every hart in
// turn while the other harts run (their outputs are compared with the model every cycle):
// * a running hart: QUIESCE until the hart and its memory side are quiesced, RESET with
//   boot_pc showing HART_RESTART_PC, release with RST and QUIESCE cleared and FETCH_EN set;
// * a hart in debug halt: quiesced at once, the reset ends the halt;
// * a hart already held in reset (RST = 1): no quiesce phase;
// * RESTART_HOLD: the hart stays in reset (HELD) until the bit is cleared; a RESTART while
//   HELD runs the reset phase again;
// * two RESTART writes back to back (the second is ignored while the sequence runs) and a
//   RESTART right after a release (a new sequence);
// * a memory side busy until cancel has been high for 4 cycles.
// The test checks that each sequence ends (STATE back to IDLE within a bound) and the
// release count; the per-cycle comparison checks every output.
class test_hrc_restart extends hrc_test_base;

  function new(hrc_env e);
    super.new("hrc_restart", e);
  endfunction

  task automatic restart_done(int unsigned h, int unsigned releases, string what);
    e.wait_state(h, 0, 40);
    void'(check(
        e.model.releases[h] == releases,
        $sformatf(
            "hart %0d %s: %0d releases", h, what, e.model.releases[h])
    ));
  endtask

  virtual task run();
    logic [31:0] v;
    int unsigned n;
    // Release every hart normally first.
    for (int h = 0; h < e.num_harts; h++) begin
      e.wr(12'(16 * h + 12), 32'h8000_1000 + 32'(h) * 32'h100);
      e.wr(12'(16 * h), 32'h2);
    end
    idle(5);
    for (int h = 0; h < e.num_harts; h++) begin
      n = e.model.releases[h];
      // Running hart, quiesce after 6 cycles, memory side busy until cancelled.
      e.resp[h].quiesce_delay = 6;
      e.wr(12'(16 * h), 32'h0000_000A);
      e.wait_state(h, 1, 4);
      e.resp[h].mem_busy     = 12;
      e.resp[h].cancel_delay = 4;
      e.wait_state(h, 2, 20);
      restart_done(h, n + 1, "running");
      e.rd(12'(16 * h), v);
      void'(check(v == 32'h2, $sformatf("HART_CTRL after release %08h", v)));
      // Debug halt: quiesced at once.
      e.resp[h].halted        = 1'b1;
      e.resp[h].quiesce_delay = 0;
      idle(2);
      e.wr(12'(16 * h), 32'h0000_000A);
      restart_done(h, n + 2, "halted");
      void'(check(!e.resp[h].halted, "debug halt survived the reset"));
      // Already in reset.
      e.wr(12'(16 * h), 32'h0000_0001);
      e.wr(12'(16 * h), 32'h0000_0009);
      e.rd(12'(16 * h + 8), v);
      void'(check(v[5:4] == 2, "a hart in reset does not quiesce"));
      restart_done(h, n + 3, "in reset");
      // Hold, RESTART while held, release by clearing the hold.
      e.resp[h].quiesce_delay = 2;
      e.wr(12'(16 * h), 32'h0000_001A);
      e.wait_state(h, 3, 40);
      idle(10);
      e.rd(12'(16 * h + 8), v);
      void'(check(v[5:4] == 3, "held state left by itself"));
      e.wr(12'(16 * h), 32'h0000_001A);
      e.wait_state(h, 3, 40);
      void'(check(e.model.releases[h] == n + 3, "released while held"));
      e.wr(12'(16 * h), 32'h0000_0002);
      restart_done(h, n + 4, "held");
      // Back to back: two RESTART writes, then one right after the release.
      e.wr(12'(16 * h), 32'h0000_000A);
      e.wr(12'(16 * h), 32'h0000_000A);
      restart_done(h, n + 5, "back to back");
      e.wr(12'(16 * h), 32'h0000_000A);
      restart_done(h, n + 6, "after a release");
    end
    idle(4);
  endtask

endclass
