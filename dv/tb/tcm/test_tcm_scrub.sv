// Tests of the background scrubber (tcm_scrub, tcm_scrub_wait, tcm_scrub_collide).
//
// tcm_scrub: single errors and one double error injected into idle words of every bank; with
// the scrubber on and no other traffic, one sweep of every bank corrects each single error,
// logging it exactly once (ErrSrcScrub, correctable, word address, the model's syndrome,
// requester SrcScrub), and logs the double error as uncorrectable with the array's source
// without writing it. Read back afterwards: the corrected words are clean with their data, the
// double error is still there (poison).
// tcm_scrub_wait: cmp_d streams reads into DTCM bank 0 and ctrl_if into the ITCM in every cycle
// while the scrubber requests in every cycle (interval 1), with no injected error, so that the
// engine predicts every scrubber request and grant exactly. After ScrubMaxWait denied cycles a
// request is urgent; at the end of that urgent cycle, denied too, it is a candidate for the
// reservation, which it gets at once (no compute requester is a candidate: cmp_d is granted
// in every other cycle, cmp_if is idle) and holds for at most two cycles (the fixed group's
// owed turn, then its grant; no bank writes): a request is denied exactly ScrubMaxWait + 1
// cycles on the compute-only bank, between ScrubMaxWait + 1 and ScrubMaxWait + 2 on the ITCM,
// never on the idle bank, and the streams keep flowing.
// tcm_scrub_collide: a control-core store to a word accepted in the cycle after the scrubber
// read that word with a single error (the write-back would land one cycle later): full and
// partial stores, DTCM and ITCM. The store's data ends in the word with valid check bits (read
// back clean) and exactly one event is logged, the scrubber's.

