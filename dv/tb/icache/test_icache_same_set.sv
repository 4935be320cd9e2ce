// icache_same_set: refills of different lines of one set do not wait for each other (unit
// page, "Refill"). With a 60-cycle read latency, hart 0 misses on line X of a set; while that
// refill is open, hart 1 misses on line Y of the same set. With two ways the refill of Y is
// requested (its AR) while X's refill is still open; a third hart missing on line Z of the set
// while both are open waits (no AR for Z until one of them ends). Direct-mapped, Y waits for X.
// Every fetch ends with a hit of the memory's data (checked by the driver).
bit ss_watch = 1'b0;
bit ss_overlap = 1'b0;  // hart 1's refill opened while hart 0's was open
bit ss_third_early = 1'b0;  // hart 2's refill opened while harts 0 and 1 both had one open

always @(posedge clk) begin
  if (ss_watch && axi_req.ar_valid && axi_rsp.ar_ready) begin
    if (int'(axi_req.ar.id.index) == 1 && refill_open[0]) ss_overlap = 1'b1;
    if (int'(axi_req.ar.id.index) == 2 && refill_open[0] && refill_open[1]) begin
      ss_third_early = 1'b1;
    end
  end
end

task automatic test_icache_same_set();
  bit          fh;
  bit          err;
  int unsigned nm;
  for (int h = 0; h < 4; h++) active[h] = (h < NumHarts);
  for (int h = 0; h < 4; h++) dir_mode[h] = 1'b1;
  mem_agent.cfg.set_backpressure(100);
  if (NumHarts < 2) begin
    void'(tb_check(1'b0, "icache_same_set needs two harts"));
    return;
  end
  for (int k = 0; k < 6; k++) begin
    int unsigned        set = (k * 11 + 17) % Sets;
    bit          [31:0] lx = 32'h80A0_0000 + 32'(set * 32);
    bit          [31:0] ly = lx + 32'(WaySpan);
    bit          [31:0] lz = lx + 32'(2 * WaySpan);
    ref_m.preload_line(lx);
    ref_m.preload_line(ly);
    ref_m.preload_line(lz);
    mem_agent.cfg.read_latency = 60;
    ss_overlap                 = 1'b0;
    ss_third_early             = 1'b0;
    ss_watch                   = 1'b1;
    fork
      fetch(0, lx, fh, err, nm);
      begin
        bit          fh1;
        bit          err1;
        int unsigned nm1;
        while (!refill_open[0]) @(posedge clk);
        repeat (4) @(posedge clk);
        fork
          fetch(1, ly + 8, fh1, err1, nm1);
          if (NumHarts > 2) begin
            bit          fh2;
            bit          err2;
            int unsigned nm2;
            while (!(refill_open[0] && refill_open[1]) && refill_open[0]) @(posedge clk);
            if (refill_open[0] && refill_open[1]) fetch(2, lz + 16, fh2, err2, nm2);
          end
        join
      end
    join
    ss_watch = 1'b0;
    if (Ways > 1) begin
      void'(tb_check(
          ss_overlap,
          $sformatf(
              "set %0d: hart 1's refill of another line of the set waited for hart 0's", set)
      ));
      void'(tb_check(
          !ss_third_early,
          $sformatf(
              "set %0d: a third refill started while both ways of the set were refilling", set)
      ));
    end else begin
      void'(tb_check(!ss_overlap,
                     $sformatf("set %0d: direct-mapped, two refills of one set at once", set)));
    end
    mem_agent.cfg.read_latency = 4;
  end
endtask
