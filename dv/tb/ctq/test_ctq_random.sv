// Test ctq_random: a series of random hand-overs (destination mask, 1 to 32 words, broadcast
// or shared, software delivery or register loader, control-core pushes or the source reader)
// with random reader timing (TCM ready), random hart halt/acknowledge/resume delays, random
// pop timing, aborts at random points, hart resets during broadcast hand-overs, and background
// accesses by every requester kind (allowed reads, forbidden writes, other harts' windows,
// unmapped offsets). The engine checks every response, interrupt level and loader request
// against the model; after each hand-over the words each software hart received and the
// registers of each loaded hart are compared with the words sent.
class test_ctq_random extends ctq_test_base;

  int unsigned n_handovers;
  bit          stop_bg      = 1'b0;
  int unsigned n_bg         = 0;

  function new(ctq_env env_c, int unsigned n_handovers);
    super.new("ctq_random", env_c);
    this.n_handovers = n_handovers;
  endfunction

  // One background access by a random requester, none of which changes the hand-over.
  task background_one();
    idscp_reg_txn t;
    int unsigned pick = $urandom_range(11);
    int unsigned w = $urandom_range(3);
    int unsigned k = $urandom_range(nh - 1);
    idscp_pkg::idscp_src_kind_e rk = ($urandom_range(
        1
    ) == 1) ? idscp_pkg::SrcAxiSub : idscp_pkg::SrcDebug;
    bit [11:0] offs[5] = '{OffConfig, OffStatus, OffSrcAddr, OffAvail, OffAvail};
    case (pick)
      0, 1, 2: begin
        bit [11:0] o = offs[$urandom_range(4)];
        if (o == OffAvail) o = OffAvail + 12'(16 * w);
        access (rk, 2'd0, o, 1'b0, '0, t);
      end
      3: begin
        bit [11:0] wo[4] = '{OffConfig, OffData, OffAbort, OffSrcAddr};
        access (rk, 2'd0, wo[$urandom_range(3)], 1'b1, $urandom, t);
        void'(check(t.err, "write by the AXI4 subordinate or debug module not refused"));
      end
      4: begin
        // Another hart's window (pop or acknowledge).
        int unsigned o = (k + 1 + $urandom_range(2)) % 4;
        if (o == k) o = (k + 1) % 4;
        if ($urandom_range(1) == 1)
          access (idscp_pkg::SrcHart, 2'(k), OffPop + 12'(16 * o), 1'b0, '0, t);
        else access (idscp_pkg::SrcHart, 2'(k), OffAck + 12'(16 * o), 1'b1, 32'h1, t);
        if (o < nh) void'(check(t.err, "access to another hart's window not refused"));
      end
      5: access (idscp_pkg::SrcHart, 2'(k), OffAvail + 12'(16 * k), 1'b0, '0, t);
      6: begin
        access (idscp_pkg::SrcHart, 2'(k), ($urandom_range(1) == 1) ? OffStatus : OffConfig, 1'b0,
                '0, t);
        void'(check(t.err, "compute hart read of STATUS/CONFIG not refused"));
      end
      7: begin
        bit [11:0] un[5] = '{12'h014, 12'h020, 12'h0FC, 12'h200, 12'hFFC};
        bit rw = ($urandom_range(1) == 1);
        access (rk, 2'd0, un[$urandom_range(4)], rw, $urandom, t);
        void'(check(t.err, "unmapped offset not refused"));
      end
      8: begin
        access (idscp_pkg::SrcCtrl, 2'd0, OffPop + 12'(16 * w), 1'b0, '0, t);
        if (w < nh) void'(check(t.err, "control-core pop not refused"));
      end
      9: access (rk, 2'd0, OffStatus, 1'b0, '0, t);
      10: begin
        access (idscp_pkg::SrcHart, 2'(k), OffData, 1'b1, $urandom, t);
        void'(check(t.err, "compute hart push not refused"));
      end
      default: begin
        access (rk, 2'd0, OffAvail + 12'(16 * w), 1'b1, $urandom, t);
        if (w < nh) void'(check(t.err, "HART_AVAIL write not refused"));
      end
    endcase
    n_bg++;
  endtask

  task background();
    while (!stop_bg) begin
      wait_cycles($urandom_range(12, 1));
      background_one();
    end
  endtask

  // Waits until no loader has a request or resume in progress (outside a hand-over).
  task settle_loaders();
    int unsigned guard = 0;
    forever begin
      bit busy_ld = 1'b0;
      for (int h = 0; h < int'(nh); h++) begin
        if (env_c.model.ld[h] inside {ctq_model::LdResume, ctq_model::LdHalt,
                                      ctq_model::LdCancel, ctq_model::LdRelease} ||
            env_c.model.lpend[h])
          busy_ld = 1'b1;
      end
      if (!busy_ld) return;
      @(posedge vif.clk_i);
      guard++;
      if (guard > 2000) begin
        void'(check(1'b0, "loaders did not settle"));
        return;
      end
    end
  endtask

  virtual task run();
    bit [31:0] words[$];
    bit [31:0] s;
    idscp_reg_txn t;
    int unsigned n_abort_req = 0;
    int unsigned n_rst = 0;
    int unsigned n_load = 0;
    int unsigned n_src = 0;
    int unsigned n_shared = 0;
    int unsigned n_src_bad = 0;
    int unsigned bad0;
    int unsigned n_src_err = 0;
    fork
      background();
    join_none
    for (int unsigned n = 0; n < n_handovers; n++) begin
      bit [3:0] mask = 4'($urandom_range((1 << nh) - 1, 1));
      int unsigned count = ($urandom_range(3) == 0) ? 32 : $urandom_range(32, 1);
      bit bcast = ($urandom_range(3) != 0);
      bit load = bcast && ($urandom_range(2) == 0);
      bit src = ($urandom_range(4) < 2);
      bit do_abort = ($urandom_range(4) == 0);
      bit do_rst = bcast && ($countones(mask) >= 2) && ($urandom_range(5) == 0);
      bit [31:0] addr = 32'h0010_0000 + 32'($urandom_range(255) * 4);
      longint unsigned acc;
      env_c.tcm.ready_pct = $urandom_range(100, 30);
      env_c.reg_drv.idle_pct = $urandom_range(40);
      for (int h = 0; h < int'(nh); h++) begin
        env_c.harts[h].halt_max = $urandom_range(20, 1);
        env_c.harts[h].ack_max  = $urandom_range(5, 1);
        env_c.harts[h].res_max  = $urandom_range(4, 1);
        env_c.harts[h].clear_log();
      end
      if (src) fill_buffer(addr, count, words);
      else rand_words(count, words);
      // A source read answered with err or poison fails some source-reader hand-overs.
      env_c.tcm.bad_at = -1;
      bad0 = env_c.tcm.n_bad;
      if (src && $urandom_range(5) == 0) begin
        env_c.tcm.bad_at = int'(env_c.tcm.n_acc) + $urandom_range(count - 1);
        n_src_bad++;
      end
      n_load += load;
      n_src += src;
      n_shared += !bcast;
      start(mask, count, bcast, load, src, addr, acc);
      fork
        if (!src) push_words(words, 3);
        if (!load) begin
          for (int h = 0; h < int'(nh); h++) begin
            if (mask[h]) begin
              fork
                automatic int hh = h;
                sw_handler(hh, bcast ? count : count, !bcast, 3000, 5);
              join_none
            end
          end
          wait fork;
        end
        if (do_abort) begin
          wait_cycles($urandom_range(10 + 4 * count, 1));
          ctrl_wr(OffAbort, 32'h1, t);
          n_abort_req++;
        end
        if (do_rst) begin
          int h;
          do h = $urandom_range(nh - 1); while (!mask[h]);
          wait_cycles($urandom_range(6 * count, 1));
          env_c.rst.pulse(h, $urandom_range(6, 1));
          n_rst++;
        end
      join
      wait_not_busy();
      settle_loaders();
      // Outcome: software harts got a prefix of the words in order (broadcast) or the shared
      // words in order between them; loaded harts hold the context unless held or reset.
      if (!load && bcast) begin
        for (int h = 0; h < int'(nh); h++) begin
          if (!mask[h]) continue;
          foreach (got[h][i]) begin
            void'(check(
                got[h][i] == words[i],
                $sformatf(
                    "hand-over %0d hart %0d word %0d: %08h, sent %08h",
                    n,
                    h,
                    i,
                    got[h][i],
                    words[i])
            ));
          end
        end
      end
      if (load && !do_abort && !do_rst && env_c.tcm.n_bad == bad0) begin
        for (int h = 0; h < int'(nh); h++) begin
          if (mask[h]) check_loaded(h, words, $sformatf("hand-over %0d", n));
        end
      end
      // Recovery of held harts by a hart reset, and of aborted software harts.
      ctrl_rd(OffStatus, s);
      for (int h = 0; h < int'(nh); h++) begin
        if (s[20+h]) begin
          env_c.rst.pulse(h, 2);
        end
        if (env_c.model.aborted[h]) begin
          access (idscp_pkg::SrcHart, 2'(h), OffAck + 12'(16 * h), 1'b1, 32'h1, t);
        end
      end
      wait_cycles(4);
      if (s[17]) begin
        n_src_err++;
        ctrl_wr(OffStatus, 32'h0002_0000, t);
      end
      ctrl_rd(OffStatus, s);
      void'(check(
          s[23:20] == 0, $sformatf("hand-over %0d: STATUS.HELD %0h after recovery", n, s[23:20])
      ));
    end
    stop_bg = 1'b1;
    wait_cycles(30);
    void'(check(
        env_c.model.n_done + env_c.model.n_abort >= n_handovers,
        $sformatf(
            "%0d hand-overs completed and %0d aborted of %0d",
            env_c.model.n_done,
            env_c.model.n_abort,
            n_handovers)
    ));
    void'(check(
        env_c.model.n_pop > 0 && env_c.model.n_ld_words > 0 && env_c.tcm.n_acc > 0,
        "no pops, loader writes or source reads"
    ));
    void'(check(n_src_err > 0 || n_src_bad == 0, "no source read error reached STATUS.SRC_ERR"));
    idscp_dv_report::info(name, $sformatf(
                          {
                            "%0d hand-overs (%0d loader, %0d source reader, %0d shared), %0d ",
                            "completed, %0d aborted, %0d hart resets, %0d pushes, %0d pops, %0d ",
                            "loader writes, %0d held, %0d refused accesses, %0d background, %0d ",
                            "source read errors"
                          },
                          n_handovers,
                          n_load,
                          n_src,
                          n_shared,
                          env_c.model.n_done,
                          env_c.model.n_abort,
                          n_rst,
                          env_c.model.n_push,
                          env_c.model.n_pop,
                          env_c.model.n_ld_words,
                          env_c.model.n_held,
                          env_c.model.n_acc_err,
                          n_bg,
                          n_src_err
                          ));
  endtask

endclass
