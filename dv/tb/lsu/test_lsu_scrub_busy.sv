// Directed test lsu_scrub_busy, written from doc/units/lsu.rst ("Background scrubber", bounded
// wait). Eight busy lines (sets 16 to 23 of a page, neither LT's nor LD's set) are cached
// first; then, per round, LD and LT are cached and upset as in lsu_scrub and not touched
// again. Every hart then loads words of the busy lines with a request in every cycle (loads
// only: a store would drop scrubber reads of its set), so the arrays are never idle, and the
// scrubber is turned on. Checks, from the page: each upset is reported as in lsu_scrub (one
// event, requester SrcScrub, the model's syndrome) within the bound under any load,
// (4 * Sets + 2) reads of at most max(INTERVAL, 2) + CacheScrubMaxWait cycles each (a full
// sweep, the read repeated after the first error, and the read of the second upset); a request
// in every cycle of the window; the displaced requests are answered replay (the only replays
// of all-hit loads), at least one and at most one in every max(INTERVAL, 2) +
// CacheScrubMaxWait cycles; every load's value is checked against the model (check_done).
// After the window the next load of LT and of LD reads the line from memory again.
bit                     sb_run = 1'b0;  // keep every hart's queue filled with busy loads
bit                     sb_mon = 1'b0;
bit              [31:0] sb_lines                                                         [8];
int unsigned            sb_idle;
int unsigned            sb_replays;
longint unsigned        sb_last_replay;
longint unsigned        sb_min_gap;

