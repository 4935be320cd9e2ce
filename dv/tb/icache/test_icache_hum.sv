// icache_hum: hit under miss across harts. With a 80-cycle AXI4 read latency, hart 0 misses
// on a line while the other harts fetch lines they hold; every fetch of theirs while hart 0's
// refill is in flight must hit: (1) lines in other sets, (2) with two ways, a line in the same
// set as the refill (the refill takes the invalid way), (3) a second miss to the line being
// refilled waits (hit = 0) and hits after its wake without a second refill. The counts are
// printed.
bit          hum_window = 1'b0;
int unsigned hum_total = 0;
int unsigned hum_hits = 0;

always @(negedge clk) begin
  if (hum_window && ic_rsp_valid && ic_rsp.hart != 0 && refill_open[0]) begin
    hum_total++;
    if (ic_rsp.hit) hum_hits++;
  end
end

task automatic hum_phase(string what, bit [31:0] miss_addr, bit [31:0] b_addrs[$]);
  bit              fh;
  bit              err;
  int unsigned     nm;
  longint unsigned t0;
  longint unsigned t1;
  hum_total = 0;
  hum_hits  = 0;
  for (int h = 1; h < NumHarts; h++) begin
    foreach (b_addrs[i]) begin
      fetch(h, b_addrs[i], fh, err, nm);
      fetch(h, b_addrs[i], fh, err, nm);
      void'(tb_check(fh, $sformatf("hart %0d line %08h not cached", h, b_addrs[i])));
    end
  end
  fork
    fetch(0, miss_addr, fh, err, nm);
    begin
      while (!refill_open[0]) @(posedge clk);
      t0 = cyc;
      hum_window = 1'b1;
      while (refill_open[0]) begin
        for (int h = 1; h < NumHarts; h++) begin
          if (dq[h].size() < 2) dq[h].push_back(b_addrs[$urandom_range(b_addrs.size()-1)]);
          dir_first[h] = 1'b0;
        end
        @(posedge clk);
      end
      t1 = cyc;
      hum_window = 1'b0;
      for (int h = 1; h < NumHarts; h++) begin
        while (dq[h].size() > 0 || waiting[h]) @(posedge clk);
      end
    end
  join
  idscp_dv_report::info("icache_hum", $sformatf(
                        {
                          "%s: %0d of %0d fetches of harts 1-%0d hit during hart 0's %0d-cycle ",
                          "refill"
                        },
                        what,
                        hum_hits,
                        hum_total,
                        NumHarts - 1,
                        t1 - t0
                        ));
  void'(tb_check(
      hum_total >= 20 && hum_hits == hum_total,
      $sformatf(
          "%s: %0d of %0d fetches hit under hart 0's miss", what, hum_hits, hum_total)
  ));
endtask

task automatic test_icache_hum();
  bit                 fh;
  bit                 err;
  int unsigned        nm;
  bit          [31:0] b_addrs[$];
  bit          [31:0] w;
  for (int h = 0; h < 4; h++) active[h] = (h < NumHarts);
  for (int h = 0; h < 4; h++) dir_mode[h] = 1'b1;
  mem_agent.cfg.set_backpressure(100);
  mem_agent.cfg.read_latency = 80;
  if (NumHarts < 2) begin
    void'(tb_check(1'b0, "hit under miss needs two harts"));
    return;
  end
  // (1) Other sets.
  for (int j = 0; j < 8; j++) begin
    ref_m.preload_line(32'h8050_0000 + 32'((2 * j + 1) * 32));
    b_addrs.push_back(32'h8050_0000 + 32'((2 * j + 1) * 32) + 32'((j % 4) * 8));
  end
  ref_m.preload_line(32'h8060_0000);
  hum_phase("other sets", 32'h8060_0000, b_addrs);
  // (2) The same set, other way.
  if (Ways > 1) begin
    b_addrs.delete();
    ref_m.preload_line(32'h8070_0040);
    ref_m.preload_line(32'h8071_0040);
    b_addrs.push_back(32'h8070_0040);
    b_addrs.push_back(32'h8070_0058);
    hum_phase("same set, other way", 32'h8071_0048, b_addrs);
  end
  // (3) A second miss to the line being refilled waits for that refill.
  w = 32'h8072_0080;
  ref_m.preload_line(w);
  fork
    fetch(0, w, fh, err, nm);
    begin
      bit          fh1;
      bit          err1;
      int unsigned nm1;
      while (!refill_open[0]) @(posedge clk);
      fetch(1, w + 8, fh1, err1, nm1);
      void'(tb_check(
          !fh1 && !err1,
          $sformatf(
              "hart 1 fetch of the line under refill: first hit %0b err %0b", fh1, err1)
      ));
    end
  join
  void'(tb_check(ar_count[w] == 1, $sformatf("line %08h refilled %0d times", w, ar_count[w])));
  mem_agent.cfg.read_latency = 3;
endtask
