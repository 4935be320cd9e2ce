// icache_errors: AXI4 SLVERR and DECERR on refills (the fetch faults, the line is not kept and
// a retry refetches it), ITCM err and poison, tag and data parity upsets (one correctable event
// of the right source, the line refetched, the data still right), then random traffic that
// includes lines answered with errors.
task automatic test_icache_errors();
  bit                fh;
  bit                err;
  int unsigned       nm;
  bit          [1:0] resps[2] = '{2'b10, 2'b11};
  for (int h = 0; h < 4; h++) active[h] = (h < NumHarts);
  for (int h = 0; h < 4; h++) dir_mode[h] = 1'b1;
  mem_agent.cfg.read_latency = 5;
  // Bus errors on refills.
  foreach (resps[i]) begin
    bit [31:0] line = err_lines[i];
    int        h2 = (NumHarts > 1) ? 1 : 0;
    set_err_line(line, resps[i]);
    fetch(0, line + 8, fh, err, nm);
    void'(tb_check(
        !fh && err && ar_count[line] == 1,
        $sformatf(
            "resp %0d line %08h: first hit %0b err %0b refills %0d, expected 0 1 1",
            resps[i],
            line,
            fh,
            err,
            ar_count[line])
    ));
    fetch(0, line + 8, fh, err, nm);
    void'(tb_check(
        !fh && err && ar_count[line] == 2,
        $sformatf(
            "resp %0d line %08h kept after the error: first hit %0b err %0b refills %0d",
            resps[i],
            line,
            fh,
            err,
            ar_count[line])
    ));
    fetch(h2, line + 16, fh, err, nm);
    void'(tb_check(
        !fh && err && ar_count[line] == 3,
        $sformatf(
            "resp %0d line %08h hart %0d: first hit %0b err %0b refills %0d",
            resps[i],
            line,
            h2,
            fh,
            err,
            ar_count[line])
    ));
    clear_err_lines();
    fetch(0, line + 8, fh, err, nm);
    void'(tb_check(
        !fh && !err && ar_count[line] == 4,
        $sformatf(
            "line %08h after the error was removed: first hit %0b err %0b refills %0d",
            line,
            fh,
            err,
            ar_count[line])
    ));
    fetch(0, line + 24, fh, err, nm);
    void'(tb_check(fh && !err, $sformatf("line %08h not kept after a clean refill", line)));
  end
  // ITCM err and poison (checked per response against what the responder sent).
  tcm_err_pct   = 50;
  tcm_grant_pct = 100;
  for (int i = 0; i < 40; i++) begin
    fetch(i % NumHarts, 32'($urandom_range(Cfg.ItcmBytes / 8 - 1) * 8), fh, err, nm);
  end
  tcm_err_pct   = 0;
  tcm_grant_pct = 70;
  // Parity upsets: 0 tag of the hit way, 1 data of the hit way, 2 tag of another way (an
  // invalid entry when the set holds one line).
  for (int k = 0; k < 18; k++) begin
    int                 h = k % NumHarts;
    int unsigned        kind = k % 3;
    bit          [31:0] line = 32'h8040_0000 + 32'((k * 3 + 1) % Sets * 32);
    bit          [31:0] a = line + 32'($urandom_range(3) * 8);
    int unsigned        set = (a >> 5) % Sets;
    int                 way;
    int unsigned        bit_i;
    exp_ev_t            e;
    ref_m.preload_line(line);
    fetch(h, a, fh, err, nm);
    fetch(h, a, fh, err, nm);
    void'(tb_check(fh && !err, $sformatf("line %08h not cached before the upset", line)));
    peek_set = set;
    @(posedge clk);
    #100ps;
    way = way_of(a);
    void'(tb_check(way >= 0, $sformatf("line %08h in no way of set %0d (tag RAM layout)", a, set)));
    if (way < 0) continue;
    e.addr = 40'(line);
    e.hart = h;
    e.seen = 1'b0;
    e.sev  = SevCorrectable;
    if (kind == 1) begin
      bit_i      = $urandom_range(DataRamW - 1);
      e.src      = ErrSrcIcacheData;
      e.syn      = 8'((bit_i < 32 || bit_i == 64) ? 1 : 2) | 8'(way << 4);
      e.syn_mask = 8'h13;
      flip_bit(1'b1, way, set * 4 + ((a >> 3) % 4), bit_i);
    end else begin
      if (kind == 2) way = (Ways > 1) ? 1 - way : way;
      bit_i      = $urandom_range(TagRamW - 1);
      e.src      = ErrSrcIcacheTag;
      e.syn      = 8'(1 << way);
      e.syn_mask = 8'h03;
      flip_bit(1'b0, way, set, bit_i);
    end
    idscp_dv_report::info("icache_errors", $sformatf(
                          "upset %0d: %s bit %0d of way %0d, line %08h (hit way %0d) hart %0d",
                          k,
                          (kind == 1) ? "data" : "tag",
                          bit_i,
                          way,
                          line,
                          way_of(
                              a
                          ),
                          h
                          ));
    e.deadline = cyc + 200;
    exp_ev.push_back(e);
    fetch(h, a, fh, err, nm);
    if (kind != 2 || Ways == 1) begin
      void'(tb_check(
          !fh && !err,
          $sformatf(
              "upset kind %0d way %0d bit %0d of line %08h: first hit %0b err %0b, expected a miss",
              kind,
              way,
              bit_i,
              line,
              fh,
              err)
      ));
    end
    fetch(h, a, fh, err, nm);
    void'(tb_check(fh && !err, $sformatf("line %08h not cached again after the upset", line)));
    wait_cycles(4);
    check_events_done();
  end
  // Random traffic with lines that always fail (invalidated first: the lines of the directed
  // part are cached with good data now).
  inv_pulse = 1'b1;
  wait_cycles(Sets + 8);
  for (int i = 0; i < err_lines.size(); i++) set_err_line(err_lines[i], resps[i%2]);
  for (int h = 0; h < 4; h++) dir_mode[h] = 1'b0;
  p_errline      = 5;
  tcm_err_pct    = 10;
  spec_issue_pct = 10;
  mem_agent.cfg.set_backpressure(70);
  begin
    int unsigned n_target;
    if (!$value$plusargs("reqs=%d", n_target)) n_target = 8000;
    n_target += n_rsp;
    while (n_rsp < n_target) @(posedge clk);
  end
endtask
