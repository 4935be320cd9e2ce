// Directed and random test lsu_sb_merge, written from doc/units/lsu.rst ("Store buffer"): a
// store merges into the youngest entry of its block when that entry is of the same hart, not
// issued and not an SC or AMO result, with the bytes of its strobes only.
//   directed  AWREADY held low; hart 0 stores bytes, halves and words to three blocks in turn
//             (so the entry a store merges into is not the youngest one of the buffer); the
//             first entries are issued into the write path (and hold their slots until their
//             B), the later stores merge into the entries not yet issued: all 12 are accepted
//             while AW is held, and fewer writes than stores leave. A variant has hart 1
//             store to the first block in between: hart 0's next store to it then takes a new
//             entry, after hart 1's.
//   random    every hart stores bytes, halves and words to six shared blocks of two lines and
//             loads them, with AWREADY held low or random in turns of 20 to 60 cycles.
// Every load is checked against lsu_model, and the memory at the end (every byte written must
// hold the value of the last store to it: a merge that writes bytes outside its strobes fails).
localparam bit [31:0] SbmBase = 32'h800B_0000;

function automatic lsu_req_t sbm_store(int h, bit [31:0] blk, int unsigned sz);
  bit [31:0] off;
  lsu_size_e s = (sz == 0) ? LsuSizeByte : (sz == 1) ? LsuSizeHalf : LsuSizeWord;
  off = (sz == 0) ?
      32'($urandom_range(7)) : (sz == 1) ? 32'(2 * $urandom_range(3)) : 32'(4 * $urandom_range(1));
  return mk(h, LsuStore, blk + off, s, $urandom);
endfunction

task automatic sbm_directed(int unsigned v);
  bit [31:0] blk[3];
  int unsigned axi_from;
  int unsigned n_wr[3];
  int unsigned guard = 0;
  for (int i = 0; i < 3; i++) blk[i] = SbmBase + 32'(v * 32'h100) + 32'(i * 32'h48);
  if (v[0]) begin
    // The lines in the cache: the stores hit and update it as well.
    for (int i = 0; i < 3; i++) hart_op[0].push_back(mk(0, LsuLoad, blk[i], LsuSizeWord, '0));
    wait_hart_done(0);
  end
  repeat (20) @(posedge clk);
  axi_from = axi_log.size();
  mem_agent.cfg.aw_ready_pct = 0;
  // Four rounds over the three blocks, every size: 12 stores, three entries.
  for (int r = 0; r < 4; r++) begin
    for (int i = 0; i < 3; i++) hart_op[0].push_back(sbm_store(0, blk[i], (r + i) % 3));
  end
  while (hart_op[0].size() != 0 && guard < 400) begin
    @(posedge clk);
    guard++;
  end
  void'(tb_check(
      hart_op[0].size() == 0,
      $sformatf(
          "merge variant %0d: %0d of 12 stores not accepted with AW held (no merge)",
          v,
          hart_op[0].size())
  ));
  if (v >= 2) begin
    // Hart 1 stores to the first block, then hart 0 again: a new entry behind hart 1's.
    hart_op[1].push_back(sbm_store(1, blk[0], 2));
    wait_hart_done(1);
    hart_op[0].push_back(sbm_store(0, blk[0], 0));
    hart_op[0].push_back(sbm_store(0, blk[0], 1));
    hart_op[0].push_back(sbm_store(0, blk[1], 0));
  end
  repeat (20) @(posedge clk);
  mem_agent.cfg.aw_ready_pct = 100;
  hart_op[0].push_back(mk(0, LsuFence, '0, LsuSizeWord, '0));
  hart_op[1].push_back(mk(1, LsuFence, '0, LsuSizeWord, '0));
  wait_hart_done(0);
  wait_hart_done(1);
  repeat (40) @(posedge clk);
  for (int i = 0; i < 3; i++) begin
    n_wr[i] = 0;
    for (int unsigned k = axi_from; k < axi_log.size(); k++) begin
      if (axi_log[k].is_write && axi_log[k].addr[31:3] == blk[i][31:3]) n_wr[i]++;
    end
  end
  // Without a merge into an older entry, each of these stores (every one follows a store to
  // another block) would take an entry of its own.
  void'(tb_check(
      n_wr[0] + n_wr[1] + n_wr[2] < ((v >= 2) ? 16 : 12),
      $sformatf(
          "merge variant %0d: writes per block %0d/%0d/%0d, no merge", v, n_wr[0], n_wr[1], n_wr[2])
  ));
  // Every byte back, from the cache or by a refill from memory.
  for (int i = 0; i < 3; i++) begin
    for (int b = 0; b < 8; b++)
    hart_op[0].push_back(mk(0, LsuLoad, blk[i] + 32'(b), LsuSizeByte, '0));
    hart_op[0].push_back(mk(0, LsuLoad, blk[i], LsuSizeWord, '0));
    hart_op[0].push_back(mk(0, LsuLoad, blk[i] + 4, LsuSizeWord, '0));
  end
  wait_hart_done(0);
endtask

task automatic sbm_random(int unsigned n_ops);
  bit [31:0] blk[6];
  for (int i = 0; i < 6; i++) blk[i] = SbmBase + 32'h800 + 32'((i / 3) * 32'h20) + 32'((i % 3) * 8);
  for (int h = 0; h < NumHarts; h++) begin
    for (int k = 0; k < n_ops; k++) begin
      int unsigned p = $urandom_range(99);
      bit [31:0] b = blk[$urandom_range(5)];
      if (p < 65) hart_op[h].push_back(sbm_store(h, b, $urandom_range(2)));
      else if (p < 95)
        hart_op[h].push_back(mk(h, LsuLoad, b + 32'(4 * $urandom_range(1)), LsuSizeWord, '0));
      else hart_op[h].push_back(mk(h, LsuFence, '0, LsuSizeWord, '0));
    end
  end
  while (ops_left() != 0) begin
    mem_agent.cfg.aw_ready_pct = ($urandom_range(1) == 0) ? 0 : 30 + $urandom_range(70);
    repeat (20 + $urandom_range(40)) @(posedge clk);
  end
  mem_agent.cfg.aw_ready_pct = 100;
endtask

task automatic test_lsu_sb_merge();
  mem_agent.cfg.read_latency = 8;
  mem_agent.cfg.write_latency = 8;
  issue_pct = 100;
  for (int v = 0; v < 4; v++) sbm_directed(v);
  sbm_random(400);
  drain_and_compare();
endtask
