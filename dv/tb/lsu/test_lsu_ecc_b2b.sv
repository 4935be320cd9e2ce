// Directed random test lsu_ecc_b2b, written from doc/units/lsu.rst ("Data cache": stores, ECC,
// write-pipeline forwarding; "Miss handling"; "Prefetch"; "Store buffer"; "Requests of 8 bytes
// (Zilsd)"). It aims at the design review's report of a stale load right after a store hit to a
// word with a corrected single-bit error. Each round takes a fresh line in the middle of a page,
// a word W of it and the other word B of W's 8-byte block, and picks:
//   error site  W (a store to W written with the injected bit), B (the same through a store to
//               B), word 0 of the refill (W or B is word 0), or the line's tag (the refill's tag
//               write); one bit of the code or tag word, a correctable error;
//   context     none; a refill of another line of the same set in flight (issued by a third hart
//               just before, 20-cycle read latency, so that it may replace the line); the line
//               brought in by a prefetch (a demand load of the line before it); the store buffer
//               full (AW held, one store per entry to other blocks, released 0 to 40 cycles
//               later); a second store to the block right behind the first (write-pipeline
//               forwarding);
//   the store   a byte, half, word or 8-byte store into W's block by hart hs;
//   followers   a load of W (word or 8 bytes) by hs or another hart, queued only once the store
//               has been answered without replay, so that it is issued in the next cycle (gap 0)
//               or one idle cycle later (gap 1), then loads of B and of the block.
// Every load is checked against lsu_model by the engine, memory at the end; data and tag events
// are allowed (their number depends on the order), and some must have been seen, among them
// events of a performed store's own lookup (the store hit to a word with a corrected error).
localparam bit [31:0] EbBase = 32'h8020_0400;
localparam int unsigned EbTagBits = 32 - $clog2(
    Cfg.DcacheBytes / (Cfg.DcacheWays * Cfg.LineBytes)
) - 5 + 2;

int unsigned eb_data_events = 0;
int unsigned eb_tag_events = 0;

