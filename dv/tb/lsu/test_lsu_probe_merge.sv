// Directed and random test lsu_probe_merge, written from the load-store unit's page ("Store
// buffer": a store merges into the youngest entry of its block of the same hart that is not
// issued, with the bytes of its strobes only). The stores merge into entries that write-address
// back-pressure holds in the buffer: AWREADY is held low and hart 1 first stores to six other
// blocks, which fill the write path, so hart 0's entries stay unissued while it stores.
//   directed  for every first size (byte, half, word, and 8 bytes with +zilsd) at the start of
//             either word of a block, a second and a third store of other sizes and bytes in
//             the same word merge into the held entry; the bytes of the earlier stores outside
//             the later strobes must survive. Each block is loaded back (bytes and words) while
//             AW is still held, and fewer AXI4 writes than stores reach each block (the merge
//             happened).
//   random    every hart stores all sizes at random offsets to three blocks of its own and
//             loads them, with AWREADY held low for 40 to 150 cycles in turns; merges must
//             occur.
// Every load is checked against lsu_model, and every byte written against the AXI4 memory at
// the end.
localparam bit [31:0] PmBase = 32'h800D_0000;
localparam bit [31:0] PmFill = 32'h800E_0000;

function automatic lsu_req_t pm_store(int h, bit [31:0] a, lsu_size_e s);
  return mk(h, LsuStore, a, s, $urandom);
endfunction

function automatic lsu_size_e pm_size(int unsigned n);
  return (n == 1) ? LsuSizeByte : (n == 2) ? LsuSizeHalf : (n == 4) ? LsuSizeWord : LsuSizeDouble;
endfunction

// AXI4 writes to the 8-byte block of a, published from log index from on.
function automatic int unsigned pm_writes(bit [31:0] a, int unsigned from);
  int unsigned n = 0;
  for (int unsigned k = from; k < axi_log.size(); k++) begin
    if (axi_log[k].is_write && axi_log[k].addr[31:3] == a[31:3]) n++;
  end
  return n;
endfunction

