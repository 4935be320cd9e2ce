// Test intc_timer: mtime counts clk_core cycles; a write of MTIME_LO replaces the low half
// and the count continues from it with the high half not stepping on that edge; the 64-bit
// carry from the low half into the high half; a write of MTIME_HI alone; mtip of each context
// follows mtime >= MTIMECMP one cycle later, including a compare written in one half only;
// MTIMECMP resets to all ones (no mtip after reset).
class test_intc_timer extends intc_test_base;

  function new(intc_env env_i);
    super.new("intc_timer", env_i);
  endfunction

  virtual task run();
    bit [31:0] lo;
    bit [31:0] hi;
    bit [31:0] lo2;
    void'(check(vif.irq[0].mtip === 1'b0, "mtip after reset"));
    rd(tmr_off(0, 0), lo);
    rd(tmr_off(0, 1), hi);
    void'(check(lo == '1 && hi == '1, $sformatf("MTIMECMP reset %08h_%08h", hi, lo)));
    rd(OffMtimeLo, lo);
    rd(OffMtimeLo, lo2);
    void'(check(lo2 > lo, $sformatf("mtime does not count: %08h then %08h", lo, lo2)));
    // Carry: low half near the wrap
    wr(OffMtimeLo, 32'h0);
    wr(OffMtimeHi, 32'h0000_0005);
    wr(OffMtimeLo, 32'hFFFF_FFC0);
    rd(OffMtimeHi, hi);
    void'(check(hi == 32'h5, $sformatf("MTIME_HI %08h before the wrap", hi)));
    wait_cycles(80);
    rd(OffMtimeHi, hi);
    rd(OffMtimeLo, lo);
    void'(check(hi == 32'h6 && lo < 32'h100, $sformatf("after the wrap %08h_%08h", hi, lo)));
    // High half alone: the low half keeps counting
    wr(OffMtimeHi, 32'h1234_5678);
    rd(OffMtimeLo, lo2);
    void'(check(lo2 > lo, "MTIME_HI write stopped the low half"));
    // Compare per context, both halves
    for (int unsigned c = 0; c < nc; c++) begin
      wr(tmr_off(c, 0), 32'hFFFF_FFFF);
      wr(tmr_off(c, 1), 32'h1234_5678);
      wr(tmr_off(c, 0), model.mtime_lo + 32'd40 + 32'(10 * c));
    end
    for (int unsigned c = 0; c < nc; c++) begin
      void'(check(vif.irq[c].mtip === 1'b0, $sformatf("mtip of context %0d early", c)));
    end
    wait_cycles(100);
    for (int unsigned c = 0; c < nc; c++) begin
      void'(check(vif.irq[c].mtip === 1'b1, $sformatf("mtip of context %0d missing", c)));
    end
    // One half: raising MTIMECMP_HI alone clears mtip of context 0 only
    wr(tmr_off(0, 1), 32'h1234_5679);
    wait_cycles(2);
    void'(check(
        vif.irq[0].mtip === 1'b0 && (nc < 2 || vif.irq[1].mtip === 1'b1),
        "MTIMECMP_HI write did not act on its context alone"
    ));
    // The carry of mtime into the high half reaches MTIMECMP_HI
    wr(tmr_off(0, 0), 32'h0);
    wr(OffMtimeLo, 32'h0);
    wr(OffMtimeHi, 32'h1234_5678);
    wr(OffMtimeLo, 32'hFFFF_FFF0);
    wait_cycles(2);
    void'(check(vif.irq[0].mtip === 1'b0, "mtip before the carry reached MTIMECMP_HI"));
    wait_cycles(30);
    void'(check(vif.irq[0].mtip === 1'b1, "mtip after the carry reached MTIMECMP_HI"));
  endtask

endclass
