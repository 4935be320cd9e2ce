// Test wdt_random: random register traffic from every requester kind (control core, each
// compute hart index, AXI4 subordinate, debug module, scrubber, cache engines): kicks with
// right and wrong keys and byte enables, heartbeats to every slot, status clears, reads,
// configuration writes with short timeouts (so both stages and hart timeouts expire), writes to
// COUNT, unmapped offsets, and the lock late in the run. The environment checks every answer
// and output against the model.
class test_wdt_random extends wdt_test_base;

  int unsigned n;

  function new(wdt_env env_w, int unsigned n);
    super.new("wdt_random", env_w);
    this.n = n;
  endfunction

  function idscp_pkg::idscp_src_kind_e rand_kind();
    int unsigned r = $urandom_range(99);
    if (r < 45) return idscp_pkg::SrcCtrl;
    if (r < 75) return idscp_pkg::SrcHart;
    if (r < 85) return idscp_pkg::SrcAxiSub;
    if (r < 95) return idscp_pkg::SrcDebug;
    return (r < 97) ? idscp_pkg::SrcScrub : idscp_pkg::SrcCache;
  endfunction

  function bit [31:0] short_count();
    return 32'($urandom_range(120));
  endfunction

  function wdt_cross_txn rand_access(int unsigned i);
    idscp_pkg::idscp_src_kind_e k = rand_kind();
    bit [1:0] h = (k == idscp_pkg::SrcHart) ? 2'($urandom_range(3)) : 2'd0;
    int unsigned r = $urandom_range(99);
    wdt_cross_txn t;
    if (r < 22) begin
      // Kick, mostly right
      bit good = ($urandom_range(9) != 0);
      if (good) k = idscp_pkg::SrcCtrl;
      t = new(
          k,
          (k == idscp_pkg::SrcHart) ? h : 2'd0,
          OffKick,
          1'b1,
          good ? KickKey : (($urandom_range(
              1
          ) == 0) ? KickKey ^ (1 << $urandom_range(
              31
          )) : $urandom),
          good ? 4'hF : 4'($urandom_range(
              15
          ))
      );
    end else if (r < 50) begin
      // Heartbeat, mostly by the own hart
      int unsigned slot = $urandom_range(3);
      if ($urandom_range(3) != 0) begin
        k = idscp_pkg::SrcHart;
        h = 2'(slot);
      end
      t = new(
          k,
          h,
          OffBeat + 12'(4 * slot),
          ($urandom_range(
              5
          ) != 0),
          ($urandom_range(
              7
          ) == 0) ? 32'h0 : 32'h1,
          ($urandom_range(
              7
          ) == 0) ? 4'he : 4'hF
      );
    end else if (r < 60) begin
      t = new(k, h, OffStatus, 1'b1, $urandom & 32'h000F_010F);
    end else if (r < 78) begin
      bit [11:0] offs[7] = '{
          OffCtrl,
          OffTimeout,
          OffSecond,
          OffStatus,
          OffCount,
          OffWindow,
          OffKick
      };
      t = new(k, h, offs[$urandom_range(6)], 1'b0, '0);
    end else if (r < 92) begin
      int unsigned w = $urandom_range(3);
      if ($urandom_range(4) != 0) k = idscp_pkg::SrcCtrl;
      if (k != idscp_pkg::SrcHart) h = 2'd0;
      case (w)
        0: begin
          bit [31:0] c = CtrlEn | hart_en_bits(
              4'($urandom_range(15))
          ) | (($urandom_range(
              3
          ) == 0) ? CtrlWinEn : 0);
          if ($urandom_range(1) == 0) c |= CtrlRstEn;
          if (i > (n * 4) / 5 && $urandom_range(9) == 0) c |= CtrlLock;
          t = new(k, h, OffCtrl, 1'b1, c);
        end
        1: t = new(k, h, OffTimeout, 1'b1, 32'd20 + short_count());
        2: t = new(k, h, OffSecond, 1'b1, short_count());
        default: t = new(k, h, OffWindow, 1'b1, 32'd10 + short_count());
      endcase
    end else begin
      bit [11:0] bad[6] = '{OffCount, 12'h01C, 12'h030, 12'h100, 12'hFFC, 12'h800};
      t = new(k, h, bad[$urandom_range(5)], ($urandom_range(1) == 1), $urandom);
    end
    return t;
  endfunction

  // Hook before each access of the traffic (wdt_aon_reset writes the configuration again).
  virtual task before_access();
  endtask

  // The n random accesses, one at a time; counters run out now and then.
  task traffic(int unsigned max_wait);
    for (int unsigned i = 0; i < n; i++) begin
      before_access();
      env_w.reg_drv.add(rand_access(i));
      while (!env_w.reg_drv.idle()) @(posedge vif.clk_core_i);
      if ($urandom_range(19) == 0) wait_aon($urandom_range(max_wait));
    end
  endtask

  // Disturbance of the always-on side, for the tests that extend this one.
  bit stop_disturb = 1'b0;

  virtual task disturb();
  endtask

  // Calls disturb() every gap_min to gap_min + gap_rand core cycles, three times out of four
  // 0 to into_max core cycles into a crossing access, until stop_disturb.
  task disturber(int unsigned gap_min, int unsigned gap_rand, int unsigned into_max);
    while (!stop_disturb) begin
      wait_core(gap_min + $urandom_range(gap_rand));
      if (stop_disturb) break;
      if ($urandom_range(3) != 0) begin
        int unsigned guard = 0;
        while (!stop_disturb && guard < 2000 &&
               !(env_w.reg_drv.out_txn() != null && !env_w.reg_drv.out_txn().exp_local)) begin
          wait_core(1);
          guard++;
        end
        if (stop_disturb) break;
        wait_core($urandom_range(into_max));
      end
      disturb();
    end
  endtask

  virtual task run();
    setup(32'd60, 32'd40, CtrlEn | CtrlRstEn | hart_en_bits(4'hF));
    traffic(80);
    wait_aon(20);
    idscp_dv_report::info(name, $sformatf(
                          {
                            "%0d local, %0d crossing, %0d err answers, latency %0d to %0d; ",
                            "%0d first-stage and %0d hart expiries, %0d reset requests"
                          },
                          env_w.reg_drv.n_local,
                          env_w.reg_drv.n_cross,
                          env_w.reg_drv.n_err,
                          env_w.reg_drv.cross_lat_min,
                          env_w.reg_drv.cross_lat_max,
                          model.n_stage1_set,
                          model.n_hto_set,
                          model.n_sysrst
                          ));
    void'(check(
        env_w.reg_drv.n_local > 0 && env_w.reg_drv.n_cross > 0 && env_w.reg_drv.n_err > 0,
        "traffic did not reach local, crossing and err answers"
    ));
    void'(check(
        model.n_stage1_set > 0 && model.n_hto_set > 0, "no first-stage or hart expiry in the run"
    ));
  endtask

endclass
