// Test tcm_pair_starve, written from the TCM subsystem page ("8-byte compute accesses",
// "Arbitration"): cmp_d presents a block access in every cycle (a read of a block that the
// fixed requesters write; 1 in 4 a write of another block) for starve_limit 0, 1, 4, 8 and 30.
// The engine checks each bank's grant against the model's two-bank rule and the reservation of
// each bank (so a fixed request is held exactly where the hold rules say), every response, the
// block access's bound L + 4 + E (no scrubber here), ctrl_d's bounds and a wait of at most
// two cycles under the pair order.
// Reads: ctrl_d reads bank 0 and sub bank 1 in every cycle (no bank busy): the longest wait is
// exactly L (L denied cycles make cmp_d a candidate in both banks, it then holds both and is
// granted) and ctrl_d loses at most one cycle in a row.
// Alternate busy cycles: read-modify-writes to one bank are presented in cycles 4k and 4k + 1
// only, to the other in 4k + 2 and 4k + 3 only (one not taken is withdrawn), so that without
// the holds each bank would be busy with its two pending writes while the other takes its two.
// Schedules: ctrl_d on bank 0, sub on bank 1; sub on bank 0, ctrl_d AMOs on bank 1; ctrl_d
// alone on both. While cmp_d holds a bank's reservation its fixed read-modify-writes are held
// (the read-modify-write hold must be seen in each run and in both banks of each schedule).
// Busy and reads: ctrl_d's read-modify-writes to bank 0 in cycles 4k and 4k + 1 (reads of
// bank 0 otherwise) and sub's reads of bank 1 in every cycle: for L of 2 or more, cmp_d comes
// to hold both banks while bank 0 is still busy with pending writes granted before, and bank
// 1's fixed group (a read, which the read-modify-write hold does not keep back) must be held
// back for the block access in some cycles.
// Bound of each wait: L + 4 denied cycles (L to become a candidate in both banks, at most two
// cycles of pending writes granted before the holds, one owed turn in each bank); a block
// grant in every L + 5 cycles. A control-core fetch stream to the ITCM is never held.
task automatic test_tcm_pair_starve(input int unsigned cycles);
  localparam int NumSched = 5;  // 0: reads; 1 to 3: the alternate-busy schedules; 4: busy, reads
  bit [7:0] limits[5] = '{8'd0, 8'd1, 8'd4, 8'd8, 8'd30};
  string sched_name[NumSched] = '{
      "reads",
      "ctrl_d bank 0, sub bank 1",
      "sub bank 0, ctrl_d AMOs bank 1",
      "ctrl_d alone",
      "ctrl_d busy bank 0, sub reads bank 1"
  };
  bit [31:0] w0 = priv_end + 32'h280;  // bank 0
  bit [31:0] w1 = priv_end + 32'h28C;  // bank 1
  bit [31:0] blk = priv_end + 32'h2C0;  // read by the block access, written by ports
  bit [31:0] blk2 = priv_end + 32'h2C8;  // written by the block access
  int unsigned n = cycles / (5 * NumSched);
  int unsigned lim;
  int unsigned bound;  // longest wait
  int unsigned g0;
  int unsigned hb0[2];
  int unsigned rh0[3];
  int unsigned sched_rmw_hold[NumSched][2];
  int unsigned fetch_held;
  int unsigned p0;
  for (int s = 0; s < NumSched; s++) sched_rmw_hold[s] = '{0, 0};
  init_windows();
  foreach (limits[l]) begin
    for (int s = 0; s < NumSched; s++) begin
      starve_limit_next = limits[l];
      lim = (limits[l] == 0) ? 1 : 32'(limits[l]);
      bound = lim + 4;
      repeat (4) @(posedge clk);
      mon.pair_wait_max = 0;
      mon.pair_first_wait_max = 0;
      mon.max_deny_ctrl = 0;
      mon.max_free_deny_ctrl = 0;
      g0 = mon.pair_grants;
      hb0 = pair_hold_bank;
      rh0 = rmw_hold_bank;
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
            3: begin
              bit [31:0] a = win_lo ? a0 : a1;
              dir_q[0].push_back(mk_req(0, a, 1'b1, half_be(a, 1'b1), {$urandom, $urandom}, AmoNone
                                 ));
            end
            default: begin
              if (win_lo)
                dir_q[0].push_back(mk_req(
                                   0, a0, 1'b1, half_be(a0, 1'b1), {$urandom, $urandom}, AmoNone));
              else dir_q[0].push_back(mk_req(0, w0, 1'b0, 8'h0F, '0, AmoNone));
              dir_q[2].push_back(mk_req(2, a1, 1'b0, 8'hF0, '0, AmoNone));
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
      for (int b = 0; b < 2; b++) sched_rmw_hold[s][b] += rmw_hold_bank[b+1] - rh0[b+1];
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
            mon.pair_grants > g0 + 2,
            $sformatf(
                "starve_limit %0d reads: %0d block grants", limits[l], mon.pair_grants - g0)
        ));
        void'(tb_check(
            mon.pair_wait_max == lim,
            $sformatf(
                "starve_limit %0d reads: longest block wait %0d, expected %0d",
                limits[l],
                mon.pair_wait_max,
                lim)
        ));
        void'(tb_check(
            mon.max_free_deny_ctrl <= 1,
            $sformatf(
                "starve_limit %0d reads: ctrl_d lost %0d free cycles in a row",
                limits[l],
                mon.max_free_deny_ctrl)
        ));
      end else begin
        // Each wait lasts at most bound cycles, so there is a grant in every bound + 1 cycles.
        void'(tb_check(
            mon.pair_wait_max <= bound,
            $sformatf(
                "starve_limit %0d %s: longest block wait %0d, bound %0d",
                limits[l],
                sched_name[s],
                mon.pair_wait_max,
                bound)
        ));
        void'(tb_check(
            mon.pair_grants - g0 + 1 >= n / (bound + 1),
            $sformatf(
                "starve_limit %0d %s: %0d block grants in %0d cycles",
                limits[l],
                sched_name[s],
                mon.pair_grants - g0,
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
        if (s < 4) begin
          void'(tb_check(
              rmw_hold_bank[1] + rmw_hold_bank[2] > rh0[1] + rh0[2],
              $sformatf(
                  "starve_limit %0d %s: no fixed read-modify-write was held",
                  limits[l],
                  sched_name[s])
          ));
        end else if (lim >= 2) begin
          void'(tb_check(
              pair_hold_bank[1] > hb0[1],
              $sformatf(
                  "starve_limit %0d %s: the fixed group of DTCM bank 1 was never held",
                  limits[l],
                  sched_name[s])
          ));
        end
      end
      idscp_dv_report::info("tb_tcm", $sformatf(
                            {
                              "starve_limit %0d %s: longest block wait %0d (%0d under the pair ",
                              "order), %0d block grants, pair hold cycles %0d/%0d, ",
                              "read-modify-write hold cycles %0d/%0d, %0d fixed grants while ",
                              "it waited, ctrl_d lost up to %0d free cycles (%0d in all)"
                            },
                            limits[l],
                            sched_name[s],
                            mon.pair_wait_max,
                            mon.pair_first_wait_max,
                            mon.pair_grants - g0,
                            pair_hold_bank[0] - hb0[0],
                            pair_hold_bank[1] - hb0[1],
                            rmw_hold_bank[1] - rh0[1],
                            rmw_hold_bank[2] - rh0[2],
                            pair_fixed_pass - p0,
                            mon.max_free_deny_ctrl,
                            mon.max_deny_ctrl
                            ));
    end
  end
  for (int s = 1; s < 4; s++) begin
    for (int b = 0; b < 2; b++) begin
      void'(tb_check(
          sched_rmw_hold[s][b] > 0,
          $sformatf(
              "%s: no read-modify-write of DTCM bank %0d was ever held", sched_name[s], b)
      ));
    end
  end
endtask
