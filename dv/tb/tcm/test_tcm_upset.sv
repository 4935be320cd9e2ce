// Test tcm_upset: single upsets of the held state of DTCM bank 0 and the ITCM, deposited into
// the bank's registers at the cycle they hold an access, must never write wrong data with fresh
// check bits (specification: "Control and held state"). Cases: a bit of the second copy of the
// pending word (the word is written with its two highest check bits inverted: the next read is
// uncorrectable), a bit of the pending index (nothing written, the word keeps its old data), a
// bit of the held write code word of a partial write in cycle 1 (answered with poison, nothing
// written), and a bit of the held index of a read in cycle 1 (answered with poison). Each raises
// one uncorrectable event with syndrome 0xFF; the words read back as the model predicts.

task automatic upset_wait_pending(int b);
  int unsigned guard = 0;
  do begin
    @(posedge clk);
    #1;
    guard++;
  end while (!((b == 0) ? u_dut.u_itcm.wr_valid_q : u_dut.gen_dtcm_bank[0].u_bank.wr_valid_q) &&
             guard < 100);
  void'(tb_check(guard < 100, "no pending write to upset"));
endtask

task automatic upset_wait_rd(int b);
  int unsigned guard = 0;
  do begin
    @(posedge clk);
    #1;
    guard++;
  end while (!((b == 0) ? u_dut.u_itcm.rd_valid_q : u_dut.gen_dtcm_bank[0].u_bank.rd_valid_q) &&
             guard < 100);
  void'(tb_check(guard < 100, "no access in cycle 1 to upset"));
endtask

function automatic idscp_err_expect expect_held(bit [31:0] a, bit [39:0] mask, string what);
  idscp_err_expect x;
  x = err_sb.expect_event(model.in_itcm(a) ? ErrSrcItcm : ErrSrcDtcm, SevUncorrectable, 40'(a), 6,
                          what);
  x.addr_mask = mask;
  x.check_syndrome = 1'b1;
  x.syndrome = 8'hFF;
  return x;
endfunction

task automatic test_tcm_upset();
  bit          [31:0] ai = itcm_lo + 32'h180;
  bit          [31:0] ad = priv_end + 32'h180;  // DTCM bank 0
  bit          [31:0] old;
  bit          [63:0] old64;
  int unsigned        seen0;
  init_windows();
  // Pending word, second copy, on both kinds of bank.
  for (int b = 0; b < 2; b++) begin
    bit [31:0] a = (b == 0) ? ai : ad;
    seen0 = err_sb.seen;
    dir_q[0].push_back(mk_req(0, a, 1'b1, (b == 0) ? 8'h0F : 8'h01, {$urandom, $urandom}, AmoNone));
    upset_wait_pending(b);
    if (b == 0) u_dut.u_itcm.wr_data_b_q[9] = ~u_dut.u_itcm.wr_data_b_q[9];
    else
      u_dut.gen_dtcm_bank[0].u_bank.wr_data_b_q[9] = ~u_dut.gen_dtcm_bank[0].u_bank.wr_data_b_q[9];
    void'(expect_held(a, ~40'h7, "pending copy upset"));
    drain();
    model.held_bad_write(a);
    dir_q[0].push_back(mk_req(0, a, 1'b0, (b == 0) ? 8'hFF : 8'h0F, '0, AmoNone));
    drain();
    void'(tb_check(last_poison[0], $sformatf("bank %0d: pending copy upset not poisoned", b)));
    void'(tb_check(
        err_sb.seen == seen0 + 2,
        $sformatf(
            "bank %0d pending copy upset: %0d events, expected 2", b, err_sb.seen - seen0)
    ));
    dir_q[0].push_back(mk_req(0, a, 1'b1, (b == 0) ? 8'hFF : 8'h0F, {$urandom, $urandom}, AmoNone));
    drain();
  end
  // Pending index: nothing is written, the word keeps its old data.
  seen0 = err_sb.seen;
  old   = model.dtcm[(ad&TcmRegionMask)>>2];
  dir_q[0].push_back(mk_req(0, ad, 1'b1, 8'h02, {$urandom, $urandom}, AmoNone));
  upset_wait_pending(1);
  u_dut.gen_dtcm_bank[0].u_bank.wr_idx_q[0] = ~u_dut.gen_dtcm_bank[0].u_bank.wr_idx_q[0];
  void'(expect_held(ad ^ 32'h8, ~40'h3, "pending index upset"));
  drain();
  model.dtcm[(ad&TcmRegionMask)>>2] = old;
  dir_q[0].push_back(mk_req(0, ad, 1'b0, 8'h0F, '0, AmoNone));
  dir_q[0].push_back(mk_req(0, ad ^ 32'h8, 1'b0, 8'h0F, '0, AmoNone));
  drain();
  void'(tb_check(
      err_sb.seen == seen0 + 1,
      $sformatf(
          "pending index upset: %0d events, expected 1", err_sb.seen - seen0)
  ));
  // Held write code word of a partial write (cycle 1): poison, nothing written.
  for (int b = 0; b < 2; b++) begin
    bit [31:0] a = (b == 0) ? ai : ad;
    seen0 = err_sb.seen;
    if (b == 0) old64 = model.itcm[(a&TcmRegionMask)>>3];
    else old = model.dtcm[(a&TcmRegionMask)>>2];
    dir_q[0].push_back(mk_req(0, a, 1'b1, (b == 0) ? 8'hF0 : 8'h04, {$urandom, $urandom}, AmoNone));
    upset_wait_rd(b);
    if (b == 0) u_dut.u_itcm.rd_wcode_q[40] = ~u_dut.u_itcm.rd_wcode_q[40];
    else
      u_dut.gen_dtcm_bank[0].u_bank.rd_wcode_q[20] = ~u_dut.gen_dtcm_bank[0].u_bank.rd_wcode_q[20];
    exp_poison[0] = 1'b1;
    void'(expect_held(a, ~40'h7, "held write data upset"));
    drain();
    if (b == 0) model.itcm[(a&TcmRegionMask)>>3] = old64;
    else model.dtcm[(a&TcmRegionMask)>>2] = old;
    dir_q[0].push_back(mk_req(0, a, 1'b0, (b == 0) ? 8'hFF : 8'h0F, '0, AmoNone));
    drain();
    void'(tb_check(
        err_sb.seen == seen0 + 1,
        $sformatf(
            "bank %0d held write data upset: %0d events, expected 1", b, err_sb.seen - seen0)
    ));
  end
  // Held index of a read (cycle 1): poison.
  seen0 = err_sb.seen;
  dir_q[0].push_back(mk_req(0, ad, 1'b0, 8'h0F, '0, AmoNone));
  upset_wait_rd(1);
  u_dut.gen_dtcm_bank[0].u_bank.rd_idx_q[2] = ~u_dut.gen_dtcm_bank[0].u_bank.rd_idx_q[2];
  exp_poison[0] = 1'b1;
  void'(expect_held(ad ^ 32'h20, ~40'h3, "held index upset"));
  drain();
  void'(tb_check(last_poison[0], "held index upset: read not poisoned"));
  void'(tb_check(
      err_sb.seen == seen0 + 1,
      $sformatf(
          "held index upset: %0d events, expected 1", err_sb.seen - seen0)
  ));
