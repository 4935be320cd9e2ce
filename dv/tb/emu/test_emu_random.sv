// Test emu_random: random events of random sources and severities on every input at
// changing rates, with firmware-like register traffic in parallel: STATUS and record reads,
// REC_CLEAR of random banks, IRQ_STATUS and STATUS.OVERFLOW clears, counter and threshold
// writes, IRQ_ENABLE changes and injection arms, from the control core, the debug module and
// the AXI4 subordinate (reads). The model checks every response, ferr, the SoC outputs and the
// injection outputs in every cycle.
class test_emu_random extends emu_test_base;

  int unsigned cycles;

  function new(emu_env env_e, int unsigned cycles);
    super.new("emu_random", env_e);
    this.cycles = cycles;
  endfunction

  task firmware_one();
    idscp_reg_txn t;
    bit [31:0] v;
    int unsigned pick = $urandom_range(19);
    int b = $urandom_range(7);
    int g = $urandom_range(7);
    bit [31:0] rv = $urandom_range(31);
    bit [31:0] cv = 32'($urandom_range(3)) << (4 * $urandom_range(3));
    bit [11:0] ro = 12'(4 * $urandom_range(1023));
    bit rw = ($urandom_range(1) == 1);
    case (pick)
      0, 1, 2: rd(OffStatus, v);
      3, 4: rd(OffRec + 12'(32 * b + 4 * $urandom_range(6)), v);
      5, 6: wr(OffRec + 12'(32 * b + 24), 32'h1);
      7: wr(OffIrqSt, rv);
      8: wr(OffStatus, 32'h100);
      9: rd(OffIrqSt, v);
      10: rd(OffCnt + 12'(8 * g), v);
      11: wr(OffCnt + 12'(8 * g), cv);
      12: wr(OffThr + 12'(8 * g), ($urandom_range(2) == 0) ? 0 : $urandom_range(40, 1));
      13: wr(OffIrqEn, rv);
      14: begin
        int k = $urandom_range(idscp_pkg::NumInj - 1);
        access (($urandom_range(1) == 1) ? idscp_pkg::SrcDebug : idscp_pkg::SrcCtrl,
                OffInj + 12'(4 * k), 1'b1, $urandom, t);
      end
      15: access (idscp_pkg::SrcAxiSub, ro, 1'b0, '0, t);
      16: access (idscp_pkg::SrcAxiSub, ro, 1'b1, $urandom, t);
      17: access (idscp_pkg::SrcHart, ro, rw, $urandom, t);
      18: rd(OffInj + 12'(4 * $urandom_range(idscp_pkg::NumInj - 1)), v);
      default: rd(OffCnt + 12'(8 * g + 4), v);
    endcase
  endtask

  virtual task run();
    bit stop = 1'b0;
    fork
      while (!stop) begin
        firmware_one();
        wait_cycles($urandom_range(6));
      end
    join_none
    for (int unsigned c = 0; c < cycles; c += 200) begin
      int unsigned m = $urandom_range(5);
      env_e.ev_drv.rate_per_mille = (m == 0) ? 0 : (m < 3) ?
          $urandom_range(20, 1) : (m == 3) ? $urandom_range(120, 20) : $urandom_range(400, 100);
      env_e.reg_drv.idle_pct = $urandom_range(60);
      if ($urandom_range(7) == 0) env_e.ev_drv.burst_next = 1'b1;
      wait_cycles(200);
    end
    env_e.ev_drv.rate_per_mille = 0;
    stop = 1'b1;
    wait_cycles(20);
    drain();
    void'(check(
        env_e.model.n_records > 5 * nb && env_e.model.n_lost > 0 && env_e.model.n_thr > 0,
        $sformatf(
            "too little activity: %0d records, %0d lost, %0d threshold crossings",
            env_e.model.n_records,
            env_e.model.n_lost,
            env_e.model.n_thr)
    ));
    idscp_dv_report::info(name, $sformatf(
                          {
                            "%0d events, %0d records, %0d overwrites, %0d lost, %0d hold ",
                            "overflows, %0d overflow counts, %0d threshold crossings, %0d ",
                            "injections done, %0d refused accesses, %0d register accesses"
                          },
                          env_e.model.n_events,
                          env_e.model.n_records,
                          env_e.model.n_overwrites,
                          env_e.model.n_lost,
                          env_e.model.n_hold_ovf,
                          env_e.model.n_ovf_counts,
                          env_e.model.n_thr,
                          env_e.model.n_inj_done,
                          env_e.model.n_acc_err,
                          env_e.reg_drv.n_acc
                          ));
  endtask

endclass
