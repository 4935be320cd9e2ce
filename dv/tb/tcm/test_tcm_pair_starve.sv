// Test tcm_pair_starve, written from the TCM subsystem page ("8-byte compute accesses",
// "Arbitration"): cmp_d presents a block access in every cycle (a read of a block that the
// fixed requesters write; 1 in 4 a write of another block) for starve_limit 0, 1, 4, 8 and 30.
// The engine checks each bank's grant against the model's two-bank rule (so a fixed request
// is held exactly where the hold rule says), every response, the bound L + B, ctrl_d's three
// free cycles and a wait of at most two cycles under the pair order.
// Reads: ctrl_d reads bank 0 and sub bank 1 in every cycle (no bank busy): the longest wait is
// exactly L and ctrl_d loses at most one cycle in a row.
// Alternate busy cycles: read-modify-writes to one bank are presented in cycles 4k and 4k + 1
// only, to the other in 4k + 2 and 4k + 3 only (one not taken is withdrawn), so each bank is
// busy with its two pending writes while the other takes its two: in every cycle one bank is
// busy, and only the hold of the fixed groups lets the block access in. Schedules: ctrl_d on
// bank 0, sub on bank 1; sub on bank 0, ctrl_d AMOs on bank 1; ctrl_d alone on both. Bound of
// each wait: max(L, 2) + 2 denied cycles (a grant takes both banks, so no bank is busy two
// cycles later and an owed turn is paid or forfeited one or two cycles after it; the counters
// reach L after L denials; then at most two cycles of pending writes). The fixed groups must be
// held in some cycles, each bank in some run of each schedule, and a control-core fetch stream
// to the ITCM is never held.
task automatic test_tcm_pair_starve(input int unsigned cycles);
  localparam int NumSched = 4;  // 0: reads; 1 to 3: the alternate-busy schedules
  bit [7:0] limits[5] = '{8'd0, 8'd1, 8'd4, 8'd8, 8'd30};
  string sched_name[NumSched] = '{
      "reads",
      "ctrl_d bank 0, sub bank 1",
      "sub bank 0, ctrl_d AMOs bank 1",
      "ctrl_d alone"
  };
  bit [31:0] w0 = priv_end + 32'h280;  // bank 0
  bit [31:0] w1 = priv_end + 32'h28C;  // bank 1
  bit [31:0] blk = priv_end + 32'h2C0;  // read by the block access, written by ports
  bit [31:0] blk2 = priv_end + 32'h2C8;  // written by the block access
  int unsigned n = cycles / (5 * NumSched);
  int unsigned lim;
  int unsigned bound;  // longest wait in the alternate-busy schedules
  int unsigned g0;
  int unsigned hb0[2];
  int unsigned sched_hold[NumSched][2];
  int unsigned fetch_held;
  int unsigned p0;
  for (int s = 0; s < NumSched; s++) sched_hold[s] = '{0, 0};
  init_windows();
  foreach (limits[l]) begin
    for (int s = 0; s < NumSched; s++) begin
      starve_limit_next = limits[l];
      lim = (limits[l] == 0) ? 1 : 32'(limits[l]);
      bound = ((lim > 2) ? lim : 2) + 2;
      repeat (4) @(posedge clk);
      pair_wait_max = 0;
      pair_first_wait_max = 0;
      max_deny_ctrl = 0;
      max_free_deny_ctrl = 0;
      g0 = pair_grants;
      hb0 = pair_hold_bank;
      p0 = pair_fixed_pass;
      fetch_held = 0;
      for (int unsigned c = 0; c < n; c++) begin
        bit win_lo = (c % 4) < 2;  // cycles 4k and 4k + 1
        if (s == 0) begin
          if (dir_q[0].size() == 0) dir_q[0].push_back(mk_req(0, w0, 1'b0, 8'h0F, '0, AmoNone));
          if (dir_q[2].size() == 0) dir_q[2].push_back(mk_req(2, w1, 1'b0, 8'hF0, '0, AmoNone));
        end else begin
          // A new request in every cycle of the port's two cycles; the one not taken is
          // withdrawn (the page allows it: a refused request has no effect).
          bit [31:0] a0 = ($urandom_range(1) == 1) ? blk : w0;
          bit [31:0] a1 = ($urandom_range(1) == 1) ? blk + 32'd4 : w1;
          dir_q[0].delete();
          dir_q[2].delete();
          case (s)
            1: begin
              if (win_lo)
                dir_q[0].push_back(mk_req(
                                   0, a0, 1'b1, half_be(a0, 1'b1), {$urandom, $urandom}, AmoNone));
              else
                dir_q[2].push_back(mk_req(
                                   2, a1, 1'b1, half_be(a1, 1'b1), {$urandom, $urandom}, AmoNone));
            end
            2: begin
              if (win_lo)
                dir_q[2].push_back(mk_req(
                                   2, a0, 1'b1, half_be(a0, 1'b1), {$urandom, $urandom}, AmoNone));
              else
                dir_q[0].push_back(
                    mk_req(
                    0, a1, 1'b1, 8'hF0, {$urandom, $urandom}, idscp_amo_e'($urandom_range(9, 1))));
            end
            default: begin
              bit [31:0] a = win_lo ? a0 : a1;
              dir_q[0].push_back(mk_req(0, a, 1'b1, half_be(a, 1'b1), {$urandom, $urandom}, AmoNone
                                 ));
            end
          endcase
        end
        if (dir_q[1].size() != 0) fetch_held++;
        else dir_q[1].push_back(mk_req(1, hot_i[c%4], 1'b0, 8'hFF, '0, AmoNone));
        if (dir_q[3].size() == 0) begin
          if (s != 0 && $urandom_range(3) == 0) begin
            dir_q[3].push_back(mk_req(3, blk2, 1'b1, 8'hFF, {$urandom, $urandom}, AmoNone));
          end else begin
            dir_q[3].push_back(mk_req(3, blk, 1'b0, 8'hFF, '0, AmoNone));
          end
        end
        @(posedge clk);
      end
      dir_q[0].delete();
      dir_q[2].delete();
      drain();
      for (int b = 0; b < 2; b++) sched_hold[s][b] += pair_hold_bank[b] - hb0[b];
      void'(tb_check(
          fetch_held == 0,
          $sformatf(
              "starve_limit %0d %s: the ITCM fetch stream was held in %0d cycles",
              limits[l],
              sched_name[s],
              fetch_held)
      ));
      if (s == 0) begin
        void'(tb_check(
            pair_grants > g0 + 2,
            $sformatf(
                "starve_limit %0d reads: %0d block grants", limits[l], pair_grants - g0)
        ));
        void'(tb_check(
            pair_wait_max == lim,
            $sformatf(
                "starve_limit %0d reads: longest block wait %0d, expected %0d",
                limits[l],
                pair_wait_max,
                lim)
        ));
        void'(tb_check(
            max_free_deny_ctrl <= 1,
            $sformatf(
                "starve_limit %0d reads: ctrl_d lost %0d free cycles in a row",
                limits[l],
                max_free_deny_ctrl)
        ));
      end else begin
        // Each wait lasts at most bound cycles, so there is a grant in every bound + 1 cycles.
        void'(tb_check(
            pair_wait_max <= bound,
            $sformatf(
                "starve_limit %0d %s: longest block wait %0d, bound %0d",
                limits[l],
                sched_name[s],
                pair_wait_max,
                bound)
        ));
        void'(tb_check(
            pair_grants - g0 + 1 >= n / (bound + 1),
            $sformatf(
                "starve_limit %0d %s: %0d block grants in %0d cycles",
                limits[l],
                sched_name[s],
                pair_grants - g0,
                n)
        ));
        // Outside the pair order the block access beats no fixed request (the model checks
        // each such grant); make sure that case occurred as well.
        void'(tb_check(
            pair_fixed_pass > p0,
            $sformatf(
                "starve_limit %0d %s: no fixed grant while the block access waited",
                limits[l],
                sched_name[s])
        ));
        void'(tb_check(
            pair_hold_bank[0] + pair_hold_bank[1] > hb0[0] + hb0[1],
            $sformatf(
                "starve_limit %0d %s: the fixed groups were never held", limits[l], sched_name[s])
        ));
      end
      idscp_dv_report::info("tb_tcm", $sformatf(
                            {
                              "starve_limit %0d %s: longest block wait %0d (%0d under the pair ",
                              "order), %0d block grants, hold cycles %0d/%0d, %0d fixed ",
                              "grants while it waited, ctrl_d lost up to %0d free cycles ",
                              "(%0d in all)"
                            },
                            limits[l],
                            sched_name[s],
                            pair_wait_max,
                            pair_first_wait_max,
                            pair_grants - g0,
                            pair_hold_bank[0] - hb0[0],
                            pair_hold_bank[1] - hb0[1],
                            pair_fixed_pass - p0,
                            max_free_deny_ctrl,
                            max_deny_ctrl
                            ));
    end
  end
  for (int s = 1; s < NumSched; s++) begin
    for (int b = 0; b < 2; b++) begin
      void'(tb_check(
          sched_hold[s][b] > 0,
          $sformatf(
              "%s: the fixed group of DTCM bank %0d was never held", sched_name[s], b)
      ));
    end
  end
endtask
