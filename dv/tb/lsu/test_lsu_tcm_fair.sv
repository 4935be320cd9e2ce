// Directed test lsu_tcm_fair, written from the load-store unit page ("TCM turn") and the TCM
// subsystem page ("Arbitration"): every hart's DTCM access is granted within a bounded wait
// while the harts share the compute data port and the control core's data port takes most
// cycles of the bank. The control core requests DTCM bank 0 in three of every four cycles (word
// reads); every hart runs stores and loads of its own words in bank 0; the harts are issued in
// round-robin order (the pipeline's thread select), so the free cycles of the bank recur with
// the period of the harts' accesses. Expected (from those pages): the turn hart, re-presented
// every P cycles (the testbench's re-issue period, at most NumHarts + 3), is granted within
// (L + 2) P + R cycles of its first refusal, R = 4 + E in a DTCM bank (no write-back of a
// corrected error here: E = 0), and a waiting hart gets the turn after at most NumHarts - 1
// others; so every access completes within NumHarts ((L + 2) (NumHarts + 3) + 4) + 8 cycles of
// its first issue (8 for the issue and response cycles around the waits). Every hart must
// complete all its operations (values checked against lsu_model); the longest wait of each
// hart is printed.
task automatic test_lsu_tcm_fair();
  localparam int unsigned OpsPerHart = 96;
  localparam longint unsigned Limit = 20000;
  longint unsigned bound;
  longint unsigned c0;
  bit ctrl_run;
  int unsigned lim = (Cfg.StarveLimitReset < 1) ? 1 : Cfg.StarveLimitReset;
  bound = 64'(NumHarts) * (64'(lim + 2) * 64'(NumHarts + 3) + 64'd4) + 64'd8;
  issue_pct = 100;
  issue_rr = 1'b1;
  ctrl_run = 1'b1;
  fork
    begin : ctrl_d_load
      int unsigned k = 0;
      while (ctrl_run) begin
        @(negedge clk);
        k++;
        ctrl_d_req = '0;
        ctrl_d_req.addr = DtcmBase;  // bank 0, outside the harts' words
        ctrl_d_req.we = 1'b0;
        ctrl_d_req.be = 8'h0F;
        ctrl_d_req.amo = AmoNone;
        ctrl_d_req.src = '{kind: SrcCtrl, hart: '0};
        ctrl_d_valid = ((k % 4) != 0);
      end
      ctrl_d_valid = 1'b0;
    end
  join_none
  repeat (8) @(posedge clk);
  for (int h = 0; h < NumHarts; h++) acc_wait_max[h] = 0;
  for (int unsigned i = 0; i < OpsPerHart; i++) begin
    for (int h = 0; h < NumHarts; h++) begin
      // Bank 0 words (address bit 2 clear) of the DTCM's compute area, 16 per hart.
      bit [31:0] a = DtcmBase + Cfg.DtcmBytes / 4 + 32'(h * 128) + 32'((i / 2 % 16) * 8);
      if (i % 2 == 0) begin
        hart_op[h].push_back(mk(h, LsuStore, a, LsuSizeWord, $urandom));
      end else begin
        hart_op[h].push_back(mk(h, LsuLoad, a, LsuSizeWord, '0));
      end
    end
  end
  c0 = cyc;
  while (ops_left() != 0 && (cyc - c0) < Limit) @(posedge clk);
  ctrl_run = 1'b0;
  repeat (4) @(posedge clk);
  for (int h = 0; h < NumHarts; h++) begin
    idscp_dv_report::info("tb_lsu", $sformatf(
                          "hart %0d: %0d of %0d DTCM accesses left, longest wait %0d (bound %0d)",
                          h,
                          hart_op[h].size(),
                          OpsPerHart,
                          acc_wait_max[h],
                          bound
                          ));
    void'(tb_check(
        hart_op[h].size() == 0,
        $sformatf(
            "hart %0d: %0d DTCM accesses not completed in %0d cycles", h, hart_op[h].size(), Limit)
    ));
    void'(tb_check(
        acc_wait_max[h] <= bound,
        $sformatf(
            "hart %0d: a DTCM access waited %0d cycles, bound %0d", h, acc_wait_max[h], bound)
    ));
  end
  // Drop what starved so that the drain can finish (no issue meanwhile).
  issue_pct = 0;
  repeat (4) @(posedge clk);
  for (int h = 0; h < NumHarts; h++) begin
    hart_op[h].delete();
    rp_ops[h].delete();
  end
  issue_rr  = 1'b0;
  issue_pct = 100;
  drain_and_compare();
endtask
