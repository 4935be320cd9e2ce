// Directed test lsu_ecc_store, written from doc/units/lsu.rst ("Data cache": a store hit merges
// into the corrected word; a store whose word has an ECC error goes to the store buffer and
// invalidates the line; loads take the youngest data from the write pipeline; "Error injection").
// A single-bit error is injected into a cached data word through the LsuInjData input, either
// into word 0 of a refill (pattern 0) or into the word written by a store hit (pattern 1). Then a
// store of every size and offset goes to the word, and the word is loaded back with 0 to 3
// other requests (DTCM loads) between the store and the load, in both the word and the
// byte or halfword just stored. Only hart 0 issues, every cycle. Every load is checked against
// lsu_model; one correctable ErrSrcDcacheData event per injected upset; memory at the end.
task automatic test_lsu_ecc_store();
  lsu_req_t           ops   [$];
  bit          [31:0] line;
  bit          [31:0] other;
  bit          [31:0] a;
  bit          [31:0] wa;
  lsu_size_e          sz;
  int unsigned        n = 0;
  issue_pct                   = 100;
  mem_agent.cfg.read_latency  = 6;
  mem_agent.cfg.write_latency = 6;
  for (int pat = 0; pat < 2; pat++) begin
    for (int gap = 0; gap < 4; gap++) begin
      for (int s = 0; s < 7; s++) begin
        // s: 0 word, 1-2 halves, 3-6 bytes; the target word is word 0 (pattern 0) or a random
        // word of the line (pattern 1). Lines on the last line of a page: no prefetch.
        line  = 32'h8009_0FE0 + 32'(n * 32'h1000);
        other = DtcmBase + Cfg.DtcmBytes / 4 + 32'h80;
        n++;
        wa = (pat == 0) ? line : line + 32'(4 * $urandom_range(7));
        sz = (s == 0) ? LsuSizeWord : (s < 3) ? LsuSizeHalf : LsuSizeByte;
        a  = (s == 0) ? wa : (s < 3) ? wa + 32'(2 * (s - 1)) : wa + 32'(s - 3);
        // Pattern 1: bring the target line in.
        if (pat == 1) begin
          hart_op[0].push_back(mk(0, LsuLoad, wa, LsuSizeWord, '0));
          wait_hart_done(0);
        end
        void'(err_sb.expect_event(
            ErrSrcDcacheData,
            SevCorrectable,
            40'(wa),
            800,
            $sformatf(
                "ecc store pattern %0d gap %0d size %0d", pat, gap, s)
        ));
        ops.delete();
        if (pat == 0) begin
          // The refill's word 0 is written with the flipped bit.
          ops.push_back(mk(0, LsuLoad, line + 4, LsuSizeWord, '0));
        end else begin
          // The store hit's word is written with the flipped bit; the fence lets it reach the
          // RAM before the next access of the word.
          ops.push_back(mk(0, LsuStore, wa, LsuSizeWord, $urandom));
          ops.push_back(mk(0, LsuFence, '0, LsuSizeWord, '0));
        end
        ops.push_back(mk(0, LsuLoad, other + 4, LsuSizeWord, '0));
        // The store to the word with the corrected error, then the load back.
        ops.push_back(mk(0, LsuStore, a, sz, $urandom));
        for (int g = 0; g < gap; g++) ops.push_back(mk(0, LsuLoad, other, LsuSizeWord, '0));
        ops.push_back(mk(0, LsuLoad, wa, LsuSizeWord, '0));
        ops.push_back(mk(0, LsuLoad, a, sz, '0));
        ops.push_back(mk(0, LsuLoad, wa, LsuSizeWord, '0));
        inj_run(1, 1'b0, $urandom_range(38), 0, ops, $sformatf(
                "ecc store pattern %0d gap %0d size %0d", pat, gap, s));
      end
    end
  end
  ecc_store_random(300);
  drain_and_compare();
endtask

// Random phase: every hart stores bytes, halves and words to and loads from four words of two
// lines while single-bit injections are armed again and again (into refills and store hits);
// how many upsets are found depends on the order, so data events are allowed, and every load is
// checked against lsu_model.
task automatic ecc_store_random(int unsigned rounds);
  bit [31:0] words[4];
  words[0] = 32'h800C_0FE0;
  words[1] = 32'h800C_0FE4;
  words[2] = 32'h800C_0FFC;
  words[3] = 32'h800D_0FE0;
  err_sb.allow(ErrSrcDcacheData);
  for (int unsigned r = 0; r < rounds; r++) begin
    @(negedge clk);
    if (!lsu_inj[1].arm) begin
      lsu_inj[1] = '{arm: 1'b1, double_err: 1'b0, bit_a: 7'($urandom_range(38)), bit_b: '0};
    end
    for (int h = 0; h < NumHarts; h++) begin
      for (int k = 0; k < 3; k++) begin
        bit [31:0] w = words[$urandom_range(3)];
        int unsigned sz = $urandom_range(2);
        bit [31:0] a = (sz == 0) ? w + 32'($urandom_range(
            3
        )) : (sz == 1) ? w + 32'(2 * $urandom_range(
            1
        )) : w;
        lsu_size_e s = (sz == 0) ? LsuSizeByte : (sz == 1) ? LsuSizeHalf : LsuSizeWord;
        hart_op[h].push_back(mk(h, ($urandom_range(1) == 0) ? LsuStore : LsuLoad, a, s, $urandom));
      end
    end
    while (ops_left() != 0) @(posedge clk);
  end
  lsu_inj[1].arm = 1'b0;
endtask
