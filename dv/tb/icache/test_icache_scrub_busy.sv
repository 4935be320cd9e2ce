// icache_scrub_busy: the scrubber's bounded wait (unit page, "Background scrubber" and
// "Front-end port timing"). Per round, two lines LT and LD are cached and then not fetched
// again; one bit of LT's tag word and one bit of a data word of LD are inverted. Eight other
// lines (busy lines, in sets that are neither LT's nor LD's) are cached, and from then on every
// hart fetches them with a request in every cycle, so the RAMs are never idle. The scrubber is
// then turned on. Checks, from the page: each upset is reported as in icache_scrub (one event,
// requester SrcScrub) within the bound under any load, (4 * Sets + 2) reads of at most
// max(INTERVAL, 2) + CacheScrubMaxWait cycles each (a full sweep, the read repeated after the
// first error, and the read of the second upset); the port is requested in every cycle of the
// window; ready is low for single cycles only, at most once in every
// max(INTERVAL, 2) + CacheScrubMaxWait cycles, and at least once (the scrubber can only read
// in such a cycle); every fetch answer is checked against the reference model (driver). After
// the window LT and LD miss once and then hit with the memory's data.
bit              busy_mon = 1'b0;
int unsigned     busy_idle;  // cycles of the window without a request
int unsigned     busy_stolen;  // cycles with a request and ready low
int unsigned     busy_two_low;  // two not-ready cycles in a row
bit              busy_prev_low;
longint unsigned busy_last_low;
longint unsigned busy_min_gap;  // fewest cycles between two not-ready cycles