// One round: hart 1 fills the write path, then hart 0 stores the given sequences to blocks
// (up to two: the store buffer's other entries are taken by the filling stores).
task automatic pm_round(int unsigned round, bit [31:0] blk[$], bit [31:0] st_addr[$][$],
                        lsu_size_e st_size[$][$]);
  int unsigned from = axi_log.size();
  int unsigned guard = 0;
  mem_agent.cfg.aw_ready_pct = 0;
  for (int k = 0; k < 6; k++) begin
    hart_op[1].push_back(pm_store(1, PmFill + 32'(round * 32'h400) + 32'(k * 32'h40), LsuSizeWord));
  end
  wait_hart_done(1);
  foreach (blk[i]) begin
    foreach (st_addr[i][j]) hart_op[0].push_back(pm_store(0, st_addr[i][j], st_size[i][j]));
  end
  while (hart_op[0].size() != 0 && guard < 400) begin
    @(posedge clk);
    guard++;
  end
  void'(tb_check(
      hart_op[0].size() == 0,
      $sformatf(
          "round %0d: %0d stores not accepted with AW held", round, hart_op[0].size())
  ));
  // Loads while the entries are held: from the cache or the store buffer, checked by the model.
  foreach (blk[i]) begin
    for (int b = 0; b < 8; b++)
    hart_op[0].push_back(mk(0, LsuLoad, blk[i] + 32'(b), LsuSizeByte, '0));
    hart_op[0].push_back(mk(0, LsuLoad, blk[i], LsuSizeWord, '0));
    hart_op[0].push_back(mk(0, LsuLoad, blk[i] + 4, LsuSizeWord, '0));
  end
  repeat (30) @(posedge clk);
  mem_agent.cfg.aw_ready_pct = 100;
  hart_op[0].push_back(mk(0, LsuFence, '0, LsuSizeWord, '0));
  hart_op[1].push_back(mk(1, LsuFence, '0, LsuSizeWord, '0));
  wait_hart_done(0);
  wait_hart_done(1);
  repeat (40) @(posedge clk);
  foreach (blk[i]) begin
    int unsigned n = pm_writes(blk[i], from);
    void'(tb_check(
        n < st_addr[i].size(),
        $sformatf(
            "round %0d block %08h: %0d writes for %0d stores, no merge into a held entry",
            round,
            blk[i],
            n,
            st_addr[i].size())
    ));
  end
endtask

task automatic pm_directed();
  int unsigned first_sizes[$] = '{1, 2, 4};
  int unsigned round = 0;
  bit [31:0] blk[$];
  bit [31:0] st_addr[$][$];
  lsu_size_e st_size[$][$];
  int unsigned nblk = 0;
  if (zilsd_en) first_sizes.push_back(8);
  foreach (first_sizes[f]) begin
    for (int wd = 0; wd < 2; wd++) begin
      // Later stores: a byte and a half, or two bytes, in the word of the first store's start.
      for (int v = 0; v < 3; v++) begin
        bit [31:0] b = PmBase + 32'(nblk * 32'h28);
        bit [31:0] w = b + ((first_sizes[f] == 8) ? 32'(4 * v[0]) : 32'(4 * wd));
        bit [31:0] a[$];
        lsu_size_e s[$];
        nblk++;
        a.push_back((first_sizes[f] == 8) ? b : w);
        s.push_back(pm_size(first_sizes[f]));
        case (v)
          0: begin
            a.push_back(w + 1);
            s.push_back(LsuSizeByte);
            a.push_back(w + 2);
            s.push_back(LsuSizeHalf);
          end
          1: begin
            a.push_back(w + 3);
            s.push_back(LsuSizeByte);
            a.push_back(w + 2);
            s.push_back(LsuSizeByte);
          end
          default: begin
            a.push_back(w + 2);
            s.push_back(LsuSizeHalf);
            a.push_back(w + 1);
            s.push_back(LsuSizeByte);
          end
        endcase
        blk.push_back(b);
        st_addr.push_back(a);
        st_size.push_back(s);
        if (blk.size() == 2) begin
          pm_round(round, blk, st_addr, st_size);
          round++;
          blk.delete();
          st_addr.delete();
          st_size.delete();
        end
      end
    end
  end
  if (blk.size() != 0) pm_round(round, blk, st_addr, st_size);
endtask

task automatic pm_random(int unsigned n_ops);
  int unsigned from = axi_log.size();
  int unsigned n_st = 0;
  int unsigned n_wr = 0;
  bit [31:0] blk[4][3];
  for (int h = 0; h < NumHarts; h++) begin
    for (int i = 0; i < 3; i++) blk[h][i] = PmBase + 32'h8000 + 32'(h * 32'h100) + 32'(i * 8);
    for (int k = 0; k < n_ops; k++) begin
      int unsigned p = $urandom_range(99);
      bit [31:0] b = blk[h][$urandom_range(2)];
      int unsigned lg = $urandom_range(zilsd_en ? 3 : 2);
      bit [31:0] a = b + (32'($urandom_range(7)) & ~((32'd1 << lg) - 1));
      if (p < 65) begin
        hart_op[h].push_back(pm_store(h, a, lsu_size_e'(lg)));
        n_st++;
      end else if (p < 97) begin
        hart_op[h].push_back(mk(h, LsuLoad, a, lsu_size_e'(lg), '0));
      end else begin
        hart_op[h].push_back(mk(h, LsuFence, '0, LsuSizeWord, '0));
      end
    end
  end
  while (ops_left() != 0) begin
    mem_agent.cfg.aw_ready_pct = 0;
    repeat (40 + $urandom_range(110)) @(posedge clk);
    mem_agent.cfg.aw_ready_pct = 50 + $urandom_range(50);
    repeat (10 + $urandom_range(30)) @(posedge clk);
  end
  mem_agent.cfg.aw_ready_pct = 100;
  for (int h = 0; h < NumHarts; h++) hart_op[h].push_back(mk(h, LsuFence, '0, LsuSizeWord, '0));
  while (ops_left() != 0 || issued) @(posedge clk);
  repeat (40) @(posedge clk);
  for (int h = 0; h < NumHarts; h++) begin
    for (int i = 0; i < 3; i++) n_wr += pm_writes(blk[h][i], from);
  end
  idscp_dv_report::info("lsu_probe_merge", $sformatf(
                        "random: %0d stores, %0d AXI4 writes", n_st, n_wr));
  void'(tb_check(
      n_wr < n_st, $sformatf("random: %0d writes for %0d stores, no merge", n_wr, n_st)
  ));
endtask

task automatic test_lsu_probe_merge();
  mem_agent.cfg.read_latency = 8;
  mem_agent.cfg.write_latency = 8;
  issue_pct = 100;
  if (NumHarts < 2) begin
    void'(tb_check(1'b0, "lsu_probe_merge needs two harts"));
    return;
  end
  pm_directed();
  pm_random(300);
  drain_and_compare();
endtask