always @(posedge clk) begin
  if (rst_n && sb_run) begin
    for (int h = 0; h < NumHarts; h++) begin
      while (hart_op[h].size() < 4) begin
        hart_op[h].push_back(
            mk(h, LsuLoad, sb_lines[$urandom_range(7)] + 32'($urandom_range(7) * 4), LsuSizeWord, '0
            ));
      end
    end
  end
  if (rst_n && sb_mon) begin
    if (lsu_req_valid !== 1'b1) sb_idle++;
    if (lsu_rsp_valid === 1'b1 && lsu_rsp.replay === 1'b1) begin
      sb_replays++;
      if (sb_last_replay != 0 && cyc - sb_last_replay < sb_min_gap) begin
        sb_min_gap = cyc - sb_last_replay;
      end
      sb_last_replay = cyc;
    end
  end
end

task automatic test_lsu_scrub_busy();
  idscp_secded_model code_m = idscp_secded_model::create(32);
  issue_pct = 100;
  mem_agent.cfg.read_latency = 5;
  // Busy lines, loaded twice each (the second load uses a prefetched line once); the prefetch
  // streams they start end before LD and LT are loaded.
  for (int i = 0; i < 8; i++) sb_lines[i] = 32'h8050_0200 + 32'(i * 32);
  for (int i = 0; i < 8; i++) begin
    hart_op[0].push_back(mk(0, LsuLoad, sb_lines[i], LsuSizeWord, '0));
    hart_op[0].push_back(mk(0, LsuLoad, sb_lines[i] + 4, LsuSizeWord, '0));
  end
  wait_hart_done(0);
  repeat (300) @(posedge clk);
  for (int i = 0; i < 8; i++) begin
    void'(tb_check(scr_way_of(sb_lines[i]) >= 0,
                   $sformatf("busy line %08h not cached", sb_lines[i])));
  end
  for (int round = 0; round < 3; round++) begin
    bit [31:0] lt = 32'h8061_0FE0 + 32'(round * 32'h2000);
    bit [31:0] ld = lt + 32'h1000 - 32'h20 * 32'(1 + round % 3);
    int unsigned set_t = (lt >> 5) % Sets;
    int unsigned set_d = (ld >> 5) % Sets;
    int unsigned k = $urandom_range(7);
    int unsigned cb = $urandom_range(38);
    int unsigned tb = (round == 0) ? ScrTagW + 1 : $urandom_range(ScrTagW - 1);
    int unsigned interval = (round == 0) ? 16 : (round == 1) ? 0 : 2 + $urandom_range(12);
    int unsigned gap = (interval < 2) ? 2 : interval;
    int unsigned per_read = gap + CacheScrubMaxWait;
    int unsigned bound = (4 * Sets + 2) * per_read;
    int wt;
    int wd;
    bit [31:0] tag_addr;
    bit [71:0] code;
    bit [63:0] dec_data;
    bit [7:0] syn;
    bit single;
    bit dbl;
    int unsigned reads_t;
    int unsigned reads_d;
    longint unsigned t0;
    idscp_err_expect x;
    scrub_en       = 1'b0;
    scrub_interval = 16'(interval);
    hart_op[0].push_back(mk(0, LsuLoad, ld + 32'(4 * k), LsuSizeWord, '0));
    wait_hart_done(0);
    repeat (80) @(posedge clk);
    hart_op[0].push_back(mk(0, LsuLoad, lt, LsuSizeWord, '0));
    wait_hart_done(0);
    repeat (40) @(posedge clk);
    wt = scr_way_of(lt);
    wd = scr_way_of(ld);
    void'(tb_check(
        wt >= 0 && wd >= 0, $sformatf("busy round %0d: lines %08h %08h not cached", round, lt, ld)
    ));
    void'(tb_check(
        !(set_t inside {[16 : 23]}) && !(set_d inside {[16 : 23]}),
        $sformatf(
            "busy round %0d: busy sets hold LT or LD", round)
    ));
    if (wt < 0 || wd < 0) continue;
    for (int i = 0; i < 8; i++) begin
      void'(tb_check(
          scr_way_of(
              sb_lines[i]
          ) >= 0,
          $sformatf(
              "busy round %0d: busy line %08h not cached", round, sb_lines[i])
      ));
    end
    code = 72'(scr_code(wd, set_d, k));
    code[cb] = ~code[cb];
    code_m.decode(code, dec_data, syn, single, dbl);
    scr_flip(1'b0, wt, set_t, tb);
    scr_flip(1'b1, wd, set_d, k * 39 + cb);
    tag_addr = {lt[31:5], 5'b0};
    if (tb < ScrTagW) tag_addr[32-ScrTagW+tb] = ~tag_addr[32-ScrTagW+tb];
    // Busy traffic first, then the scrubber.
    sb_run = 1'b1;
    repeat (8) @(posedge clk);
    @(negedge clk);
    sb_idle = 0;
    sb_replays = 0;
    sb_last_replay = 0;
    sb_min_gap = 64'hFFFF_FFFF;
    sb_mon = 1'b1;
    scrub_en = 1'b1;
    t0 = cyc;
    x = err_sb.expect_event(
        ErrSrcDcacheTag,
        SevCorrectable,
        40'(tag_addr),
        bound + 2,
        $sformatf(
            "busy round %0d tag bit %0d", round, tb)
    );
    x.check_requester = 1'b1;
    x.requester = '{kind: SrcScrub, hart: '0};
    x.check_syndrome = 1'b1;
    x.syndrome = 8'(1 << wt);
    x = err_sb.expect_event(
        ErrSrcDcacheData,
        SevCorrectable,
        40'(ld + 32'(4 * k)),
        bound + 2,
        $sformatf(
            "busy round %0d word %0d code bit %0d", round, k, cb)
    );
    x.check_requester = 1'b1;
    x.requester = '{kind: SrcScrub, hart: '0};
    x.check_syndrome = 1'b1;
    x.syndrome = {1'b0, syn[6:0]};
    repeat (bound + 4) @(posedge clk);
    sb_mon = 1'b0;
    sb_run = 1'b0;
    for (int h = 0; h < NumHarts; h++) wait_hart_done(h);
    idscp_dv_report::info("tb_lsu", $sformatf(
                          {
                            "busy round %0d (interval %0d): %0d cycles, %0d without a request, ",
                            "%0d replays, closest %0d apart"
                          },
                          round,
                          interval,
                          cyc - t0,
                          sb_idle,
                          sb_replays,
                          sb_min_gap
                          ));
    void'(tb_check(
        err_sb.pending() == 0,
        $sformatf(
            "busy round %0d (interval %0d): %0d events not seen within %0d cycles",
            round,
            interval,
            err_sb.pending(),
            bound)
    ));
    void'(tb_check(
        sb_idle == 0, $sformatf("busy round %0d: %0d cycles without a request", round, sb_idle)
    ));
    void'(tb_check(
        sb_replays >= 1 && sb_min_gap >= longint'(per_read) &&
            longint'(sb_replays) <= (cyc - t0) / longint'(per_read) + 1,
        $sformatf(
            "busy round %0d: %0d replays, closest %0d apart (bound %0d)",
            round,
            sb_replays,
            sb_min_gap,
            per_read)
    ));
    scrub_en = 1'b0;
    // Both lines were invalidated: the next loads read them from memory again.
    reads_t  = lru_reads(lt);
    reads_d  = lru_reads(ld);
    hart_op[0].push_back(mk(0, LsuLoad, lt, LsuSizeWord, '0));
    hart_op[0].push_back(mk(0, LsuLoad, ld + 32'(4 * k), LsuSizeWord, '0));
    wait_hart_done(0);
    repeat (40) @(posedge clk);
    void'(tb_check(
        lru_reads(
            lt
        ) == reads_t + 1 && lru_reads(
            ld
        ) == reads_d + 1,
        $sformatf(
            "busy round %0d: upset lines not refetched (%0d, %0d reads)",
            round,
            lru_reads(
                lt
            ) - reads_t,
            lru_reads(
                ld
            ) - reads_d)
    ));
  end
endtask