always @(posedge clk) begin
  if (rst_n && lsu_err[idscp_lsu_pkg::LsuErrData].valid === 1'b1) eb_data_events++;
  if (rst_n && lsu_err[idscp_lsu_pkg::LsuErrTag].valid === 1'b1) eb_tag_events++;
end

// Data events raised by the lookup of a store that was performed (not replayed): the request
// at the port, its response one cycle later, its event one cycle after that.
bit eb_req_v = 1'b0;
lsu_req_t eb_req;
bit eb_st_v = 1'b0;
lsu_req_t eb_st;
int unsigned eb_store_ecc = 0;

always @(posedge clk) begin
  if (rst_n) begin
    if (eb_st_v && lsu_err[idscp_lsu_pkg::LsuErrData].valid === 1'b1 &&
        lsu_err[idscp_lsu_pkg::LsuErrData].addr[31:2] == 30'(eb_st.addr[31:2]) &&
        lsu_err[idscp_lsu_pkg::LsuErrData].requester.hart == eb_st.hart) begin
      eb_store_ecc++;
    end
    eb_st_v <= eb_req_v && (eb_req.op == LsuStore) && (lsu_rsp_valid === 1'b1) && !lsu_rsp.replay;
    eb_st <= eb_req;
    eb_req_v <= (lsu_req_valid === 1'b1);
    eb_req <= lsu_req;
  end
end

// An access of size code sz (0 byte, 1 half, 2 word, 3 eight bytes) inside word w's block.
function automatic lsu_req_t eb_access(int h, lsu_op_e op, bit [31:0] w, int unsigned sz);
  bit [31:0] a;
  lsu_size_e s;
  unique case (sz)
    0: begin
      s = LsuSizeByte;
      a = w + 32'($urandom_range(3));
    end
    1: begin
      s = LsuSizeHalf;
      a = w + 32'(2 * $urandom_range(1));
    end
    2: begin
      s = LsuSizeWord;
      a = w;
    end
    default: begin
      s = LsuSizeDouble;
      a = {w[31:3], 3'b000};
    end
  endcase
  return mk(h, op, a, s, $urandom);
endfunction

// Runs the queued operations of every hart to completion.
task automatic eb_run_all();
  while (ops_left() != 0 || issued) @(posedge clk);
endtask

// Arms injection k (one bit), then queues r and runs everything; the arm is dropped at the done
// pulse (lsu_inject's monitor) or after 100 more cycles.
task automatic eb_inject(int unsigned k, int unsigned nbits, lsu_req_t r);
  int unsigned n0 = inj_done_seen[k];
  int unsigned guard = 0;
  @(negedge clk);
  lsu_inj[k] = '{arm: 1'b1, double_err: 1'b0, bit_a: 7'($urandom_range(nbits - 1)), bit_b: '0};
  hart_op[r.hart].push_back(r);
  eb_run_all();
  while (inj_done_seen[k] == n0 && guard < 100) begin
    @(posedge clk);
    guard++;
  end
  @(negedge clk);
  lsu_inj[k].arm = 1'b0;
endtask

// Waits until hart hs's next request is answered without replay, then (gap cycles later) queues
// the followers, so that the first of them is issued right behind it.
task automatic eb_follow(int hs, int unsigned gap, lsu_req_t f[$]);
  bit done = 1'b0;
  int unsigned guard = 0;
  while (!done && guard < 5000) begin
    @(posedge clk);
    guard++;
    if (issued && issued_hart == hs) begin
      #100ps;
      done = (lsu_rsp_valid === 1'b1) && !lsu_rsp.replay && (lsu_rsp.hart == HartIdW'(hs));
    end
  end
  void'(tb_check(done, $sformatf("ecc b2b: hart %0d's store never completed", hs)));
  repeat (gap) @(posedge clk);
  foreach (f[i]) hart_op[f[i].hart].push_back(f[i]);
endtask

int unsigned eb_n_site[4];
int unsigned eb_n_ctx [5];

task automatic eb_round(int unsigned r);
  int unsigned way_bytes = Cfg.DcacheBytes / Cfg.DcacheWays;
  int unsigned site = $urandom_range(3);
  int unsigned ctx = $urandom_range(4);
  int hs = $urandom_range(NumHarts - 1);
  int hl = ($urandom_range(1) == 0) ? hs : (hs + 1 + $urandom_range(NumHarts - 2)) % NumHarts;
  int h3 = (hs + NumHarts - 1) % NumHarts;
  int unsigned gap = $urandom_range(1);
  int unsigned k_inj = (site == 3) ? idscp_lsu_pkg::LsuInjTag : idscp_lsu_pkg::LsuInjData;
  int unsigned n_inj = (site == 3) ? EbTagBits : 39;
  bit [31:0] line = EbBase + 32'(r * 32'h1000);
  bit [31:0] w;
  bit [31:0] b;
  lsu_req_t f[$];
  eb_n_site[site]++;
  eb_n_ctx[ctx]++;
  mem_agent.cfg.read_latency  = (ctx == 1) ? 20 : 3 + $urandom_range(5);
  mem_agent.cfg.write_latency = 3 + $urandom_range(5);
  if (site == 2) begin
    // The refill writes the injected bit into word 0: W or B is word 0.
    w = line + (($urandom_range(1) == 0) ? 32'h0 : 32'h4);
  end else begin
    w = line + 32'(4 * $urandom_range(7));
  end
  b = w ^ 32'h4;
  // Bring the line in: by a prefetch (a demand load of the line before it) or by a demand load
  // of its word 7; for sites 2 and 3 with the injection armed for that refill.
  if (ctx == 2) begin
    hart_op[h3].push_back(mk(h3, LsuLoad, line - 32'd32, LsuSizeWord, '0));
    eb_run_all();
    if (site >= 2) begin
      // Armed after the demand refill: the next refill is normally the prefetch of the line.
      eb_inject(k_inj, n_inj, mk(h3, LsuLoad, line - 32'd28, LsuSizeWord, '0));
    end
    repeat (40) @(posedge clk);
  end else if (site >= 2 && (ctx == 0 || ctx == 4)) begin
    // The store is queued while the refill is in flight: it waits for the same MSHR and is
    // woken with hart h3's load, so either may be the first lookup of the fresh line.
    @(negedge clk);
    lsu_inj[k_inj] = '{
        arm: 1'b1,
        double_err: 1'b0,
        bit_a: 7'($urandom_range(n_inj - 1)),
        bit_b: '0
    };
    hart_op[h3].push_back(mk(h3, LsuLoad, line + 32'h1C, LsuSizeWord, '0));
    while (!(issued && issued_hart == h3)) @(posedge clk);
  end else if (site >= 2) begin
    eb_inject(k_inj, n_inj, mk(h3, LsuLoad, line + 32'h1C, LsuSizeWord, '0));
  end else begin
    hart_op[h3].push_back(mk(h3, LsuLoad, line + 32'h1C, LsuSizeWord, '0));
    eb_run_all();
  end
  // Sites 0 and 1: a store hit writes W or B with the injected bit.
  if (site < 2) begin
    eb_inject(idscp_lsu_pkg::LsuInjData, 39, mk(
              h3, LsuStore, (site == 0) ? w : b, LsuSizeWord, $urandom));
  end
  // Context right before the store.
  if (ctx == 1) begin
    // A refill of another line of the set, in flight while the store and the loads run.
    hart_op[h3].push_back(mk(
                          h3,
                          LsuLoad,
                          line + 32'(way_bytes * (1 + $urandom_range(
                              2
                          ))) + 32'(4 * $urandom_range(
                              7
                          )),
                          LsuSizeWord,
                          '0
                          ));
    while (!(issued && issued_hart == h3)) @(posedge clk);
  end else if (ctx == 3) begin
    // Fill the store buffer with stores to other blocks while AW is held.
    mem_agent.cfg.aw_ready_pct = 0;
    for (int unsigned i = 0; i < Cfg.StoreBufEntries + 1; i++) begin
      hart_op[h3].push_back(
          mk(h3, LsuStore, 32'h8031_0000 + 32'(r * 32'h100) + 32'(8 * i), LsuSizeWord, $urandom));
    end
    repeat (3 * Cfg.StoreBufEntries) @(posedge clk);
    fork
      begin
        repeat ($urandom_range(40)) @(posedge clk);
        mem_agent.cfg.aw_ready_pct = 100;
      end
    join_none
  end
  // The store, then its followers.
  hart_op[hs].push_back(eb_access(hs, LsuStore, w, $urandom_range(3)));
  if (ctx == 4) begin
    int hf = $urandom_range(NumHarts - 1);
    f.push_back(eb_access(hf, LsuStore, ($urandom_range(1) == 0) ? w : b, $urandom_range(3)));
  end
  f.push_back(eb_access(hl, LsuLoad, w, ($urandom_range(1) == 0) ? 2 : 3));
  f.push_back(eb_access(hl, LsuLoad, b, 2));
  f.push_back(eb_access($urandom_range(NumHarts - 1), LsuLoad, w, 3));
  f.push_back(eb_access(hs, LsuLoad, w, $urandom_range(3)));
  eb_follow(hs, gap, f);
  eb_run_all();
  @(negedge clk);
  mem_agent.cfg.aw_ready_pct = 100;
  lsu_inj[k_inj].arm = 1'b0;
  lsu_inj[idscp_lsu_pkg::LsuInjData].arm = 1'b0;
endtask

task automatic test_lsu_ecc_b2b();
  int unsigned rounds = 160;
  foreach (eb_n_site[i]) eb_n_site[i] = 0;
  foreach (eb_n_ctx[i]) eb_n_ctx[i] = 0;
  issue_pct = 100;
  err_sb.allow(ErrSrcDcacheData);
  err_sb.allow(ErrSrcDcacheTag);
  for (int unsigned r = 0; r < rounds; r++) eb_round(r);
  drain_and_compare();
  idscp_dv_report::info("tb_lsu", $sformatf(
                        {
                          "lsu_ecc_b2b: %0d rounds (sites W/B/word0/tag %0d/%0d/%0d/%0d, contexts",
                          " none/refill/prefetch/sbfull/forward %0d/%0d/%0d/%0d/%0d), %0d data",
                          " events (%0d of a performed store), %0d tag events, %0d retries,",
                          " %0d checks"
                        },
                        rounds,
                        eb_n_site[0],
                        eb_n_site[1],
                        eb_n_site[2],
                        eb_n_site[3],
                        eb_n_ctx[0],
                        eb_n_ctx[1],
                        eb_n_ctx[2],
                        eb_n_ctx[3],
                        eb_n_ctx[4],
                        eb_data_events,
                        eb_store_ecc,
                        eb_tag_events,
                        retries,
                        checks
                        ));
  void'(tb_check(
      eb_data_events > rounds / 4,
      $sformatf(
          "lsu_ecc_b2b: only %0d data events in %0d rounds", eb_data_events, rounds)
  ));
  void'(tb_check(eb_tag_events > 0, "lsu_ecc_b2b: no tag event"));
  void'(tb_check(
      eb_store_ecc >= 10,
      $sformatf(
          "lsu_ecc_b2b: only %0d data events of a performed store", eb_store_ecc)
  ));
endtask
