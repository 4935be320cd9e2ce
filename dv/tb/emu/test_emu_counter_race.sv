// Test emu_counter_race: CORR_COUNT writes in the cycle of counted events (the write wins),
// a few cycles before and after; threshold crossings by events (IRQ_STATUS.CORR_THR, ferr
// with IRQ_ENABLE.CORR_THR; a threshold of 0 never fires; a crossing is only a step from below
// to at or above); several events of one group in a cycle; saturation at 0xFFFF.
class test_emu_counter_race extends emu_test_base;

  function new(emu_env env_e);
    super.new("emu_counter_race", env_e);
  endfunction

  virtual task run();
    bit [31:0] v;
    idscp_reg_txn t;
    env_e.reg_drv.idle_pct = 0;
    wr(OffIrqEn, 32'h07);
    // Write racing counts on group 1 (DTCM, inputs 1 and 2)
    for (int d = -2; d <= 2; d++) begin
      longint unsigned e_cyc = env_e.cyc + 6;
      event_at(6, 1, idscp_pkg::ErrSrcDtcm, idscp_pkg::SevCorrectable);
      event_at(6, 2, idscp_pkg::ErrSrcDtcm, idscp_pkg::SevCorrectable);
      access (idscp_pkg::SrcCtrl, OffCnt + 12'd8, 1'b1, 32'd100, t, e_cyc + 64'(d));
      wait_cycles(4);
      rd(OffCnt + 12'd8, v);
      void'(check(
          v == ((d <= 0) ? ((d == 0) ? 100 : 102) : 100),
          $sformatf(
              "write at E %0d: count %0d", d, v)
      ));
      drain();
    end
    // Thresholds
    wr(OffCnt + 12'd0, 0);
    wr(OffThr + 12'd0, 3);
    wr(OffIrqSt, 32'h1F);
    for (int i = 0; i < 5; i++) begin
      event_at(0, 0, idscp_pkg::ErrSrcItcm, idscp_pkg::SevCorrectable);
      wait_cycles(3);
      rd(OffIrqSt, v);
      void'(check(
          v[0] == (i >= 2), $sformatf("count %0d, threshold 3: CORR_THR %0b", i + 1, v[0])
      ));
    end
    void'(check(vif.irq.ferr === 1'b1, "ferr low with CORR_THR enabled and set"));
    wr(OffIrqSt, 32'h1);
    event_at(0, 0, idscp_pkg::ErrSrcItcm, idscp_pkg::SevCorrectable);
    wait_cycles(3);
    rd(OffIrqSt, v);
    void'(check(!v[0], "CORR_THR set again above the threshold"));
    wr(OffThr + 12'd0, 0);
    wr(OffCnt + 12'd0, 0);
    event_at(0, 0, idscp_pkg::ErrSrcItcm, idscp_pkg::SevCorrectable);
    wait_cycles(3);
    rd(OffIrqSt, v);
    void'(check(!v[0], "CORR_THR set with a threshold of 0"));
    // Saturation
    wr(OffCnt + 12'd8, 32'hFFFE);
    event_at(0, 1, idscp_pkg::ErrSrcDtcm, idscp_pkg::SevCorrectable);
    event_at(0, 2, idscp_pkg::ErrSrcDtcm, idscp_pkg::SevCorrectable);
    event_at(1, 1, idscp_pkg::ErrSrcDtcm, idscp_pkg::SevCorrectable);
    wait_cycles(4);
    rd(OffCnt + 12'd8, v);
    void'(check(v == 32'hFFFF, $sformatf("saturated count %08h", v)));
    // Four events of one group in one cycle (instruction cache, voter inputs with extra ones)
    wr(OffCnt + 12'd16, 0);
    for (int k = 0; k < 4; k++) begin
      event_at(0, (k == 0) ? 8 : int'(ni) - k, idscp_pkg::ErrSrcIcacheData,
               idscp_pkg::SevCorrectable);
    end
    wait_cycles(3);
    rd(OffCnt + 12'd16, v);
    void'(check(v == 4, $sformatf("four events of one group in a cycle counted as %0d", v)));
    drain();
  endtask

endclass
