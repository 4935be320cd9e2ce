// Directed random test lsu_ecc_stress, written from doc/units/lsu.rst ("Data cache": a store hit
// merges into the corrected word; a store whose word has an ECC error goes to the store buffer
// and invalidates the line; loads take the youngest data from the write pipeline; "Miss
// handling", "Prefetch"). Every hart stores bytes, halves and words to, and loads from, words
// of four consecutive lines in the middle of a page (so prefetch streams refill the lines
// around the ones being stored to), then of lines of four tags that map to the same two sets
// (so refills replace lines that are being stored to), with single-bit data injections armed
// again and again (they land in refills, prefetch refills and store hits), short AXI4
// latencies, and requests issued in every cycle. Every load is checked against lsu_model,
// memory at the end; data events are allowed (their number depends on the order).
task automatic ecc_stress_phase(bit alias_sets);
  bit [31:0] base = 32'h8016_0400;
  int unsigned way_bytes = Cfg.DcacheBytes / Cfg.DcacheWays;
  mem_agent.cfg.read_latency = 3;
  mem_agent.cfg.write_latency = 3;
  issue_pct = 100;
  err_sb.allow(ErrSrcDcacheData);
  for (int unsigned r = 0; r < 400; r++) begin
    @(negedge clk);
    if (!lsu_inj[idscp_lsu_pkg::LsuInjData].arm && $urandom_range(3) == 0) begin
      lsu_inj[idscp_lsu_pkg::LsuInjData] = '{
          arm: 1'b1,
          double_err: 1'b0,
          bit_a: 7'($urandom_range(38)),
          bit_b: '0
      };
    end
    for (int h = 0; h < NumHarts; h++) begin
      for (int k = 0; k < 4; k++) begin
        bit [31:0] w = alias_sets ? base + 32'(way_bytes * $urandom_range(
            3
        )) + 32'(4 * $urandom_range(
            15
        )) : base + 32'(4 * $urandom_range(
            31
        ));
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
    // Now and then the lines leave the cache, so that they are refilled (and prefetched) again.
    if (r % 50 == 49) begin
      @(negedge clk);
      dc_inv_req = 1'b1;
      @(negedge clk);
      dc_inv_req = 1'b0;
      while (dc_inv_busy === 1'b1) @(posedge clk);
    end
  end
  lsu_inj[idscp_lsu_pkg::LsuInjData].arm = 1'b0;
endtask

task automatic test_lsu_ecc_stress();
  ecc_stress_phase(1'b0);
  ecc_stress_phase(1'b1);
  drain_and_compare();
endtask
