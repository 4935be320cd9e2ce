// Register-file scrubber test of the compute-core testbench (included in tb_cmp_core).
//
// +test=cmp_rf_scrub (program cmp_rf_scrub, every hart running): upsets of registers that the
// program never reads, which only the background scrubber can find (the compute pipeline
// specification, "Register-file scrubber"). Expected from that page: one event per upset
// (ErrSrcRegfile, uncorrectable, address zero, syndrome {0, hart, register}, requester
// {SrcScrub, hart}) within ScrubBound cycles, no stop of the hart, no further event for the
// same upset, none after a write of the register until it is upset again.
// * Hart 0, 30 cycles after its a0 = 5: data bit 3 of s8 (x24) inverted in the array: one event
//   naming hart 0 x24 within the bound; hart 0 is not stopped (not halted, it retires on) and
//   no second event comes in three more sweeps. Then the second copy of the valid bit of s9
//   (x25) is inverted (the whole vector written once with that bit changed): one event naming
//   x25 within the bound, none more in three sweeps.
// * The program's write of s8 = 0x321 ends its upset: no event naming x24 in the 48 cycles after
//   it; then bit 17 of the rewritten s8 is inverted: one new event within the bound.
// * Hart 1 (when it runs): its register-file injection is armed with bit_a = 7 when it writes
//   a0 = 7, before a NOP sled, so its next write, t6 (x31) = 0x70F, must store bit 7 inverted
//   (read back from the array), inj_done pulses once; one event naming hart 1 x31 within the
//   bound of inj_done, hart 1 not stopped.
// At the end (scrub_verdict) each register has exactly its events (hart 0 x24 two, x25 one,
// hart 1 x31 one) and no other scrubber event came; every hart finished with tohost = 1, and no
// read's parity event came (the testbench fails on one without a parity test).

localparam int unsigned ScrubQuiet = 48;  // three sweeps
localparam longint unsigned ScrubWaitMax = 200_000;

