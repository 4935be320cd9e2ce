// icache_lru: replacement (unit page, "Refill"). In 32 sets not used before, lines A and B of
// one set are fetched, then A again, then a third line C of the set. With two ways the victim
// of C is the least recently used line B: A still hits and B misses. Direct-mapped, C replaces
// A. Each answer is also checked against the memory contents by the driver.
task automatic test_icache_lru();
  bit          fh;
  bit          err;
  int unsigned nm;
  int unsigned kept = 0;
  for (int h = 0; h < 4; h++) active[h] = (h < NumHarts);
  for (int h = 0; h < 4; h++) dir_mode[h] = 1'b1;
  mem_agent.cfg.read_latency = 4;
  for (int k = 0; k < 32; k++) begin
    int                 h = k % NumHarts;
    int unsigned        set = (k * 7 + 3) % Sets;
    bit          [31:0] la = 32'h8090_0000 + 32'(set * 32);
    bit          [31:0] lb = la + 32'(WaySpan);
    bit          [31:0] lc = la + 32'(2 * WaySpan);
    ref_m.preload_line(la);
    ref_m.preload_line(lb);
    ref_m.preload_line(lc);
    fetch(h, la, fh, err, nm);
    void'(tb_check(!fh && !err, $sformatf("set %0d: first fetch of A hit", set)));
    fetch(h, lb + 8, fh, err, nm);
    void'(tb_check(!fh && !err, $sformatf("set %0d: first fetch of B hit", set)));
    fetch(h, la + 16, fh, err, nm);
    void'(tb_check(fh == (Ways > 1), $sformatf("set %0d: A after B: first hit %0b", set, fh)));
    fetch(h, lc + 24, fh, err, nm);
    void'(tb_check(!fh && !err, $sformatf("set %0d: first fetch of C hit", set)));
    fetch(h, la + 8, fh, err, nm);
    if (Ways > 1) begin
      void'(tb_check(fh, $sformatf("set %0d: A (used last) replaced by C", set)));
      if (fh) kept++;
      fetch(h, lb, fh, err, nm);
      void'(tb_check(!fh, $sformatf("set %0d: B (least recently used) not replaced by C", set)));
    end else begin
      void'(tb_check(!fh, $sformatf("set %0d: direct-mapped A still hits after C", set)));
    end
  end
  idscp_dv_report::info("icache_lru", $sformatf("%0d of 32 recently used lines kept", kept));
endtask
