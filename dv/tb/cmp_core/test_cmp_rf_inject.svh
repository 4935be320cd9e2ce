// +test=cmp_rf_inject (included in tb_cmp_core), program cmp_rf_parity: register-file error
// injection through inj_i as the error management unit drives it (arm held until inj_done).
// Hart 0 is armed inside the program's loop with bit_a = 5: its next register write must
// store the word with data bit 5 inverted (read back through the register file's array),
// inj_done must
// pulse once, the cycle after that write, and the parity check must stop hart 0 with an
// ErrSrcRegfile event naming that register when it is next read (every register the loop
// writes is read before it is written again), while the other harts finish. Hart 1 is armed
// with bit_a = 40, past the 33-bit word: its write is stored unchanged, inj_done still pulses
// once, and the hart runs to its end with every commit checked by the model.

int unsigned inj_done_cnt[NumHarts];

task automatic test_rf_inject();
  int unsigned r;
  logic [32:0] word;
  logic [32:0] exp;
  // Inside the loop: 200 cycles after the program's write of x10.
  wait (x10_written);
  repeat (200) @(negedge clk);
  inj_drv[0] = '{arm: 1'b1, double_err: 1'b0, bit_a: 7'd5, bit_b: 7'd0};
  if (run_harts > 1) inj_drv[1] = '{arm: 1'b1, double_err: 1'b0, bit_a: 7'd40, bit_b: 7'd0};
  parity_injected = 1'b1;
  repeat (400) begin
    @(negedge clk);
    for (int h = 0; h < 2; h++) begin
      if ((h < run_harts) && inj_done[h]) begin
        inj_done_cnt[h]++;
        inj_drv[h].arm = 1'b0;
        r = last_wr_rd[h];
        if (last_wr_cycle[h] != cycle) begin
          sb.error($sformatf("hart %0d: inj_done without a register write in the cycle before", h));
        end
        exp = {^last_wr_val[h], last_wr_val[h]};
        if (h == 0) begin
          exp[5] = !exp[5];
          word = rf_word(0, r);
          rf_expect_reg = r;
        end else begin
          word = rf_word(1, r);
        end
        if (word !== exp) begin
          sb.error($sformatf("hart %0d: x%0d stored %09h, expected %09h", h, r, word, exp));
        end
        $display("tb_cmp_core: cycle %0d: hart %0d injection done on x%0d", cycle, h, r);
      end
    end
  end
  for (int h = 0; h < 2; h++) begin
    if ((h < run_harts) && (inj_done_cnt[h] != 1)) begin
      sb.error($sformatf("hart %0d: %0d injection-done pulses, expected 1", h, inj_done_cnt[h]));
    end
  end
  dbg_checks_done = 1'b1;
endtask
