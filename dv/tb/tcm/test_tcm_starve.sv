// Test tcm_starve, written from the TCM subsystem page ("Arbitration"), for starve_limit 0, 1,
// 4, 8 and 30 (a limit of 0 counts as 1); reads only, so no bank is ever busy. The model checks
// every grant and the engine the page's bounds in every cycle.
// Separate banks: ctrl_d and sub read DTCM bank 0 in every cycle while cmp_d reads the same
// bank, and ctrl_if reads the ITCM in every cycle while cmp_if does. Each compute port is the
// only compute requester of its bank: after L denied cycles it is a candidate, holds the
// reservation from the next cycle and is granted there (the turn its last grant owed was paid
// by the fixed grant right after it), so its longest run of denials is exactly L; starvation
// grants occur; ctrl_d and ctrl_if are never denied two cycles in a row.
// Shared ITCM: ctrl_if, cmp_d and cmp_if all read the ITCM in every cycle. Each compute port
// keeps its own count, so the holdings alternate: cmp_d, presented in every cycle, is denied at
// most (L + 2) + 8 cycles in a row (P = 1, R = 8 + 2 E with E = 0), cmp_if at most
// L + R' + 4 with R' = 2 P + 2 = 4 (cmp_d's holding; no scrubber); both win starvation grants;
// ctrl_if, the only fixed requester of the ITCM, is never denied two cycles in a row.
task automatic test_tcm_starve(input int unsigned cycles);
  bit          [7:0] limits    [5] = '{8'd0, 8'd1, 8'd4, 8'd8, 8'd30};
  int unsigned       lim;
  int unsigned       starve0;
  int unsigned       g0        [5];
  string             phase_name[2] = '{"separate banks", "shared ITCM"};
  init_windows();
  for (int phase = 0; phase < 2; phase++) begin
    foreach (limits[l]) begin
      starve_limit_next = limits[l];
      lim = (limits[l] == 0) ? 1 : 32'(limits[l]);
      repeat (2) @(posedge clk);
      max_deny_cmp = 0;
      for (int p = 0; p < 5; p++) max_deny_port[p] = 0;
      mon.max_deny_ctrl = 0;
      starve0 = mon.starve_grants;
      g0 = grants;
      for (int unsigned c = 0; c < cycles / 10; c++) begin
        for (int p = 0; p < 5; p++) begin
          if (dir_q[p].size() == 0) begin
            case (p)
              0, 2: dir_q[p].push_back(mk_req(p, hot_d[0], 1'b0, 8'h0F, '0, AmoNone));
              3: begin
                if (phase == 0) dir_q[p].push_back(mk_req(p, hot_d[2], 1'b0, 8'h0F, '0, AmoNone));
                else dir_q[p].push_back(mk_req(p, hot_i[1], 1'b0, 8'hFF, '0, AmoNone));
              end
              default: dir_q[p].push_back(mk_req(p, hot_i[p-1], 1'b0, 8'hFF, '0, AmoNone));
            endcase
          end
        end
        @(posedge clk);
      end
      if (phase == 0) begin
        void'(tb_check(
            max_deny_cmp == lim,
            $sformatf(
                "starve_limit %0d: a compute port denied up to %0d cycles in a row, expected %0d",
                limits[l],
                max_deny_cmp,
                lim)
        ));
      end else begin
        void'(tb_check(
            max_deny_port[3] <= lim + 10,
            $sformatf(
                "starve_limit %0d shared ITCM: cmp_d denied up to %0d cycles in a row, bound %0d",
                limits[l],
                max_deny_port[3],
                lim + 10)
        ));
        void'(tb_check(
            max_deny_port[4] <= lim + 8,
            $sformatf(
                "starve_limit %0d shared ITCM: cmp_if denied up to %0d cycles in a row, bound %0d",
                limits[l],
                max_deny_port[4],
                lim + 8)
        ));
        void'(tb_check(
            grants[3] > g0[3] + 2 && grants[4] > g0[4] + 2,
            $sformatf(
                "starve_limit %0d shared ITCM: cmp_d granted %0d times, cmp_if %0d times",
                limits[l],
                grants[3] - g0[3],
                grants[4] - g0[4])
        ));
      end
      void'(tb_check(
          mon.starve_grants > starve0, $sformatf("starve_limit %0d: no starvation grant", limits[l])
      ));
      void'(tb_check(
          mon.max_deny_ctrl <= 1 && max_deny_port[1] <= 1,
          $sformatf(
              "starve_limit %0d: ctrl_d denied %0d, ctrl_if %0d cycles in a row",
              limits[l],
              mon.max_deny_ctrl,
              max_deny_port[1])
      ));
      idscp_dv_report::info("tb_tcm", $sformatf(
                            {
                              "starve_limit %0d %s: longest denial cmp_d %0d, cmp_if %0d, ",
                              "ctrl_if %0d; %0d starvation grants; grants cmp_d %0d, cmp_if %0d"
                            },
                            limits[l],
                            phase_name[phase],
                            max_deny_port[3],
                            max_deny_port[4],
                            max_deny_port[1],
                            mon.starve_grants - starve0,
                            grants[3] - g0[3],
                            grants[4] - g0[4]
                            ));
      drain();
    end
  end
endtask
