// icache_perr_both: a tag parity error and a data parity error found by one lookup are both
// logged (unit page, "Errors": each on its own port, in the same cycle). In 8 sets, lines P and
// Q are cached in the two ways; one bit of P's data word (a data bit or one of its two parity
// bits) and one bit of Q's tag word are inverted; the next fetch of that word of P must raise
// the data event (failing half, way of P) and the tag event (way of Q) in one cycle, answer
// hit = 0 and then hit with the memory's data. A tag error makes its way invalid, so only
// another way can give a data error in the same lookup: the test needs two ways.
longint unsigned pb_cyc[2];
int unsigned pb_n[2];

always @(posedge clk) begin
  for (int p = 0; p < 2; p++) begin
    if (rst_n && err_ev[p].valid) begin
      pb_cyc[p] = cyc;
      pb_n[p]++;
    end
  end
end

task automatic test_icache_perr_both();
  bit          fh;
  bit          err;
  int unsigned nm;
  for (int h = 0; h < 4; h++) active[h] = (h < NumHarts);
  for (int h = 0; h < 4; h++) dir_mode[h] = 1'b1;
  mem_agent.cfg.read_latency = 5;
  if (Ways < 2) begin
    void'(tb_check(1'b0, "icache_perr_both needs two ways"));
    return;
  end
  for (int k = 0; k < 8; k++) begin
    int                 h = k % NumHarts;
    int unsigned        set = (k * 13 + 40) % Sets;
    int unsigned        word = k % 4;
    bit          [31:0] lp = 32'h80E0_0000 + 32'(set * 32);
    bit          [31:0] lq = lp + 32'(WaySpan);
    int                 wp;
    int unsigned        bit_d = (k % 4 == 1) ? 64 + (k / 4) : $urandom_range(63);
    exp_ev_t            e;
    ref_m.preload_line(lp);
    ref_m.preload_line(lq);
    // k odd: Q first, so P takes the other way than for k even.
    if (k % 2 == 1) fetch(h, lq, fh, err, nm);
    fetch(h, lp, fh, err, nm);
    fetch(h, lq, fh, err, nm);
    fetch(h, lp + 32'(word * 8), fh, err, nm);
    void'(tb_check(fh && !err, $sformatf("set %0d: P not cached", set)));
    peek_set = set;
    @(posedge clk);
    #100ps;
    wp = way_of(lp);
    void'(tb_check(
        wp >= 0 && way_of(lq) == 1 - wp, $sformatf("set %0d: P and Q not in two ways", set)
    ));
    if (wp < 0) continue;
    flip_bit(1'b1, wp, set * 4 + word, bit_d);
    flip_bit(1'b0, 1 - wp, set, $urandom_range(TagRamW - 1));
    e.addr     = 40'(lp);
    e.hart     = h;
    e.seen     = 1'b0;
    e.sev      = SevCorrectable;
    e.deadline = cyc + 400;
    e.src      = ErrSrcIcacheData;
    e.syn      = ((bit_d < 32 || bit_d == 64) ? 8'h01 : 8'h02) | 8'(wp << 4);
    e.syn_mask = 8'h13;
    exp_ev.push_back(e);
    e.src      = ErrSrcIcacheTag;
    e.syn      = 8'(1 << (1 - wp));
    e.syn_mask = 8'h03;
    exp_ev.push_back(e);
    pb_n[0] = 0;
    pb_n[1] = 0;
    fetch(h, lp + 32'(word * 8), fh, err, nm);
    void'(tb_check(
        !fh && !err, $sformatf("set %0d: two upsets in one lookup, first hit %0b", set, fh)
    ));
    wait_cycles(4);
    void'(tb_check(
        pb_n[0] == 1 && pb_n[1] == 1 && pb_cyc[0] == pb_cyc[1],
        $sformatf(
            "set %0d: %0d tag and %0d data events, cycles %0d and %0d",
            set,
            pb_n[0],
            pb_n[1],
            pb_cyc[0],
            pb_cyc[1])
    ));
    check_events_done();
  end
endtask
