// fe_parity: predictor parity, from the front end page ("Error events"), with the
// deterministic set-up of fe_accuracy (hart 0 alone on the trained loop kernel). The model of
// tb_fe_parity_mon.sv checks every event and injection completion; this test plants the
// errors and checks their effect on the predictions:
//  1. BTB by hierarchy: with hart 0 asleep and idle, the parity bit of the BTB entry of the
//     call (a JAL that hit the BTB in every trained pass) is inverted, so that only the check
//     can tell the entry is bad; after the wake the entry is reported once and the first call
//     is mispredicted (no hit on a bad entry);
//  2. pattern table by hierarchy: the parity bit of the counter row read for a loop-closing
//     branch predicted taken with history g is inverted (its counters unchanged); the row is
//     reported once and the next instance of that branch with history g is predicted not
//     taken (a bad row predicts not taken, a repaired row holds weakly not-taken counters);
//  3. injection input, BTB: a random bit of the next BTB word written (0 to the word width);
//     the completion comes in the cycle after that write and the entry is reported once;
//  4. injection input, pattern table: a random bit of the next row written (64 to 72); the
//     row is reported once;
//  5. injection past the row, inside its range (bit 90): it completes and nothing is reported.
// The return stacks' parity has its own test (fe_ras_parity).
// Every popped instruction is checked against the program throughout (tb_fe_pipe.sv).
task automatic test_fe_parity();
  int unsigned        n;
  int unsigned        trip_n;
  int unsigned        train;
  int unsigned        b;
  int unsigned        idx;
  int unsigned        row;
  bit          [31:0] call_pc;
  bit          [31:0] br_pc;
  if (!$value$plusargs("pops=%d", n)) n = 3000;
  if (!$value$plusargs("trip=%d", trip_n)) trip_n = 5;
  if (!$value$plusargs("train=%d", train)) train = 30;
  bound_setup();
  for (int h = 0; h < NumHarts; h++) begin
    prog[h] = new();
    prog[h].gen_loop(32'h8000_0000 + 32'(h * 32'h1_0000), 6, trip_n);
  end
  bound_start(4'h1);
  while ((visits[0].exists(
      prog[0].back_pc
  ) ? visits[0][prog[0].back_pc] : 0) < train) begin
    @(posedge clk);
  end
  void'(tb_check(par_n_btb == 0 && par_n_row == 0, "parity events before any upset"));
  // 1. BTB entry of the call, by hierarchy.
  call_pc = prog[0].starts[1];
  idx     = tb_btb_index(call_pc, 0);
  b       = PBtbWordW - 1;
  fe_quiet(0);
  fe_flip_btb(idx, b);
  par_btb_bad[idx] = 1'b1;
  watch_pc[0]      = call_pc;
  watch_done[0]    = 1'b0;
  watch_armed[0]   = 1'b1;
  hart_sleep[0]    = 1'b0;
  for (int w = 0; w < 400 && !watch_done[0]; w++) @(posedge clk);
  void'(tb_check(watch_done[0], "the call was not resolved after the BTB upset"));
  void'(tb_check(
      watch_mispred[0],
      $sformatf(
          "the call was predicted from BTB entry %0d with bit %0d inverted", idx, b)
  ));
  run_pops(n);
  void'(tb_check(
      par_btb_events.exists(
          idx
      ) && par_btb_events[idx] == 1 && par_n_btb == 1,
      $sformatf(
          "BTB entry %0d (bit %0d): %0d events in all, expected one", idx, b, par_n_btb)
  ));
  idscp_dv_report::info("fe_parity", $sformatf(
                        "BTB entry %0d bit %0d: reported once, the call mispredicted", idx, b));
  // 2. Pattern-table row of the loop-closing branch, by hierarchy.
  br_pc = prog[0].exit_pc;
  par_seen_valid = 1'b0;
  par_seen_pc    = br_pc;
  while (!par_seen_valid) @(posedge clk);
  row = tb_row_index(br_pc, par_seen_ghr);
  b   = PRowBits - 1;
  fe_quiet(0);
  fe_flip_row(row, b);
  par_row_bad[row] = 1'b1;
  par_chk_pc       = br_pc;
  par_chk_ghr      = par_seen_ghr;
  par_chk_done     = 1'b0;
  par_chk_armed    = 1'b1;
  hart_sleep[0]    = 1'b0;
  for (int w = 0; w < 2000 && !par_chk_done; w++) @(posedge clk);
  void'(tb_check(
      par_chk_done,
      $sformatf(
          "no instance of the branch with history %03h after the row upset", par_chk_ghr)
  ));
  void'(tb_check(
      !par_chk_taken,
      $sformatf(
          "the branch was predicted taken from row %0h with bit %0d inverted", row, b)
  ));
  run_pops(n);
  void'(tb_check(
      par_row_events.exists(
          row
      ) && par_row_events[row] == 1 && par_n_row == 1 && par_row_bad.size() == 0,
      $sformatf(
          "row %0h (bit %0d): %0d events in all, expected one", row, b, par_n_row)
  ));
  idscp_dv_report::info("fe_parity", $sformatf(
                        "row %0h bit %0d: reported once, predicted not taken", row, b));
  // 3. and 4. The injection input: a BTB bit, then a row bit.
  for (int part = 0; part < 3; part++) begin
    int unsigned nb = par_n_btb;
    int unsigned nr = par_n_row;
    int unsigned ni = par_n_inj;
    b = (part == 0) ?
        $urandom_range(PBtbWordW - 1) : (part == 1) ? $urandom_range(64 + PRowBits - 1, 64) : 90;
    @(negedge clk);
    fe_inj = '{arm: 1'b1, double_err: 1'b0, bit_a: 7'(b), bit_b: 7'd0};
    for (int w = 0; w < 400 && par_n_inj == ni; w++) @(posedge clk);
    void'(tb_check(par_n_inj == ni + 1, $sformatf("injection of bit %0d not taken", b)));
    @(negedge clk);
    fe_inj = ErrInjNone;
    run_pops(n);
    if (part == 0) begin
      void'(tb_check(
          par_n_btb == nb + 1 && par_n_row == nr && par_btb_bad.size() == 0,
          $sformatf(
              "BTB injection of bit %0d into entry %0d: %0d events, expected one",
              b,
              par_inj_last_idx,
              par_n_btb - nb)
      ));
    end else if (part == 1) begin
      void'(tb_check(
          par_n_row == nr + 1 && par_n_btb == nb && par_row_bad.size() == 0,
          $sformatf(
              "row injection of bit %0d into row %0h: %0d events, expected one",
              b,
              par_inj_last_idx,
              par_n_row - nr)
      ));
    end else begin
      void'(tb_check(par_n_row == nr && par_n_btb == nb, "an injection past the row was reported"));
    end
    idscp_dv_report::info("fe_parity", $sformatf(
                          "injection of bit %0d into %s %0h: %0d BTB and %0d row events",
                          b,
                          par_inj_last_btb ? "BTB entry" : "row",
                          par_inj_last_idx,
                          par_n_btb - nb,
                          par_n_row - nr
                          ));
  end
endtask
