// icache_inject: error injection (error management unit page, "Error injection"; unit page,
// "Error injection"). An armed injection inverts bit_a (and bit_b with double_err) of the next
// word written into its array: the tag word {parity, valid, tag} of the next line fill, or the
// data word {parity 63:32, parity 31:0, data} of the next refill beat; inj_done pulses once and
// the testbench clears arm as the injection register does. Expected, for a fresh line fetched at
// its first word: a tag bit inside the word gives one correctable tag event and a refetch; a
// data bit gives one data event with the failing half (both halves for two bits in different
// halves) and a refetch; a bit past the word changes nothing. Then a tag and a data upset in one
// lookup (two ways) give both events.
int unsigned inj_done_seen[2];

always @(posedge clk) begin
  for (int k = 0; k < 2; k++) begin
    if (rst_n && inj_done[k] === 1'b1) begin
      inj_done_seen[k]++;
      inj[k].arm <= 1'b0;
    end
  end
end

task automatic test_icache_inject();
  bit          fh;
  bit          err;
  int unsigned nm;
  for (int h = 0; h < 4; h++) active[h] = (h < NumHarts);
  for (int h = 0; h < 4; h++) dir_mode[h] = 1'b1;
  mem_agent.cfg.read_latency = 6;
  for (int k = 0; k < 24; k++) begin
    int h = k % NumHarts;
    bit is_data = (k % 2 == 1);
    int unsigned width = is_data ? DataRamW : TagRamW;
    bit [31:0] line = 32'h8070_0000 + 32'(k * 32);
    bit past = (k % 6 == 4 || k % 6 == 5);
    bit dbl = is_data && (k % 4 == 3) && !past;
    int unsigned bit_a = past ? width + $urandom_range(127 - width) : $urandom_range(width - 1);
    int unsigned bit_b = 0;
    int unsigned done_before = inj_done_seen[is_data];
    exp_ev_t e;
    if (dbl) begin
      bit_a = $urandom_range(31);
      bit_b = 32 + $urandom_range(31);
    end
    ref_m.preload_line(line);
    @(negedge clk);
    inj[is_data] = '{arm: 1'b1, double_err: dbl, bit_a: 7'(bit_a), bit_b: 7'(bit_b)};
    e.addr       = 40'(line);
    e.hart       = h;
    e.seen       = 1'b0;
    e.sev        = SevCorrectable;
    e.deadline   = cyc + 400;
    if (!past) begin
      if (is_data) begin
        e.src      = ErrSrcIcacheData;
        e.syn      = dbl ? 8'h03 : ((bit_a < 32 || bit_a == 64) ? 8'h01 : 8'h02);
        e.syn_mask = 8'h03;
      end else begin
        e.src      = ErrSrcIcacheTag;
        e.syn      = 8'h00;
        e.syn_mask = 8'h00;
      end
      exp_ev.push_back(e);
    end
    fetch(h, line, fh, err, nm);
    void'(tb_check(
        !fh && !err && (past ? nm == 1 : nm >= 2),
        $sformatf(
            "injection %0d (%s bit %0d%s): first hit %0b err %0b misses %0d",
            k,
            is_data ? "data" : "tag",
            bit_a,
            past ? ", past the word" : "",
            fh,
            err,
            nm)
    ));
    fetch(h, line, fh, err, nm);
    void'(tb_check(fh && !err, $sformatf("injection %0d: line %08h not cached after it", k, line)));
    wait_cycles(4);
    void'(tb_check(
        inj_done_seen[is_data] == done_before + 1 && !inj[is_data].arm,
        $sformatf(
            "injection %0d: %0d done pulses, arm %0b",
            k,
            inj_done_seen[is_data] - done_before,
            inj[is_data].arm)
    ));
    check_events_done();
  end
  // A tag upset in one way and a data upset in the hit way, found by one lookup.
  if (Ways > 1) begin
    for (int k = 0; k < 6; k++) begin
      int                 h = k % NumHarts;
      int unsigned        set = (k * 5 + 101) % Sets;  // sets no earlier line used
      bit          [31:0] line_p = 32'h8080_0000 + 32'(set * 32);
      bit          [31:0] line_q = line_p + 32'(WaySpan);
      int                 way_p;
      int unsigned        bit_d = $urandom_range(63);
      exp_ev_t            e;
      ref_m.preload_line(line_p);
      ref_m.preload_line(line_q);
      fetch(h, line_p, fh, err, nm);
      fetch(h, line_q, fh, err, nm);
      fetch(h, line_p, fh, err, nm);
      fetch(h, line_q, fh, err, nm);
      void'(tb_check(fh && !err, "two lines of one set not both cached"));
      peek_set = set;
      @(posedge clk);
      #100ps;
      way_p = way_of(line_p);
      void'(tb_check(way_p >= 0 && way_of(line_q) == 1 - way_p, "lines not in the two ways"));
      if (way_p < 0) continue;
      flip_bit(1'b1, way_p, set * 4, bit_d);
      flip_bit(1'b0, 1 - way_p, set, $urandom_range(TagRamW - 1));
      e.addr     = 40'(line_p);
      e.hart     = h;
      e.seen     = 1'b0;
      e.sev      = SevCorrectable;
      e.deadline = cyc + 400;
      e.src      = ErrSrcIcacheData;
      e.syn      = ((bit_d < 32) ? 8'h01 : 8'h02) | 8'(way_p << 4);
      e.syn_mask = 8'h13;
      exp_ev.push_back(e);
      e.src      = ErrSrcIcacheTag;
      e.syn      = 8'(1 << (1 - way_p));
      e.syn_mask = 8'h03;
      exp_ev.push_back(e);
      fetch(h, line_p, fh, err, nm);
      void'(tb_check(!fh && !err, "tag and data upset in one lookup: expected a miss"));
      fetch(h, line_p, fh, err, nm);
      void'(tb_check(fh && !err, "line not cached again after the two upsets"));
      wait_cycles(4);
      check_events_done();
    end
  end
endtask