`define SCRUB_RF(H) u_dut.u_pipeline.u_harts.gen_hart[H].u_regfile

// Waits for one more event naming hart h's register r than `prior`; it must come at most
// ScrubBound cycles after `start`, the cycle count of the upset's falling edge.
task automatic scrub_expect(int unsigned h, int unsigned r, int unsigned prior,
                            longint unsigned start);
  while ((scrub_count[h][r] == prior) && (cycle - start <= ScrubBound)) @(negedge clk);
  if (scrub_count[h][r] == prior) begin
    sb.error(
        $sformatf(
        "cycle %0d: no scrubber event for hart %0d x%0d within %0d cycles", cycle, h, r, ScrubBound
        ));
  end else if (scrub_last[h][r] - start > ScrubBound) begin
    sb.error($sformatf(
             "hart %0d x%0d: scrubber event %0d cycles after the upset, bound %0d",
             h,
             r,
             scrub_last[h][r] - start,
             ScrubBound
             ));
  end else begin
    $display("tb_cmp_core: hart %0d x%0d: scrubber event %0d cycles after the upset", h, r,
             scrub_last[h][r] - start);
  end
endtask

// The hart keeps running after a scrubber event: not halted, no read's stop, and it retires.
task automatic scrub_not_stopped(int unsigned h);
  int unsigned retired;
  retired = retired_cnt[h];
  repeat (ScrubQuiet) @(negedge clk);
  if (hart_status[h].halted || rf_stopped[h] || (!hart_done[h] && (retired_cnt[h] == retired)))
  begin
    sb.error($sformatf("cycle %0d: hart %0d stopped after a scrubber event", cycle, h));
  end
endtask

// No event naming hart h's register r for ScrubQuiet cycles.
task automatic scrub_quiet(int unsigned h, int unsigned r);
  int unsigned n;
  n = scrub_count[h][r];
  repeat (ScrubQuiet) @(negedge clk);
  if (scrub_count[h][r] != n) begin
    sb.error(
        $sformatf(
        "cycle %0d: hart %0d x%0d: %0d further scrubber events", cycle, h, r, scrub_count[h][r] - n
        ));
  end
endtask

task automatic scrub_hart0();
  logic            [32:0] v;
  logic            [15:0] vv;
  longint unsigned        start;
  wait (x10_written);
  repeat (30) @(negedge clk);
  // s8 (x24): word 12 of the even bank, data bit 3.
  v = `SCRUB_RF(0).u_even.mem_q[12];
  `SCRUB_RF(0).u_even.mem_q[12] = v ^ 33'h8;
  rf_mark_upset(0, 24);
  start = cycle;
  $display("tb_cmp_core: cycle %0d: hart 0 x24 bit 3 inverted (%09h)", cycle, v);
  scrub_expect(0, 24, 0, start);
  fork
    scrub_not_stopped(0);
    scrub_quiet(0, 24);
  join
  // s9 (x25): word 12 of the odd bank, second valid copy.
  vv = `SCRUB_RF(0).u_odd.valid2_q;
  `SCRUB_RF(0).u_odd.valid2_q = vv ^ 16'h1000;
  rf_mark_upset(0, 25);
  start = cycle;
  $display("tb_cmp_core: cycle %0d: hart 0 x25 second valid copy inverted (%04h)", cycle, vv);
  scrub_expect(0, 25, 0, start);
  fork
    scrub_not_stopped(0);
    scrub_quiet(0, 25);
  join
  // The program's write of s8 = 0x321 ends the upset.
  start = cycle;
  while (!((last_wr_rd[0] == 24) && (last_wr_val[0] == 32'h321)) &&
         (cycle - start < ScrubWaitMax)) begin
    @(negedge clk);
  end
  if (last_wr_rd[0] != 24) begin
    sb.error("hart 0: the program's write of s8 was not seen");
    return;
  end
  $display("tb_cmp_core: cycle %0d: hart 0 wrote x24 = 321", cycle);
  scrub_quiet(0, 24);
  v = `SCRUB_RF(0).u_even.mem_q[12];
  `SCRUB_RF(0).u_even.mem_q[12] = v ^ 33'h2_0000;
  rf_mark_upset(0, 24);
  start = cycle;
  $display("tb_cmp_core: cycle %0d: hart 0 x24 bit 17 inverted (%09h)", cycle, v);
  scrub_expect(0, 24, 1, start);
  scrub_quiet(0, 24);
endtask

task automatic scrub_hart1();
  logic            [32:0] word;
  logic            [32:0] exp;
  longint unsigned        start;
  if (run_harts < 2) return;
  start = cycle;
  while (!((last_wr_rd[1] == 10) && (last_wr_val[1] == 32'h7)) && (cycle - start < ScrubWaitMax))
  begin
    @(negedge clk);
  end
  inj_drv[1] = '{arm: 1'b1, double_err: 1'b0, bit_a: 7'd7, bit_b: 7'd0};
  $display("tb_cmp_core: cycle %0d: hart 1 injection armed (bit 7)", cycle);
  start = cycle;
  while (!inj_done[1] && (cycle - start < 1000)) @(negedge clk);
  if (!inj_done[1]) begin
    sb.error("hart 1: no inj_done after its NOP sled");
    return;
  end
  inj_drv[1].arm = 1'b0;
  start = cycle;
  exp = {^32'h70f, 32'h70f} ^ 33'h80;
  word = rf_word(1, 31);
  if ((last_wr_rd[1] != 31) || (last_wr_cycle[1] != cycle) || (word !== exp)) begin
    sb.error($sformatf(
             "hart 1: injected write x%0d (cycle %0d of %0d), x31 %09h, expected %09h",
             last_wr_rd[1],
             last_wr_cycle[1],
             cycle,
             word,
             exp
             ));
  end
  rf_mark_upset(1, 31);
  @(negedge clk);
  if (inj_done[1]) sb.error("hart 1: inj_done longer than one cycle");
  scrub_expect(1, 31, 0, start);
  fork
    scrub_not_stopped(1);
    scrub_quiet(1, 31);
  join
endtask

task automatic test_rf_scrub();
  fork
    scrub_hart0();
    scrub_hart1();
  join
  dbg_checks_done = 1'b1;
endtask

`undef SCRUB_RF

// The scrubber event counts at the end of a test.
function automatic string scrub_verdict(string test_kind);
  int unsigned exp_total;
  if (test_kind == "cmp_rf_fwd") begin
    $display("tb_cmp_core: %0d scrubber events naming hart 0 x10", scrub_count[0][10]);
  end
  if (test_kind != "cmp_rf_scrub") return "";
  if ((scrub_count[0][24] != 2) || (scrub_count[0][25] != 1)) begin
    return $sformatf(
        "scrubber events: hart 0 x24 %0d (expected 2), x25 %0d (expected 1)",
        scrub_count[0][24],
        scrub_count[0][25]
    );
  end
  exp_total = 3;
  if (run_harts > 1) begin
    if (scrub_count[1][31] != 1) begin
      return $sformatf("scrubber events: hart 1 x31 %0d (expected 1)", scrub_count[1][31]);
    end
    exp_total++;
  end
  if (scrub_events != exp_total) begin
    return $sformatf("%0d scrubber events, expected %0d", scrub_events, exp_total);
  end
  return "";
endfunction
