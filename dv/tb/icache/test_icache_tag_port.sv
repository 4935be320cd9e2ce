// icache_tag_port: each way's metadata write port is arbitrated on its own (unit page,
// "Arrays"): a refill waiting for the port of its way holds up no write to another way. Hart 0
// refills a line into way 0 of a fresh set; the testbench holds the refill's last R beat and
// releases it in the lookup cycle (C1) of a chosen fetch of hart 1, so that hart 0's tag
// validation falls in the cycle of that fetch's metadata write:
//   (a) the fetch hits: no other write; the cycles from the last beat to hart 0's wake are
//       the reference D_A;
//   (b) no refill held; hart 1 misses on a line of a set whose way 0 is valid (victim way 1):
//       the cycles from its C1 to its AR are the reference D_B;
//   (c) as (b), with hart 0's validation of way 0 in the cycle of hart 1's invalidation of way 1:
//       both must keep D_A and D_B;
//   (d) hart 1 fetches a line held in way 1 whose tag word has one bit inverted: the parity
//       invalidation of way 1 is written in the cycle of hart 0's validation of way 0, which
//       must keep D_A (and the tag event is reported).
int unsigned lp_sets[4] = '{2, 3, 4, 5};  // sets whose way 0 the test fills first
bit tp_trig_arm = 1'b0;
bit tp_trig_hold = 1'b0;  // release the held beat in the trigger's C1
int tp_trig_hart = 1;
bit [31:0] tp_trig_addr;
longint unsigned tp_edge = 0;
longint unsigned tp_trig_c1 = 0;  // edge that ends the trigger's C1
longint unsigned tp_rel = 0;  // edge at which the released beat was taken
bit tp_rel_ok = 1'b0;
longint unsigned tp_wake0 = 0;  // first wake of hart 0 after the release
longint unsigned tp_ar1 = 0;  // AR of hart 1

always @(posedge clk) begin
  tp_edge++;
  if (rh_release) begin
    rh_release <= 1'b0;
    tp_rel     <= tp_edge;
    tp_rel_ok  <= rh_held && axi_req.r_ready;
    tp_wake0   <= 0;
  end else if (tp_wake0 == 0 && tp_rel != 0 && ic_wake[0] === 1'b1) begin
    tp_wake0 <= tp_edge;
  end
  if (tp_trig_arm && ic_req_valid && ic_req_ready && ic_req.addr == tp_trig_addr &&
      int'(ic_req.hart) == tp_trig_hart) begin
    tp_trig_arm <= 1'b0;
    tp_trig_c1  <= tp_edge + 1;
    if (tp_trig_hold) rh_release <= 1'b1;
  end
  if (axi_req.ar_valid && axi_rsp.ar_ready && int'(axi_req.ar.id.index) == 1) tp_ar1 <= tp_edge;
end

// Hart 0 fetches la with its last beat held; once held, hart 1 fetches trig (the trigger).
task automatic tp_run(bit [31:0] la, bit hold, bit [31:0] trig);
  bit          fh;
  bit          err;
  int unsigned nm;
  tp_rel    = 0;
  tp_rel_ok = 1'b0;
  tp_wake0  = 0;
  tp_ar1    = 0;
  if (hold) begin
    rh_arm[0] = 1'b1;
    fork
      fetch(0, la, fh, err, nm);
      begin
        while (!rh_held) @(posedge clk);
        repeat (3) @(posedge clk);
        tp_trig_addr = trig;
        tp_trig_hold = 1'b1;
        tp_trig_arm  = 1'b1;
        fetch(1, trig, fh, err, nm);
      end
    join
    void'(tb_check(tp_rel_ok, "the held last beat was not taken in the trigger's C1"));
  end else begin
    tp_trig_addr = trig;
    tp_trig_hold = 1'b0;
    tp_trig_arm  = 1'b1;
    fetch(1, trig, fh, err, nm);
  end
  wait_cycles(8);
endtask

task automatic test_icache_tag_port();
  bit                     fh;
  bit                     err;
  int unsigned            nm;
  longint unsigned        d_a0;
  longint unsigned        d_b0;
  bit              [31:0] base = 32'h80C0_0000;
  bit              [31:0] lp;
  exp_ev_t                e;
  for (int h = 0; h < 4; h++) active[h] = (h < 2);
  for (int h = 0; h < 4; h++) dir_mode[h] = 1'b1;
  mem_agent.cfg.set_backpressure(100);
  mem_agent.cfg.read_latency = 20;
  if (Ways < 2 || NumHarts < 2) begin
    void'(tb_check(1'b0, "icache_tag_port needs two ways and two harts"));
    return;
  end
  for (int s = 0; s < 16; s++) begin
    ref_m.preload_line(base + 32'(s * 32));
    ref_m.preload_line(base + 32'(s * 32) + 32'(WaySpan));
  end
  // Way 0 of sets 2 to 5 valid; set 5 also way 1 (its line + WaySpan).
  foreach (lp_sets[i]) begin
    fetch(1, base + 32'(lp_sets[i] * 32), fh, err, nm);
  end
  fetch(1, base + 32'(5 * 32) + 32'(WaySpan), fh, err, nm);
  // (a) Reference of the validation: the trigger is a hit.
  tp_run(base + 32'(0 * 32), 1'b1, base + 32'(4 * 32));
  d_a0 = tp_wake0 - tp_rel;
  // (b) Reference of the invalidation: no refill held.
  tp_run('0, 1'b0, base + 32'(2 * 32) + 32'(WaySpan));
  d_b0 = tp_ar1 - tp_trig_c1;
  idscp_dv_report::info("icache_tag_port", $sformatf(
                        "references: last beat to wake %0d cycles, C1 to AR %0d cycles", d_a0, d_b0
                        ));
  // (c) Validation of way 0 and invalidation of way 1 in one cycle.
  tp_run(base + 32'(1 * 32), 1'b1, base + 32'(3 * 32) + 32'(WaySpan));
  void'(tb_check(
      tp_wake0 - tp_rel == d_a0,
      $sformatf(
          "(c) validation delayed: last beat to wake %0d cycles, reference %0d",
          tp_wake0 - tp_rel,
          d_a0)
  ));
  void'(tb_check(
      tp_ar1 - tp_trig_c1 == d_b0,
      $sformatf(
          "(c) invalidation of the other way delayed: C1 to AR %0d cycles, reference %0d",
          tp_ar1 - tp_trig_c1,
          d_b0)
  ));
  // (d) Validation of way 0 and a parity invalidation of way 1 in one cycle.
  lp = base + 32'(5 * 32) + 32'(WaySpan);
  peek_set = 5;
  @(posedge clk);
  #100ps;
  void'(tb_check(way_of(lp) == 1, $sformatf("(d) line %08h not in way 1", lp)));
  flip_bit(1'b0, 1, 5, $urandom_range(TagRamW - 1));
  e.src      = ErrSrcIcacheTag;
  e.sev      = SevCorrectable;
  e.addr     = 40'(lp);
  e.hart     = 1;
  e.syn      = 8'h02;
  e.syn_mask = 8'h03;
  e.seen     = 1'b0;
  e.deadline = cyc + 2000;
  exp_ev.push_back(e);
  tp_run(base + 32'(6 * 32), 1'b1, lp);
  void'(tb_check(
      tp_wake0 - tp_rel == d_a0,
      $sformatf(
          "(d) validation delayed by a parity invalidation of the other way: %0d cycles, reference %0d",
          tp_wake0 - tp_rel,
          d_a0)
  ));
  check_events_done();
endtask

