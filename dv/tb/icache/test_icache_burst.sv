// icache_burst: refill bursts that violate RLAST or carry RUSER poison (unit page, "Refill").
// A burst ending before its fourth beat or running past it, or a beat with the poison bit,
// fails the refill: the hart's retry is answered hit = 1, err = 1 (instruction access fault),
// the line is not kept, and the next fetch refills it with memory data. A length violation
// raises one uncorrectable ErrSrcBusRead event on the refill port (syndrome bit 0 short, bit 1
// long) with the line and the hart; poison raises none here (the AXI4 manager reports it).
// Then random traffic with such bursts on random harts.
task automatic test_icache_burst();
  bit          fh;
  bit          err;
  int unsigned nm;
  for (int h = 0; h < 4; h++) active[h] = (h < NumHarts);
  for (int h = 0; h < 4; h++) dir_mode[h] = 1'b1;
  mem_agent.cfg.read_latency = 5;
  for (int k = 0; k < 18; k++) begin
    int                 h = k % NumHarts;
    mg_mode_e           mode = mg_mode_e'(1 + (k % 3));
    bit          [31:0] line = 32'h8090_0000 + 32'(k * 32);
    int unsigned        refills;
    exp_ev_t            e;
    ref_m.preload_line(line);
    mg_poison_beat = $urandom_range(3);
    mg_mode[h] = mode;
    if (mode != MgPoison) begin
      e.src      = ErrSrcBusRead;
      e.sev      = SevUncorrectable;
      e.addr     = 40'(line);
      e.hart     = h;
      e.seen     = 1'b0;
      e.syn      = (mode == MgShort) ? 8'h01 : 8'h02;
      e.syn_mask = 8'hFF;
      e.deadline = cyc + 400;
      exp_ev.push_back(e);
    end
    ref_m.err_line[line] = 2'b10;
    fetch(h, line + 8, fh, err, nm);
    void'(tb_check(
        !fh && err,
        $sformatf(
            "burst %0d mode %s: first hit %0b err %0b, expected a fault", k, mode.name(), fh, err)
    ));
    ref_m.err_line.delete(line);
    refills = ar_count[line];
    fetch(h, line + 16, fh, err, nm);
    void'(tb_check(
        !fh && !err && ar_count[line] == refills + 1,
        $sformatf(
            "burst %0d after the fault: first hit %0b err %0b refills %0d",
            k,
            fh,
            err,
            ar_count[line] - refills)
    ));
    fetch(h, line + 24, fh, err, nm);
    void'(tb_check(fh && !err, $sformatf("burst %0d: line not kept after a clean refill", k)));
    wait_cycles(4);
    check_events_done();
  end
  void'(tb_check(mg_done == 18, $sformatf("%0d bursts modified, 18 expected", mg_done)));
endtask
