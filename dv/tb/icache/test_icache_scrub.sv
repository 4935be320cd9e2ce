// icache_scrub: background scrubber (unit page, "Background scrubber"). Lines are cached in
// several sets, then no hart fetches them again; one bit of a tag word ({parity, valid, tag})
// and one bit of a data word (a data bit or one of its two parity bits) of different cached
// lines are inverted. With the scrubber off nothing is reported for one sweep time. Then it is
// turned on: each upset must be reported within one sweep, 4 * Sets reads of at most
// max(INTERVAL, 2) cycles each on an idle port, plus the repeated read after an error, as
// exactly one event: tag: ErrSrcIcacheTag, SevCorrectable, address {1, stored tag, set, 0}
// (the stored tag carries the inverted bit when a tag bit was hit), syndrome the way mask;
// data: ErrSrcIcacheData, SevCorrectable, address of the 8-byte word, syndrome the failing half
// and bit 4 the way; requester SrcScrub, hart 0 for both. Afterwards the next fetch of each
// line misses (the line was invalidated) and then hits with the memory's data.
// icache_scrub_traffic: the scrubber at its fastest rate (INTERVAL 0) under the random traffic
// of icache_random: every fetch answer is checked as there, an event no upset explains fails
// the test (the event checker), and the scrubber must have read the arrays.
longint unsigned scr_ev_cyc[2];
int unsigned     scr_ev_n  [2];

always @(posedge clk) begin
  for (int p = 0; p < 2; p++) begin
    if (rst_n && err_ev[p].valid && err_ev[p].requester.kind == SrcScrub) begin
      scr_ev_cyc[p] = cyc;
      scr_ev_n[p]++;
    end
  end
end

task automatic test_icache_scrub();
  bit          fh;
  bit          err;
  int unsigned nm;
  int unsigned interval;
  int unsigned sweep;
  for (int h = 0; h < 4; h++) active[h] = (h < NumHarts);
  for (int h = 0; h < 4; h++) dir_mode[h] = 1'b1;
  mem_agent.cfg.read_latency = 4;
  for (int round = 0; round < 6; round++) begin
    int unsigned set_t = (round * 37 + 11) % Sets;
    int unsigned set_d = (set_t + 1 + round * 5) % Sets;
    int unsigned word = round % 4;
    bit [31:0] lt = 32'h8090_0000 + 32'(round * 4 * WaySpan) + 32'(set_t * 32);
    bit [31:0] ld = 32'h8090_0000 + 32'(round * 4 * WaySpan + WaySpan) + 32'(set_d * 32);
    int unsigned tbit = (round == 0) ? TagW : (round == 1) ? TagW + 1 : $urandom_range(TagW - 1);
    int unsigned dbit = (round % 3 == 2) ? 64 + (round % 2) : $urandom_range(63);
    int wt;
    int wd;
    bit [31:0] tag_addr;
    longint unsigned planted;
    exp_ev_t e;
    interval = (round < 2) ? 16 : 2 + $urandom_range(10);
    // Values below 2 behave as 2 (register page, CACHE_SCRUB_CTRL).
    if (round == 3) interval = 0;
    sweep = 4 * Sets * ((interval < 2) ? 2 : interval) + 8 * ((interval < 2) ? 2 : interval) + 20;
    scrub_en = 1'b0;
    scrub_interval = 16'(interval);
    ref_m.preload_line(lt);
    ref_m.preload_line(ld);
    fetch(0, lt, fh, err, nm);
    fetch(NumHarts - 1, ld + 32'(word * 8), fh, err, nm);
    fetch(NumHarts - 1, ld + 32'(word * 8), fh, err, nm);
    void'(tb_check(fh && !err, $sformatf("round %0d: line %08h not cached", round, ld)));
    wait_cycles(6);
    peek_set = set_t;
    #100ps;
    wt = way_of(lt);
    peek_set = set_d;
    #100ps;
    wd = way_of(ld);
    void'(tb_check(wt >= 0 && wd >= 0, $sformatf("round %0d: lines not found", round)));
    if (wt < 0 || wd < 0) continue;
    flip_bit(1'b0, wt, set_t, tbit);
    flip_bit(1'b1, wd, set_d * 4 + word, dbit);
    planted = cyc;
    scr_ev_n[0] = 0;
    scr_ev_n[1] = 0;
    // Scrubber off: nothing is found.
    wait_cycles(sweep);
    void'(tb_check(
        scr_ev_n[0] == 0 && scr_ev_n[1] == 0 && events_seen == 0,
        $sformatf(
            "round %0d: scrubber off, %0d events", round, events_seen)
    ));
    tag_addr = lt;
    if (tbit < TagW) tag_addr[5+IdxW+tbit] = ~tag_addr[5+IdxW+tbit];
    e.seen     = 1'b0;
    e.scrub    = 1'b1;
    e.hart     = 0;
    e.sev      = SevCorrectable;
    e.src      = ErrSrcIcacheTag;
    e.addr     = 40'(tag_addr);
    e.syn      = 8'(1 << wt);
    e.syn_mask = 8'hFF;
    e.deadline = cyc + sweep + 10;
    exp_ev.push_back(e);
    e.src      = ErrSrcIcacheData;
    e.addr     = 40'(ld + 32'(word * 8));
    e.syn      = ((dbit < 32 || dbit == 64) ? 8'h01 : 8'h02) | 8'(wd << 4);
    e.syn_mask = 8'hFF;
    exp_ev.push_back(e);
    planted = cyc;
    @(negedge clk);
    scrub_en = 1'b1;
    wait_cycles(sweep + 10);
    void'(tb_check(
        scr_ev_n[0] == 1 && scr_ev_n[1] == 1,
        $sformatf(
            "round %0d (interval %0d): %0d tag and %0d data scrubber events",
            round,
            interval,
            scr_ev_n[0],
            scr_ev_n[1])
    ));
    void'(tb_check(
        scr_ev_cyc[0] - planted <= longint'(sweep) && scr_ev_cyc[1] - planted <= longint'(sweep),
        $sformatf(
            "round %0d: found after %0d and %0d cycles, sweep bound %0d",
            round,
            scr_ev_cyc[0] - planted,
            scr_ev_cyc[1] - planted,
            sweep)
    ));
    check_events_done();
    // Both lines were invalidated: the next fetch misses and refills the memory's data.
    fetch(0, lt, fh, err, nm);
    void'(tb_check(!fh && !err, $sformatf("round %0d: tag-upset line still hit", round)));
    fetch(0, ld + 32'(word * 8), fh, err, nm);
    void'(tb_check(!fh && !err, $sformatf("round %0d: data-upset line still hit", round)));
    fetch(0, ld + 32'(word * 8), fh, err, nm);
    void'(tb_check(fh && !err, $sformatf("round %0d: refetched line not cached", round)));
    events_seen = 0;
  end
  scrub_en = 1'b0;
endtask

int unsigned scr_reads = 0;

always @(posedge clk) begin
  if (rst_n && u_dut.scr_gnt) scr_reads++;
end

task automatic test_icache_scrub_traffic();
  scrub_en       = 1'b1;
  scrub_interval = 16'd0;
  test_icache_random();
  void'(tb_check(
      scr_reads > 4 * Sets, $sformatf("only %0d scrubber reads under traffic", scr_reads)
  ));
  idscp_dv_report::info("tb_icache", $sformatf("%0d scrubber reads under traffic", scr_reads));
endtask
