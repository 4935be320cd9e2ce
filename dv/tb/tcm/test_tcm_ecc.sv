// Test tcm_ecc: directed ECC cases on the ITCM and on both DTCM banks, each error injected by
// flipping bits of the stored code word in the RAM model: a single error is corrected on read
// with a correctable event carrying the model's syndrome, and is seen again on the next read
// (no write-back on the read path); a partial write or AMO over a single error writes the
// merged word back clean; a double error gives poison and an uncorrectable event on reads,
// partial writes and AMOs, writes nothing, and stays until a full-word write.
task automatic test_tcm_ecc();
  bit [31:0] words[3];
  int unsigned seen0;
  words[0] = itcm_lo + 32'h40;
  words[1] = priv_end + 32'h40;  // bank 0
  words[2] = priv_end + 32'h44;  // bank 1
  init_windows();
  foreach (words[w]) begin
    bit [31:0] a = words[w];
    bit        itcm = (w == 0);
    bit [ 7:0] full = itcm ? 8'hFF : (a[2] ? 8'hF0 : 8'h0F);
    bit [ 7:0] part = itcm ? 8'h0C : (a[2] ? 8'h30 : 8'h03);
    int        wp = itcm ? 0 : 3;  // writer: ctrl_d for the ITCM, cmp_d for the DTCM
    for (int rep = 0; rep < 8; rep++) begin
      seen0 = err_sb.seen;
      // Single error: read twice, then a partial write (or AMO) cleans it.
      inject(a, 1);
      dir_q[0].push_back(mk_req(0, a, 1'b0, full, '0, AmoNone));
      drain();
      dir_q[2].push_back(mk_req(2, a, 1'b0, full, '0, AmoNone));
      drain();
      if (!itcm && rep[0])
        dir_q[3].push_back(mk_req(3, a, 1'b1, full, {$urandom, $urandom}, AmoAdd));
      else dir_q[wp].push_back(mk_req(wp, a, 1'b1, part, {$urandom, $urandom}, AmoNone));
      drain();
      dir_q[0].push_back(mk_req(0, a, 1'b0, full, '0, AmoNone));
      drain();
      void'(tb_check(
          err_sb.seen == seen0 + 3,
          $sformatf(
              "word %08h single error: %0d events, expected 3", a, err_sb.seen - seen0)
      ));
      void'(tb_check(!model.flips.exists(model.key_of(a)), "model still holds the error"));
      // Double error: read, partial write (or AMO), read, full write, read.
      seen0 = err_sb.seen;
      inject(a, 2);
      dir_q[0].push_back(mk_req(0, a, 1'b0, full, '0, AmoNone));
      drain();
      if (!itcm && rep[0])
        dir_q[3].push_back(mk_req(3, a, 1'b1, full, {$urandom, $urandom}, AmoSwap));
      else dir_q[wp].push_back(mk_req(wp, a, 1'b1, part, {$urandom, $urandom}, AmoNone));
      drain();
      dir_q[2].push_back(mk_req(2, a, 1'b0, full, '0, AmoNone));
      drain();
      dir_q[0].push_back(mk_req(0, a, 1'b1, full, {$urandom, $urandom}, AmoNone));
      drain();
      dir_q[0].push_back(mk_req(0, a, 1'b0, full, '0, AmoNone));
      drain();
      void'(tb_check(
          err_sb.seen == seen0 + 3,
          $sformatf(
              "word %08h double error: %0d events, expected 3", a, err_sb.seen - seen0)
      ));
    end
  end
endtask
