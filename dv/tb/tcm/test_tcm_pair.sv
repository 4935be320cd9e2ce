// Tests of the compute 8-byte block access, written from doc/units/tcm.rst ("8-byte compute
// accesses", "Banks", "Address decode and access rules"). cmp_d requests with all eight byte
// enables and no AMO use word addr[31:3] of both DTCM banks in one cycle; the engine checks every
// grant against the model's two-bank rule, every response (both words, poison of either word)
// and every ECC event of each bank, and the block access's wait bound.
//
// tcm_pair: block writes and reads of public blocks (also with addr[2] set), read back by
// single-word reads of ctrl_d and sub; single-word writes of ctrl_d and sub into the block read
// back by block reads; a block access into the private window (firewall) and one with partial
// strobes in both halves (an error); a block access, a ctrl_d access to the other bank's word
// and an ITCM access presented together.
// tcm_pair_torn: ctrl_d writes word 0 and then word 1 of one block with the same counter value
// k in a loop, with random gaps (so memory only ever holds (k, k) or (k, k - 1)), while cmp_d
// reads the block in every cycle and sub writes other words of both banks, starve_limit 1 to 5:
// every block read must be one of those two states (no torn pair), besides matching the model,
// and some reads must fall between the two word writes.
// tcm_pair_ecc: single and double errors in either word and in both, each read by a block
// access: corrected data and one correctable event per corrected word (on its bank), poison and
// an uncorrectable event for a double error in either word, the singles written back (the next
// block read is clean), the doubles kept until a block write.
task automatic test_tcm_pair();
  bit [31:0] blk[4];
  int unsigned g0 = mon.pair_grants;
  for (int i = 0; i < 4; i++) blk[i] = priv_end + 32'h100 + 32'(i * 8);
  init_windows();
  // Block writes, read back by block reads and by single-word reads of both words.
  for (int i = 0; i < 4; i++) begin
    dir_q[3].push_back(mk_req(3, blk[i], 1'b1, 8'hFF, {$urandom, $urandom}, AmoNone));
  end
  for (int i = 0; i < 4; i++) begin
    dir_q[3].push_back(mk_req(3, blk[i] + 32'(4 * (i % 2)), 1'b0, 8'hFF, '0, AmoNone));
  end
  drain();
  for (int i = 0; i < 4; i++) begin
    dir_q[0].push_back(mk_req(0, blk[i], 1'b0, 8'h0F, '0, AmoNone));
    dir_q[2].push_back(mk_req(2, blk[i] + 4, 1'b0, 8'hF0, '0, AmoNone));
  end
  drain();
  // Single-word writes of ctrl_d and sub (full and partial) into the blocks, then block reads.
  for (int i = 0; i < 4; i++) begin
    dir_q[0].push_back(
        mk_req(0, blk[i] + 4, 1'b1, (i % 2 == 1) ? 8'h30 : 8'hF0, {$urandom, $urandom}, AmoNone));
    dir_q[2].push_back(
        mk_req(2, blk[i], 1'b1, (i % 2 == 1) ? 8'h01 : 8'h0F, {$urandom, $urandom}, AmoNone));
  end
  drain();
  for (int i = 0; i < 4; i++) dir_q[3].push_back(mk_req(3, blk[i], 1'b0, 8'hFF, '0, AmoNone));
  drain();
  // Errors: a block access inside the private window (firewall), strobes in both halves that
  // are not all eight, and a block write from ctrl_d (it keeps 32-bit DTCM accesses).
  dir_q[3].push_back(mk_req(3, pick_priv() & ~32'h7, 1'b0, 8'hFF, '0, AmoNone));
  dir_q[3].push_back(mk_req(3, pick_priv() & ~32'h7, 1'b1, 8'hFF, {$urandom, $urandom}, AmoNone));
  dir_q[3].push_back(mk_req(3, blk[0], 1'b1, 8'h7F, {$urandom, $urandom}, AmoNone));
  dir_q[0].push_back(mk_req(0, blk[1], 1'b1, 8'hFF, {$urandom, $urandom}, AmoNone));
  drain();
  void'(tb_check(last_err[3], "block write with strobes 7F not answered with err"));
  void'(tb_check(last_err[0], "ctrl_d 8-byte DTCM write not answered with err"));
  // A block access, a ctrl_d read of the other bank's word and an ITCM read together, then a
  // ctrl_d write of a word of the block together with a block read: the grants follow the model.
  for (int i = 0; i < 8; i++) begin
    dir_q[3].push_back(mk_req(3, blk[i%4], i[0], 8'hFF, {$urandom, $urandom}, AmoNone));
    dir_q[0].push_back(mk_req(
                       0,
                       blk[(i+1)%4] + 32'(4 * (i % 2)),
                       i[1],
                       (i % 2 == 1) ? 8'hF0 : 8'h0F,
                       {
                         $urandom, $urandom
                       },
                       AmoNone
                       ));
    dir_q[1].push_back(mk_req(1, itcm_lo + 32'(8 * i), 1'b0, 8'hFF, '0, AmoNone));
    drain();
  end
  void'(tb_check(
      mon.pair_grants >= g0 + 20, $sformatf("only %0d block grants", mon.pair_grants - g0)
  ));
  idscp_dv_report::info("tb_tcm", $sformatf("tcm_pair: %0d block grants", mon.pair_grants - g0));
endtask

task automatic test_tcm_pair_torn(input int unsigned cycles);
  bit          [31:0] blk = priv_end + 32'h200;
  int unsigned        reads = 0;
  int unsigned        mixed = 0;  // block reads that saw word 0 ahead of word 1
  bit          [31:0] k = 32'd1;
  bit                 hi_due = 1'b0;  // word 1 of pair k is the next write
  init_windows();
  dir_q[0].push_back(mk_req(0, blk, 1'b1, 8'h0F, '0, AmoNone));
  dir_q[0].push_back(mk_req(0, blk + 4, 1'b1, 8'hF0, '0, AmoNone));
  drain();
  for (int unsigned c = 0; c < cycles; c++) begin
    // ctrl_d: word 0 then word 1 of the block, each with k, full words only (two partial writes
    // of one word would add states); a random gap of 0 to 2 cycles after each word and a
    // starve_limit changed every 500 cycles keep the block reads from locking to one phase of
    // the writes.
    if (c % 500 == 0) starve_limit_next = 8'($urandom_range(5, 1));
    if (dir_q[0].size() == 0 && $urandom_range(2) == 0) begin
      if (!hi_due) begin
        dir_q[0].push_back(mk_req(0, blk, 1'b1, 8'h0F, {32'h0, k}, AmoNone));
      end else begin
        dir_q[0].push_back(mk_req(0, blk + 4, 1'b1, 8'hF0, {k, 32'h0}, AmoNone));
        k++;
      end
      hi_due = !hi_due;
    end
    if (dir_q[3].size() == 0) dir_q[3].push_back(mk_req(3, blk, 1'b0, 8'hFF, '0, AmoNone));
    if (dir_q[2].size() == 0 && $urandom_range(1) == 1) begin
      bit [31:0] a = priv_end + 32'h300 + 32'($urandom_range(7) * 4);
      dir_q[2].push_back(mk_req(2, a, 1'b1, a[2] ? 8'hF0 : 8'h0F, {$urandom, $urandom}, AmoNone));
    end
    @(posedge clk);
    #2;
    if (rsp_valid[3] === 1'b1 && rsp[3].err === 1'b0) begin
      bit [31:0] lo = rsp[3].rdata[31:0];
      bit [31:0] hi = rsp[3].rdata[63:32];
      reads++;
      if (lo == hi + 1) mixed++;
      void'(tb_check(
          lo == hi || lo == hi + 1,
          $sformatf(
              "cycle %0d: block read (%08h, %08h) is no state of the two writes", cyc, lo, hi)
      ));
    end
  end
  drain();
  void'(tb_check(reads > cycles / 16, $sformatf("only %0d block reads", reads)));
  void'(tb_check(mixed > 0, "no block read between the two word writes"));
  idscp_dv_report::info("tb_tcm", $sformatf(
                        {
                          "tcm_pair_torn: %0d block reads, %0d between the two word writes, ",
                          "%0d pairs written"
                        },
                        reads,
                        mixed,
                        k - 1
                        ));
endtask

task automatic test_tcm_pair_ecc();
  // Cases: bits flipped in word 0 and in word 1.
  int unsigned n0[7] = '{1, 0, 1, 2, 0, 2, 1};
  int unsigned n1[7] = '{0, 1, 1, 0, 2, 1, 2};
  init_windows();
  foreach (n0[c]) begin
    bit          [31:0] blk = priv_end + 32'h180 + 32'(c * 8);
    int unsigned        seen = err_sb.seen;
    int unsigned        exp_ev = ((n0[c] != 0) ? 1 : 0) + ((n1[c] != 0) ? 1 : 0);
    bit                 dbl = (n0[c] == 2) || (n1[c] == 2);
    if (n0[c] != 0) inject(blk, n0[c]);
    if (n1[c] != 0) inject(blk + 4, n1[c]);
    dir_q[3].push_back(mk_req(3, blk, 1'b0, 8'hFF, '0, AmoNone));
    drain();
    void'(tb_check(
        err_sb.seen == seen + exp_ev,
        $sformatf(
            "case %0d: %0d events for the block read, expected %0d", c, err_sb.seen - seen, exp_ev)
    ));
    void'(tb_check(last_poison[3] == dbl, $sformatf("case %0d: poison %0b", c, last_poison[3])));
    // Second read: the corrected words were written back; a double error stays.
    seen   = err_sb.seen;
    exp_ev = ((n0[c] == 2) ? 1 : 0) + ((n1[c] == 2) ? 1 : 0);
    dir_q[3].push_back(mk_req(3, blk, 1'b0, 8'hFF, '0, AmoNone));
    drain();
    void'(tb_check(
        err_sb.seen == seen + exp_ev,
        $sformatf(
            "case %0d: %0d events for the second block read, expected %0d",
            c,
            err_sb.seen - seen,
            exp_ev)
    ));
    // A block write makes both words clean; the read after it raises nothing.
    seen = err_sb.seen;
    dir_q[3].push_back(mk_req(3, blk, 1'b1, 8'hFF, {$urandom, $urandom}, AmoNone));
    dir_q[3].push_back(mk_req(3, blk, 1'b0, 8'hFF, '0, AmoNone));
    drain();
    void'(tb_check(err_sb.seen == seen, $sformatf("case %0d: event after the block write", c)));
    void'(tb_check(!last_poison[3], $sformatf("case %0d: poison after the block write", c)));
  end
  // A corrected word of a block read whose write-back is followed at once by a ctrl_d write
  // of that word: the write's data stays, one event.
  begin
    bit          [31:0] blk = priv_end + 32'h1C0;
    int unsigned        seen = err_sb.seen;
    inject(blk + 4, 1);
    dir_q[3].push_back(mk_req(3, blk, 1'b0, 8'hFF, '0, AmoNone));
    drain();
    void'(tb_check(err_sb.seen == seen + 1, "write-back case: one event expected"));
    inject(blk, 1);
    fork
      dir_q[3].push_back(mk_req(3, blk, 1'b0, 8'hFF, '0, AmoNone));
      begin
        @(posedge clk);
        dir_q[0].push_back(mk_req(0, blk, 1'b1, 8'h0F, {$urandom, $urandom}, AmoNone));
      end
    join
    drain();
    dir_q[3].push_back(mk_req(3, blk, 1'b0, 8'hFF, '0, AmoNone));
    drain();
  end
endtask
