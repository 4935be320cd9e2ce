// Test tcm_inject: error injection on each of the three arrays (inj_i index InjItcm, InjDtcm0,
// InjDtcm1). While an injection is armed, the next write into that array (here a control-core
// full-word write) stores its code word with bit_a, and bit_b for a double, inverted, and
// inj_done pulses once for that array only; the testbench then clears arm as the error
// management unit does. The next read reports what the model predicts from the flipped code
// word: a single error corrected (correctable event with its syndrome, written back, the read
// after it clean), a double error poisoned on both reads (an uncorrectable event each: nothing
// is written back). A bit index past the code
// word inverts nothing and still completes.
task automatic test_tcm_inject();
  init_windows();
  for (int k = 0; k < 3; k++) begin
    for (int v = 0; v < 3; v++) begin
      bit          [31:0] a;
      int unsigned        width = (k == 0) ? 72 : 39;
      int unsigned        ba;
      int unsigned        bb;
      bit          [ 7:0] full;
      int unsigned        seen0;
      int unsigned        done0                      [3];
      a = (k == 0) ? (itcm_lo + 32'h100 + 32'(v * 8)) :
          (priv_end + 32'h100 + 32'(v * 8) + ((k == 2) ? 32'h4 : 32'h0));
      full = (k == 0) ? 8'hFF : (a[2] ? 8'hF0 : 8'h0F);
      ba = $urandom_range(width - 1);
      bb = (ba + 1 + $urandom_range(width - 2)) % width;
      if (v == 2) ba = width + $urandom_range(127 - width);
      foreach (done0[j]) done0[j] = inj_done_cnt[j];
      seen0 = err_sb.seen;
      @(negedge clk);
      inj[k].bit_a = 7'(ba);
      inj[k].bit_b = 7'(bb);
      inj[k].double_err = (v == 1);
      inj[k].arm = 1'b1;
      repeat (3) @(posedge clk);
      dir_q[0].push_back(mk_req(0, a, 1'b1, full, {$urandom, $urandom}, AmoNone));
      drain();
      model.injected_write(a, v == 1, ba, bb);
      for (int j = 0; j < 3; j++) begin
        void'(tb_check(
            inj_done_cnt[j] == done0[j] + ((j == k) ? 1 : 0),
            $sformatf(
                "array %0d case %0d: inj_done of array %0d pulsed %0d times",
                k,
                v,
                j,
                inj_done_cnt[j] - done0[j])
        ));
      end
      void'(tb_check(!inj[k].arm, $sformatf("array %0d case %0d: injection not completed", k, v)));
      dir_q[0].push_back(mk_req(0, a, 1'b0, full, '0, AmoNone));
      drain();
      dir_q[0].push_back(mk_req(0, a, 1'b0, full, '0, AmoNone));
      drain();
      void'(tb_check(
          err_sb.seen == seen0 + ((v == 2) ? 0 : (v == 1) ? 2 : 1),
          $sformatf(
              "array %0d case %0d (bits %0d/%0d): %0d events, expected %0d",
              k,
              v,
              ba,
              bb,
              err_sb.seen - seen0,
              (v == 2) ? 0 : (v == 1) ? 2 : 1)
      ));
      if (v == 1) begin
        void'(tb_check(last_poison[0], $sformatf("array %0d: double injection not poisoned", k)));
        dir_q[0].push_back(mk_req(0, a, 1'b1, full, {$urandom, $urandom}, AmoNone));
        drain();
      end
    end
  end
endtask
