// Directed test lsu_sb_perr_window, written from doc/units/lsu.rst ("Store buffer": a store lost
// to a store-buffer parity error). Hart 0 stores to a cached word while the store-buffer
// injection is armed, so the store's entry fails its parity check at issue and is dropped; the
// store had already written the cache. Hart 1 loads the word again and again meanwhile.
// Expected: one uncorrectable ErrSrcStoreBuf event, and no load answered in the cycle of that
// event or later returns the lost value: from the event on the word is the one memory holds
// (the value before the store). Loads answered before the event may return either value (the
// store was performed and then lost), so lsu_model does not check this word (its write-error
// range covers it) and this test checks it.
bit                     perrw_on = 1'b0;
bit              [31:0] perrw_addr;
bit              [31:0] perrw_lost;
bit              [31:0] perrw_old;
longint unsigned        perrw_cyc = 0;
longint unsigned        perrw_evt_cyc = 0;
int unsigned            perrw_late = 0;  // loads answered at or after the event
int unsigned            perrw_bad = 0;  // of those, loads that returned the lost value

always @(negedge clk) begin
  if (rst_n) begin
    perrw_cyc++;
    if (perrw_on && lsu_err[idscp_lsu_pkg::LsuErrStoreBuf].valid === 1'b1 &&
        perrw_evt_cyc == 0) begin
      perrw_evt_cyc = perrw_cyc;
    end
    if (perrw_on && lsu_rsp_valid === 1'b1 && !lsu_rsp.replay && !lsu_rsp.fault &&
        lsu_rsp.hart == HartIdW'(1) && perrw_evt_cyc != 0) begin
      perrw_late++;
      if (lsu_rsp.rdata == perrw_lost) perrw_bad++;
    end
  end
end

task automatic sb_perr_window_round(int unsigned k);
  idscp_err_expect x;
  string what;
  perrw_addr = 32'h800B_0FE4 + 32'(k * 32'h1000);
  what = $sformatf("store-buffer parity loss of %08h", perrw_addr);
  // Bring the line in, then let loads of hart 1 run while hart 0 stores.
  hart_op[1].push_back(mk(1, LsuLoad, perrw_addr, LsuSizeWord, '0));
  wait_hart_done(1);
  perrw_old = 32'(mem_agent.mem.read(64'(perrw_addr), 4));
  perrw_lost = ~perrw_old;
  model.wr_err_lo = perrw_addr;
  model.wr_err_hi = perrw_addr + 3;
  x = err_sb.expect_event(ErrSrcStoreBuf, SevUncorrectable, 40'({perrw_addr[31:3], 3'b000}), 600,
                          what);
  x.check_requester = 1'b1;
  x.requester = '{kind: SrcHart, hart: '0};
  perrw_evt_cyc = 0;
  perrw_late = 0;
  perrw_bad = 0;
  for (int i = 0; i < 400; i++) hart_op[1].push_back(mk(1, LsuLoad, perrw_addr, LsuSizeWord, '0));
  @(negedge clk);
  perrw_on = 1'b1;
  lsu_inj[idscp_lsu_pkg::LsuInjStoreBuf] = '{
      arm: 1'b1,
      double_err: 1'b0,
      bit_a: 7'($urandom_range(31)),
      bit_b: '0
  };
  hart_op[0].push_back(mk(0, LsuStore, perrw_addr, LsuSizeWord, perrw_lost));
  wait_hart_done(0);
  wait_hart_done(1);
  @(negedge clk);
  perrw_on = 1'b0;
  lsu_inj[idscp_lsu_pkg::LsuInjStoreBuf].arm = 1'b0;
  void'(tb_check(perrw_evt_cyc != 0, {what, ": no store-buffer parity event"}));
  void'(tb_check(perrw_late != 0, {what, ": no load answered after the event"}));
  void'(tb_check(
      perrw_bad == 0,
      $sformatf(
          "%s: %0d of %0d loads answered from the event on returned the lost value %08h",
          what,
          perrw_bad,
          perrw_late,
          perrw_lost)
  ));
  void'(tb_check(
      32'(mem_agent.mem.read(
          64'(perrw_addr), 4
      )) == perrw_old,
      $sformatf(
          "%s: memory holds %08h, expected the old %08h",
          what,
          32'(mem_agent.mem.read(
              64'(perrw_addr), 4
          )),
          perrw_old)
  ));
  while (dc_inv_busy === 1'b1) @(posedge clk);
  // The store is lost: the model holds the old word again.
  model.write(perrw_addr, perrw_old, 4);
endtask

task automatic test_lsu_sb_perr_window();
  mem_agent.cfg.read_latency = 6;
  mem_agent.cfg.write_latency = 6;
  issue_pct = 100;
  for (int unsigned k = 0; k < 12; k++) sb_perr_window_round(k);
  model.wr_err_lo = '1;
  model.wr_err_hi = '0;
  drain_and_compare();
endtask
