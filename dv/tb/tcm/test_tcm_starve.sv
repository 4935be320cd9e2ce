// Test tcm_starve: ctrl_d and sub read DTCM bank 0 in every cycle while cmp_d reads the same
// bank, and ctrl_if reads the ITCM in every cycle while cmp_if does; for starve_limit 0, 1, 4,
// 8 and 30 the model checks every grant (a limit of 0 counts as 1, and the fixed group takes
// its owed turn after each starvation grant), and under this permanent contention (reads only:
// the banks are never busy) the longest run of denials of a compute port must be exactly the
// limit L, starvation grants must occur, and ctrl_d must never be denied two cycles in a row.
// The engine checks the page's bounds in every cycle as well.
task automatic test_tcm_starve(input int unsigned cycles);
  bit          [7:0] limits  [5] = '{8'd0, 8'd1, 8'd4, 8'd8, 8'd30};
  int unsigned       lim;
  int unsigned       starve0;
  init_windows();
  foreach (limits[l]) begin
    starve_limit_next = limits[l];
    lim = (limits[l] == 0) ? 1 : 32'(limits[l]);
    max_deny_cmp = 0;
    max_deny_ctrl = 0;
    starve0 = starve_grants;
    for (int unsigned c = 0; c < cycles / 5; c++) begin
      for (int p = 0; p < 5; p++) begin
        if (dir_q[p].size() == 0) begin
          case (p)
            0, 2: dir_q[p].push_back(mk_req(p, hot_d[0], 1'b0, 8'h0F, '0, AmoNone));
            3: dir_q[p].push_back(mk_req(p, hot_d[2], 1'b0, 8'h0F, '0, AmoNone));
            default: dir_q[p].push_back(mk_req(p, hot_i[p-1], 1'b0, 8'hFF, '0, AmoNone));
          endcase
        end
      end
      @(posedge clk);
    end
    void'(tb_check(
        max_deny_cmp == lim,
        $sformatf(
            "starve_limit %0d: a compute port was denied up to %0d cycles in a row, expected %0d",
            limits[l],
            max_deny_cmp,
            lim)
    ));
    void'(tb_check(
        starve_grants > starve0, $sformatf("starve_limit %0d: no starvation grant", limits[l])
    ));
    void'(tb_check(
        max_deny_ctrl <= 1,
        $sformatf(
            "starve_limit %0d: ctrl_d denied %0d cycles in a row", limits[l], max_deny_ctrl)
    ));
    idscp_dv_report::info("tb_tcm", $sformatf(
                          "starve_limit %0d: longest compute denial %0d, %0d starvation grants",
                          limits[l],
                          max_deny_cmp,
                          starve_grants - starve0
                          ));
    drain();
  end
endtask
