// Directed test lsu_inject, written from the error management unit page ("Error injection") and
// doc/units/lsu.rst ("Data cache", "Store buffer"). Each armed injection inverts bit_a (and bit_b
// with double_err) of the next word written into its array; the testbench clears arm at the
// done pulse as the injection register does, and checks one done pulse per arm. Expected:
//   tag      a bit of {parity, valid, tag} of the next refilled line: the load that refilled it
//            finds a tag parity error (one correctable ErrSrcDcacheTag event), refills again and
//            returns memory data; a bit past the word changes nothing;
//   data     a bit of the 39-bit code of word 0 of the next refill, or of the next store's
//            word: one correctable ErrSrcDcacheData event and the right data; two bits (a
//            double error in a clean line): the line is invalidated and refetched, one
//            correctable event, the right data;
//   stbuf    a bit of the next store-buffer word written: the entry fails its parity check at
//            issue, is not written (memory keeps the old bytes) and raises one uncorrectable
//            ErrSrcStoreBuf event with the block address and the hart; a bit past the word
//            changes nothing.
// Only hart 0 runs, on the last line of a page each time (no prefetch runs past it, so the next
// write into the array is the one the test makes); every response is checked against lsu_model,
// the memory at the end.
int unsigned inj_done_seen[3];

always @(posedge clk) begin
  for (int k = 0; k < 3; k++) begin
    if (rst_n && lsu_inj_done[k] === 1'b1) begin
      inj_done_seen[k]++;
      lsu_inj[k].arm <= 1'b0;
    end
  end
end

localparam int unsigned InjTagW = 32 - $clog2(
    Cfg.DcacheBytes / (Cfg.DcacheWays * Cfg.LineBytes)
) - 5 + 2;
localparam int unsigned InjSbW = 64 + 8 + 29 + HartIdW + 1;

// Arms injection k, runs hart 0's operations, checks one done pulse.
task automatic inj_run(int k, bit dbl, int unsigned bit_a, int unsigned bit_b, lsu_req_t ops[$],
                       string what);
  int unsigned n_before = inj_done_seen[k];
  @(negedge clk);
  lsu_inj[k] = '{arm: 1'b1, double_err: dbl, bit_a: 7'(bit_a), bit_b: 7'(bit_b)};
  foreach (ops[i]) hart_op[0].push_back(ops[i]);
  wait_hart_done(0);
  repeat (8) @(posedge clk);
  void'(tb_check(
      inj_done_seen[k] == n_before + 1 && !lsu_inj[k].arm,
      $sformatf(
          "%s: %0d done pulses, arm %0b", what, inj_done_seen[k] - n_before, lsu_inj[k].arm)
  ));
endtask

task automatic test_lsu_inject();
  lsu_req_t    ops[$];
  bit   [31:0] line;
  bit   [31:0] old;
  idscp_err_expect x;
  mem_agent.cfg.read_latency  = 8;
  mem_agent.cfg.write_latency = 8;
  for (int k = 0; k < 12; k++) begin
    // Tag: bits inside the word for k < 10, past it otherwise.
    int unsigned b = (k < 10) ? $urandom_range(InjTagW - 1) : InjTagW + $urandom_range(10);
    line = 32'h8005_0FE0 + 32'(k * 32'h1000);
    if (k < 10) begin
      x = err_sb.expect_event(ErrSrcDcacheTag, SevCorrectable, 40'(line), 600, "tag injection");
      x.check_requester = 1'b1;
      x.requester = '{kind: SrcHart, hart: '0};
    end
    ops.delete();
    ops.push_back(mk(0, LsuLoad, line + 8, LsuSizeWord, '0));
    ops.push_back(mk(0, LsuLoad, line + 12, LsuSizeWord, '0));
    inj_run(0, 1'b0, b, 0, ops, $sformatf("tag injection %0d bit %0d", k, b));
  end
  for (int k = 0; k < 12; k++) begin
    // Data: a refill's word 0; single bits for even k, two bits for odd k.
    bit          dbl = (k % 2 == 1);
    int unsigned b = $urandom_range(38);
    int unsigned b2 = (b + 1 + $urandom_range(36)) % 39;
    line = 32'h8006_0FE0 + 32'(k * 32'h1000);
    void'(err_sb.expect_event(
        ErrSrcDcacheData,
        SevCorrectable,
        40'(line),
        600,
        dbl ? "double-bit data injection" : "data injection"
    ));
    ops.delete();
    ops.push_back(mk(0, LsuLoad, line, LsuSizeWord, '0));
    ops.push_back(mk(0, LsuLoad, line, LsuSizeWord, '0));
    inj_run(1, dbl, b, b2, ops, $sformatf(
            "data injection %0d bits %0d/%0d double %0b", k, b, b2, dbl));
  end
  for (int k = 0; k < 4; k++) begin
    // Data by a store hit into a cached line: the store's word.
    line = 32'h8007_0FE0 + 32'(k * 32'h1000);
    hart_op[0].push_back(mk(0, LsuLoad, line, LsuSizeWord, '0));
    wait_hart_done(0);
    void'(err_sb.expect_event(
        ErrSrcDcacheData, SevCorrectable, 40'(line + 4), 600, "store data injection"
    ));
    ops.delete();
    // The fence keeps the load out of the two cycles in which it would take the stored word from
    // the write pipeline instead of the RAM.
    ops.push_back(mk(0, LsuStore, line + 4, LsuSizeWord, $urandom));
    ops.push_back(mk(0, LsuFence, '0, LsuSizeWord, '0));
    ops.push_back(mk(0, LsuLoad, line + 4, LsuSizeWord, '0));
    inj_run(1, 1'b0, $urandom_range(38), 0, ops, $sformatf("store data injection %0d", k));
  end
  for (int k = 0; k < 6; k++) begin
    // Store buffer: a store to a line not in the cache; bits inside the word for k < 4.
    bit                 inside_word = (k < 4);
    int unsigned        b = inside_word ? $urandom_range(InjSbW - 1) : InjSbW + $urandom_range(10);
    bit          [31:0] a = 32'h8008_0FE0 + 32'(k * 32'h1000);
    old = model.read(a, 4);
    if (inside_word) begin
      x = err_sb.expect_event(ErrSrcStoreBuf, SevUncorrectable, 40'(a), 600, "store buffer");
      // The word is {parity, hart, block, strobes, data}: a flipped hart bit changes the hart.
      x.check_requester = !(b >= 101 && b < 101 + HartIdW);
      x.requester = '{kind: SrcHart, hart: '0};
      // The flipped bit may be an address bit: compare the block only where it cannot be.
      x.addr_mask = '0;
    end
    ops.delete();
    ops.push_back(mk(0, LsuStore, a, LsuSizeWord, $urandom));
    ops.push_back(mk(0, LsuFence, '0, LsuSizeWord, '0));
    inj_run(2, 1'b0, b, 0, ops, $sformatf("store-buffer injection %0d bit %0d", k, b));
    if (inside_word) begin
      // The store is lost: the model keeps the old word, and the next load must return it.
      model.write(a, old, 4);
      while (dc_inv_busy === 1'b1) @(posedge clk);
      hart_op[0].push_back(mk(0, LsuLoad, a, LsuSizeWord, '0));
      wait_hart_done(0);
    end
  end
  drain_and_compare();
endtask