// Scrubber read of word idx of bank b in its cycle 1 (the read was granted in the cycle before).
function automatic bit scrub_rd_hit(int b, int unsigned idx);
  case (b)
    0: return u_dut.u_itcm.rd_scrub_q && (32'(u_dut.u_itcm.rd_idx_q) == idx);
    1:
    return u_dut.gen_dtcm_bank[0].u_bank.rd_scrub_q &&
              (32'(u_dut.gen_dtcm_bank[0].u_bank.rd_idx_q) == idx);
    default:
    return u_dut.gen_dtcm_bank[1].u_bank.rd_scrub_q &&
                    (32'(u_dut.gen_dtcm_bank[1].u_bank.rd_idx_q) == idx);
  endcase
endfunction

// Word index of an address within its bank.
function automatic int unsigned bank_idx(bit [31:0] a);
  return (a & TcmRegionMask) >> 3;
endfunction

// A word of bank b (0 ITCM, 1 and 2 the DTCM banks) in the traffic windows, with no injected
// error yet.
function automatic bit [31:0] pick_bank_word(int b);
  bit [31:0] a;
  do begin
    if (b == 0) a = pick_itcm();
    else a = (pick_dtcm(1'b0) & ~32'h7) | ((b == 2) ? 32'h4 : 32'h0);
  end while (model.flips.exists(
      model.key_of(a)
  ));
  return a;
endfunction

task automatic expect_scrub(bit [31:0] a, int unsigned deadline_cycles, int unsigned repeats);
  bit              [7:0] syn;
  int                    st;
  idscp_err_expect       x;
  idscp_src_t            scrub_src;
  scrub_src.kind = SrcScrub;
  scrub_src.hart = '0;
  st = model.scrub_read(a, syn);
  for (int unsigned r = 0; r < ((st == 2) ? repeats : 1); r++) begin
    if (st == 1) begin
      x = err_sb.expect_event(ErrSrcScrub, SevCorrectable, 40'(a), deadline_cycles,
                              "scrubber correction");
    end else begin
      x = err_sb.expect_event(
          model.in_itcm(
              a
          ) ? ErrSrcItcm : ErrSrcDtcm,
          SevUncorrectable,
          40'(a),
          deadline_cycles,
          "scrubber uncorrectable"
      );
      x.optional = (r != 0);
    end
    x.addr_mask = model.in_itcm(a) ? ~40'h7 : ~40'h3;
    x.check_requester = 1'b1;
    x.requester = scrub_src;
    x.check_syndrome = 1'b1;
    x.syndrome = syn;
  end
endtask

task automatic test_tcm_scrub();
  int unsigned        ivl = 2;
  int unsigned        depth_i = Cfg.ItcmBytes / 8;
  int unsigned        depth_d = Cfg.DtcmBytes / 8;
  int unsigned        sweep = ((depth_i > depth_d) ? depth_i : depth_d) * ivl + 200;
  bit          [31:0] singles                                                       [$];
  bit          [31:0] doubles                                                       [$];
  int unsigned        scrub0;
  int unsigned        rep_i = sweep / (depth_i * ivl) + 1;
  int unsigned        rep_d = sweep / (depth_d * ivl) + 1;
  init_windows();
  for (int b = 0; b < 3; b++) begin
    for (int n = 0; n < 5; n++) begin
      bit [31:0] a = pick_bank_word(b);
      inject(a, (n == 4) ? 2 : 1);
      if (n == 4) doubles.push_back(a);
      else singles.push_back(a);
    end
  end
  foreach (singles[i]) expect_scrub(singles[i], sweep, 1);
  foreach (doubles[i]) expect_scrub(doubles[i], sweep, model.in_itcm(doubles[i]) ? rep_i : rep_d);
  scrub0 = scrub_events;
  scrub_interval_next = 16'(ivl);
  scrub_en_next = 1'b1;
  repeat (sweep) @(posedge clk);
  scrub_en_next = 1'b0;
  repeat (8) @(posedge clk);
  void'(tb_check(
      scrub_events == scrub0 + singles.size(),
      $sformatf(
          "%0d scrubber corrections logged, expected %0d", scrub_events - scrub0, singles.size())
  ));
  // The corrected words read back clean with their data; the double error is still there.
  foreach (singles[i]) begin
    bit [31:0] a = singles[i];
    dir_q[0].push_back(mk_req(
                       0, a, 1'b0, model.in_itcm(a) ? 8'hFF : (a[2] ? 8'hF0 : 8'h0F), '0, AmoNone));
  end
  foreach (doubles[i]) begin
    bit [31:0] a = doubles[i];
    dir_q[0].push_back(mk_req(
                       0, a, 1'b0, model.in_itcm(a) ? 8'hFF : (a[2] ? 8'hF0 : 8'h0F), '0, AmoNone));
    dir_q[0].push_back(
        mk_req(
        0, a, 1'b1, model.in_itcm(a) ? 8'hFF : (a[2] ? 8'hF0 : 8'h0F), {$urandom, $urandom}, AmoNone
        ));
  end
  drain();
  idscp_dv_report::info("tb_tcm", $sformatf(
                        "scrubber: %0d corrections, %0d uncorrectable words, sweep of %0d cycles",
                        scrub_events - scrub0,
                        doubles.size(),
                        sweep
                        ));
endtask

task automatic test_tcm_scrub_wait(input int unsigned cycles);
  int unsigned acc0 = grants[3];
  int unsigned acc1 = grants[1];
  init_windows();
  scrub_exact = 1'b1;
  scrub_interval_next = 16'd1;
  scrub_en_next = 1'b1;
  for (int b = 0; b < 3; b++) begin
    scrub_run[b] = 0;
    scrub_run_max[b] = 0;
    scrub_gnts[b] = 0;
  end
  acc0 = grants[3];
  acc1 = grants[1];
  for (int unsigned c = 0; c < cycles; c++) begin
    while (dir_q[3].size() < 4) begin
      bit [31:0] a = pick_dtcm(1'b1) & ~32'h7;
      dir_q[3].push_back(mk_req(3, a, 1'b0, 8'h0F, '0, AmoNone));
    end
    while (dir_q[1].size() < 4)
    dir_q[1].push_back(mk_req(1, pick_itcm(), 1'b0, 8'hFF, '0, AmoNone));
    @(posedge clk);
  end
  dir_q[1].delete();
  dir_q[3].delete();
  scrub_en_next = 1'b0;
  drain();
  scrub_exact = 1'b0;
  void'(tb_check(
      scrub_run_max[1] == model.ScrubMaxWait + 1,
      $sformatf(
          "DTCM bank 0 under compute streaming: scrubber denied up to %0d cycles, expected %0d",
          scrub_run_max[1],
          model.ScrubMaxWait + 1)
  ));
  void'(tb_check(
      scrub_run_max[0] <= model.ScrubMaxWait + 2 && scrub_run_max[0] >= model.ScrubMaxWait + 1,
      $sformatf(
          "ITCM under fetch streaming: scrubber denied up to %0d cycles, expected %0d or %0d",
          scrub_run_max[0],
          model.ScrubMaxWait + 1,
          model.ScrubMaxWait + 2)
  ));
  void'(tb_check(
      scrub_run_max[2] == 0,
      $sformatf(
          "idle DTCM bank 1: scrubber denied up to %0d cycles", scrub_run_max[2])
  ));
  for (int b = 0; b < 3; b++) begin
    void'(tb_check(
        scrub_gnts[b] * (model.ScrubMaxWait + 3) >= cycles - 50,
        $sformatf(
            "bank %0d: only %0d scrubber grants in %0d cycles", b, scrub_gnts[b], cycles)
    ));
  end
  void'(tb_check(
      (grants[3] - acc0) * 10 >= cycles * 8 && (grants[1] - acc1) * 10 >= cycles * 8,
      $sformatf(
          "streams slowed down: cmp_d %0d, ctrl_if %0d grants in %0d cycles",
          grants[3] - acc0,
          grants[1] - acc1,
          cycles)
  ));
  idscp_dv_report::info("tb_tcm", $sformatf(
                        "scrubber wait: longest denial %0d/%0d/%0d, grants %0d/%0d/%0d",
                        scrub_run_max[0],
                        scrub_run_max[1],
                        scrub_run_max[2],
                        scrub_gnts[0],
                        scrub_gnts[1],
                        scrub_gnts[2]
                        ));
endtask

task automatic test_tcm_scrub_collide();
  init_windows();
  scrub_relaxed = 1'b1;
  for (int v = 0; v < 4; v++) begin
    bit              [31:0] a = (v < 2) ? (priv_end + 32'h80) : (itcm_lo + 32'h80);
    int                     b = (v < 2) ? 1 : 0;
    bit              [ 7:0] be;
    int unsigned            seen0;
    int unsigned            scrub0;
    int unsigned            guard = 0;
    longint unsigned        c0;
    be = (v == 0) ? 8'h0F : (v == 1) ? 8'h02 : (v == 2) ? 8'hF0 : 8'hFF;
    inject(a, 1);
    seen0 = err_sb.seen;
    scrub0 = scrub_events;
    scrub_interval_next = 16'd1;
    scrub_en_next = 1'b1;
    do begin
      @(posedge clk);
      #1;
      guard++;
    end while (!scrub_rd_hit(
        b, bank_idx(a)
    ) && guard < 100000);
    void'(tb_check(guard < 100000, "the scrubber never read the injected word"));
    // Cycle 1 of the scrubber's read: the control-core store is accepted now, one cycle before
    // the write-back would land.
    c0 = cyc;
    expect_scrub(a, 8, 1);
    dir_q[0].push_back(mk_req(0, a, 1'b1, be, {$urandom, $urandom}, AmoNone));
    scrub_en_next = 1'b0;
    drain();
    void'(tb_check(
        last_acc_cyc[0] == c0,
        $sformatf(
            "variant %0d: store accepted in cycle %0d, expected %0d", v, last_acc_cyc[0], c0)
    ));
    dir_q[0].push_back(mk_req(0, a, 1'b0, model.in_itcm(a) ? 8'hFF : 8'h0F, '0, AmoNone));
    drain();
    void'(tb_check(
        err_sb.seen == seen0 + 1 && scrub_events == scrub0 + 1,
        $sformatf(
            "variant %0d: %0d events (%0d scrubber), expected exactly one",
            v,
            err_sb.seen - seen0,
            scrub_events - scrub0)
    ));
  end
  scrub_relaxed = 1'b0;
endtask
