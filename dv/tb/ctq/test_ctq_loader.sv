// Test ctq_loader: the register loader with the source reader. A 32-word broadcast to every
// hart (CONFIG = all harts, COUNT 32, BCAST, LOAD, SRC) with the TCM always ready, harts that
// halt within 8 cycles and acknowledge each register write one cycle after the request: the
// first source read and the halt requests must appear in the cycle after the CONFIG write's
// acceptance, every hart must hold x1 to x31 and resume at the 32nd word, and the test prints
// the cycles from the CONFIG write's acceptance to the last resume request and to the last
// hart leaving halt (the unit's part of the 200-cycle context-broadcast target). Then the same
// broadcast again with random TCM ready and hart delays, and loader hand-overs of 1 to 31
// words to random harts from control-core pushes.
class test_ctq_loader extends ctq_test_base;

  function new(ctq_env env_c);
    super.new("ctq_loader", env_c);
  endfunction

  task one(bit [3:0] mask, int unsigned count, bit src, bit measure, string what);
    bit [31:0] words[$];
    longint unsigned acc;
    longint unsigned last_res = 0;
    longint unsigned last_run = 0;
    longint unsigned first_halt_req = 0;
    bit seen_halt_req = 1'b0;
    bit [31:0] addr = 32'h0010_0000 + 32'($urandom_range(63) * 4);
    int unsigned resumes0[4];
    for (int h = 0; h < int'(nh); h++) begin
      env_c.harts[h].clear_log();
      resumes0[h] = env_c.harts[h].n_resumes;
    end
    if (src) fill_buffer(addr, count, words);
    else rand_words(count, words);
    env_c.tcm.seen_req = 1'b0;
    start(mask, count, 1'b1, 1'b1, src, addr, acc);
    fork
      if (!src) push_words(words, 0);
      begin
        // Wait until every destination hart resumed.
        int unsigned guard = 0;
        forever begin
          bit all = 1'b1;
          @(negedge vif.clk_i);
          for (int h = 0; h < int'(nh); h++) begin
            if (mask[h] && env_c.harts[h].n_resumes == resumes0[h]) all = 1'b0;
          end
          if (all) break;
          guard++;
          if (guard > 5000) begin
            void'(check(1'b0, $sformatf("%s: not every hart resumed", what)));
            break;
          end
        end
      end
    join
    for (int h = 0; h < int'(nh); h++) begin
      if (!mask[h]) continue;
      if (!seen_halt_req || env_c.halt_rise[h] < first_halt_req)
        first_halt_req = env_c.halt_rise[h];
      seen_halt_req = 1'b1;
      if (env_c.res_rise[h] > last_res) last_res = env_c.res_rise[h];
      if (env_c.harts[h].resume_cycle > last_run) last_run = env_c.harts[h].resume_cycle;
    end
    wait_not_busy();
    for (int h = 0; h < int'(nh); h++) begin
      if (!mask[h]) continue;
      check_loaded(h, words, what);
      void'(check(
          env_c.harts[h].pc == words[count-1],
          $sformatf(
              "%s: hart %0d resumed at %08h, expected %08h",
              what,
              h,
              env_c.harts[h].pc,
              words[count-1])
      ));
    end
    if (measure) begin
      void'(check(
          first_halt_req == acc + 1,
          $sformatf(
              "%s: first halt_req %0d cycles after the CONFIG acceptance, expected 1",
              what,
              first_halt_req - acc)
      ));
      if (src) begin
        void'(check(
            env_c.tcm.first_req_cycle == acc + 1,
            $sformatf(
                "%s: first source read %0d cycles after the CONFIG acceptance, expected 1",
                what,
                env_c.tcm.first_req_cycle - acc)
        ));
      end
      void'(check(
          last_run - acc < 200, $sformatf("%s: %0d cycles, target 200", what, last_run - acc)
      ));
      idscp_dv_report::info(name, $sformatf(
                            {
                              "%s: %0d words to %0d harts: last resume_req %0d cycles and last ",
                              "hart out of halt %0d cycles after the CONFIG write's acceptance"
                            },
                            what,
                            count,
                            $countones(
                                mask
                            ),
                            last_res - acc,
                            last_run - acc
                            ));
    end
  endtask

  virtual task run();
    bit [3:0] all = 4'((1 << nh) - 1);
    env_c.reg_drv.idle_pct = 0;
    env_c.tcm.ready_pct = 100;
    for (int h = 0; h < int'(nh); h++) begin
      env_c.harts[h].halt_min = 8;
      env_c.harts[h].halt_max = 8;
      env_c.harts[h].ack_min  = 1;
      env_c.harts[h].ack_max  = 1;
      env_c.harts[h].res_min  = 1;
      env_c.harts[h].res_max  = 1;
    end
    one(all, 32, 1'b1, 1'b1, "loader broadcast");
    env_c.tcm.ready_pct = 50;
    for (int h = 0; h < int'(nh); h++) begin
      env_c.harts[h].halt_min = 1;
      env_c.harts[h].halt_max = 30;
      env_c.harts[h].ack_min  = 1;
      env_c.harts[h].ack_max  = 6;
      env_c.harts[h].res_max  = 5;
    end
    env_c.reg_drv.idle_pct = 20;
    one(all, 32, 1'b1, 1'b0, "loader broadcast, random timing");
    for (int i = 0; i < 6; i++) begin
      bit [3:0] m = 4'($urandom_range(all, 1));
      int unsigned c = $urandom_range(31, 1);
      bit src = ($urandom_range(1) == 1);
      one(m, c, src, 1'b0, $sformatf("loader hand-over %0d", i));
    end
  endtask

endclass