always @(posedge clk) begin
  if (rst_n && busy_mon) begin
    if (ic_req_valid !== 1'b1) busy_idle++;
    if (ic_req_ready !== 1'b1) begin
      if (busy_prev_low) busy_two_low++;
      if (ic_req_valid === 1'b1) busy_stolen++;
      if (busy_last_low != 0 && cyc - busy_last_low < busy_min_gap) begin
        busy_min_gap = cyc - busy_last_low;
      end
      busy_last_low = cyc;
    end
    busy_prev_low = (ic_req_ready !== 1'b1);
  end
end

task automatic test_icache_scrub_busy();
  bit          fh;
  bit          err;
  int unsigned nm;
  for (int h = 0; h < 4; h++) active[h] = (h < NumHarts);
  for (int h = 0; h < 4; h++) dir_mode[h] = 1'b1;
  mem_agent.cfg.read_latency = 4;
  p_itcm                     = 0;
  p_bad                      = 0;
  p_errline                  = 0;
  spec_issue_pct             = 0;
  for (int round = 0; round < 3; round++) begin
    int unsigned set_t = (round * 41 + 7) % Sets;
    int unsigned set_d = (set_t + 9 + round * 3) % Sets;
    int unsigned word = (round + 1) % 4;
    bit [31:0] lt = 32'h80A0_0000 + 32'(round * 4 * WaySpan) + 32'(set_t * 32);
    bit [31:0] ld = 32'h80A0_0000 + 32'(round * 4 * WaySpan + WaySpan) + 32'(set_d * 32);
    int unsigned tbit = (round == 0) ? TagW + 1 : $urandom_range(TagW - 1);
    int unsigned dbit = (round == 1) ? 65 : $urandom_range(63);
    int unsigned interval = (round == 0) ? 16 : (round == 1) ? 0 : 2 + $urandom_range(10);
    int unsigned gap = (interval < 2) ? 2 : interval;
    int unsigned per_read = gap + CacheScrubMaxWait;
    int unsigned bound = (4 * Sets + 2) * per_read;
    int wt;
    int wd;
    bit [31:0] tag_addr;
    longint unsigned planted;
    longint unsigned t0;
    exp_ev_t e;
    scrub_en       = 1'b0;
    scrub_interval = 16'(interval);
    ref_m.preload_line(lt);
    ref_m.preload_line(ld);
    fetch(0, lt, fh, err, nm);
    fetch(NumHarts - 1, ld + 32'(word * 8), fh, err, nm);
    // Busy lines: eight sets after LT's, LD's skipped, in the way span above LT's and LD's.
    busy_lines.delete();
    for (int unsigned k = 1; busy_lines.size() < 8; k++) begin
      int unsigned s = (set_t + k) % Sets;
      if (s == set_d) continue;
      busy_lines.push_back(32'h80A0_0000 + 32'(round * 4 * WaySpan + 2 * WaySpan) + 32'(s * 32));
      ref_m.preload_line(busy_lines[$]);
    end
    foreach (busy_lines[i]) begin
      fetch(i % NumHarts, busy_lines[i], fh, err, nm);
      fetch(i % NumHarts, busy_lines[i], fh, err, nm);
      void'(tb_check(
          fh && !err, $sformatf("round %0d: busy line %08h not cached", round, busy_lines[i])
      ));
    end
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
    e.deadline = cyc + bound + 10;
    exp_ev.push_back(e);
    e.src      = ErrSrcIcacheData;
    e.addr     = 40'(ld + 32'(word * 8));
    e.syn      = ((dbit < 32 || dbit == 64) ? 8'h01 : 8'h02) | 8'(wd << 4);
    e.syn_mask = 8'hFF;
    exp_ev.push_back(e);
    scr_ev_n[0] = 0;
    scr_ev_n[1] = 0;
    // Every hart fetches the busy lines, one request in every cycle.
    @(negedge clk);
    issue_pct = 100;
    retry_same_pct = 0;
    for (int h = 0; h < NumHarts; h++) begin
      cur_valid[h] = 1'b0;
      dir_mode[h]  = 1'b0;
    end
    wait_cycles(4);
    @(negedge clk);
    busy_idle     = 0;
    busy_stolen   = 0;
    busy_two_low  = 0;
    busy_prev_low = 1'b0;
    busy_last_low = 0;
    busy_min_gap  = 64'hFFFF_FFFF;
    busy_mon      = 1'b1;
    scrub_en      = 1'b1;
    planted       = cyc;
    t0            = cyc;
    wait_cycles(bound + 10);
    busy_mon = 1'b0;
    // Back to directed fetches; no hart waits (every busy fetch hits).
    @(negedge clk);
    for (int h = 0; h < NumHarts; h++) begin
      dir_mode[h]  = 1'b1;
      cur_valid[h] = 1'b0;
    end
    issue_pct = 90;
    wait_cycles(4);
    idscp_dv_report::info("tb_icache", $sformatf(
                          {
                            "round %0d (interval %0d): %0d cycles, %0d without a request, %0d ",
                            "not ready, closest %0d apart; events after %0d and %0d cycles"
                          },
                          round,
                          interval,
                          cyc - t0,
                          busy_idle,
                          busy_stolen,
                          busy_min_gap,
                          scr_ev_cyc[0] - planted,
                          scr_ev_cyc[1] - planted
                          ));
    void'(tb_check(
        busy_idle == 0, $sformatf("round %0d: %0d cycles without a request", round, busy_idle)
    ));
    void'(tb_check(
        busy_two_low == 0,
        $sformatf(
            "round %0d: ready low in %0d cycles in a row", round, busy_two_low)
    ));
    void'(tb_check(
        busy_stolen >= 1 && busy_min_gap >= per_read && busy_stolen <= (cyc - t0) / per_read + 1,
        $sformatf(
            "round %0d: %0d not-ready cycles, closest %0d apart (bound %0d)",
            round,
            busy_stolen,
            busy_min_gap,
            per_read)
    ));
    void'(tb_check(
        scr_ev_n[0] == 1 && scr_ev_n[1] == 1,
        $sformatf(
            "round %0d: %0d tag and %0d data scrubber events under load",
            round,
            scr_ev_n[0],
            scr_ev_n[1])
    ));
    void'(tb_check(
        scr_ev_cyc[0] - planted <= longint'(bound) && scr_ev_cyc[1] - planted <= longint'(bound),
        $sformatf(
            "round %0d: found after %0d and %0d cycles, bound %0d",
            round,
            scr_ev_cyc[0] - planted,
            scr_ev_cyc[1] - planted,
            bound)
    ));
    check_events_done();
    // Both lines were invalidated: the next fetch misses and refills the memory's data.
    scrub_en = 1'b0;
    fetch(0, lt, fh, err, nm);
    void'(tb_check(!fh && !err, $sformatf("round %0d: tag-upset line still hit", round)));
    fetch(0, ld + 32'(word * 8), fh, err, nm);
    void'(tb_check(!fh && !err, $sformatf("round %0d: data-upset line still hit", round)));
    fetch(0, ld + 32'(word * 8), fh, err, nm);
    void'(tb_check(fh && !err, $sformatf("round %0d: refetched line not cached", round)));
    events_seen = 0;
  end
  busy_lines.delete();
endtask