endtask

// Test tcm_upset_collide: an upset of a pending write in the cycle in which the access behind it
// reports its own ECC result (specification: "ECC events"). On DTCM bank 0 and on the ITCM, a
// partial write of word A (a read-modify-write: its pending write in cycle 2) is followed in the
// next cycle by a read of word B of the same bank, which holds a single-bit error; the second
// copy of A's pending word is upset in that cycle 2. Both events must reach err_o: B's
// correctable one (checked by the engine with its syndrome) and A's uncorrectable held-state
// one, and A reads back uncorrectable, B clean.
task automatic test_tcm_upset_collide();
  bit [31:0] ai = itcm_lo + 32'h200;
  bit [31:0] ad = priv_end + 32'h200;  // DTCM bank 0
  int unsigned seen0;
  init_windows();
  for (int b = 0; b < 2; b++) begin
    bit [31:0] a = (b == 0) ? ai : ad;
    bit [31:0] w = a + 32'h40;  // word B, same bank (bank 0 of the DTCM: addr[2] = 0)
    seen0 = err_sb.seen;
    inject(w, 1);
    dir_q[0].push_back(mk_req(0, a, 1'b1, (b == 0) ? 8'h0F : 8'h01, {$urandom, $urandom}, AmoNone));
    dir_q[0].push_back(mk_req(0, w, 1'b0, (b == 0) ? 8'hFF : 8'h0F, '0, AmoNone));
    upset_wait_pending(b);
    // The read of B must be in its cycle 1 now, beside A's pending write.
    void'(tb_check(
        ((b == 0) ? u_dut.u_itcm.rd_valid_q : u_dut.gen_dtcm_bank[0].u_bank.rd_valid_q),
        $sformatf(
            "bank %0d: the read of B is not beside the pending write", b)
    ));
    if (b == 0) u_dut.u_itcm.wr_data_b_q[5] = ~u_dut.u_itcm.wr_data_b_q[5];
    else
      u_dut.gen_dtcm_bank[0].u_bank.wr_data_b_q[5] = ~u_dut.gen_dtcm_bank[0].u_bank.wr_data_b_q[5];
    void'(expect_held(a, ~40'h7, "pending copy upset beside a corrected read"));
    drain();
    void'(tb_check(
        err_sb.seen == seen0 + 2,
        $sformatf(
            "bank %0d pending upset beside a corrected read: %0d events, expected 2",
            b,
            err_sb.seen - seen0)
    ));
    model.held_bad_write(a);
    seen0 = err_sb.seen;
    dir_q[0].push_back(mk_req(0, a, 1'b0, (b == 0) ? 8'hFF : 8'h0F, '0, AmoNone));
    dir_q[0].push_back(mk_req(0, w, 1'b0, (b == 0) ? 8'hFF : 8'h0F, '0, AmoNone));
    drain();
    void'(tb_check(
        err_sb.seen == seen0 + 1,
        $sformatf(
            "bank %0d read back: %0d events, expected 1 (A uncorrectable, B clean)",
            b,
            err_sb.seen - seen0)
    ));
    dir_q[0].push_back(mk_req(0, a, 1'b1, (b == 0) ? 8'hFF : 8'h0F, {$urandom, $urandom}, AmoNone));
    drain();
  end
endtask
