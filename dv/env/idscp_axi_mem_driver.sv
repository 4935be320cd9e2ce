// Responder of the AXI4 memory agent: a sparse memory behind the design's manager port.
//
// One process samples the handshakes at each rising edge and drives the next cycle's ready and
// response signals with non-blocking assignments. AW and W are matched in order (W beats may
// come before their AW); a write is applied to memory when its last beat and AW are both in,
// and its B is due write_latency cycles later. An AR's first R beat is due read_latency cycles
// after acceptance; the read data is taken from memory when the burst starts. Due responses
// are returned in order per ID and, with reorder set, in random order across IDs; a read
// burst is returned whole before the next one starts. Errors come from the configuration's
// address ranges, and cfg.hold_r holds back the reads of one ID (cfg.hold_r_id) while set.
// WLAST placement and the strobes of narrow writes are checked here.
// With cfg.hostile set (idscp_axi_mem_hostile, +axi_hostile) the hostile_* methods change
// these choices to the least convenient legal ones: read data sampled at AR acceptance, writes
// applied at their B handshake, random extra latency, stall runs on every channel and R bursts
// of different IDs interleaved. A testbench may hold a chosen burst after its first beat while
// other IDs' bursts go on (r_hold_ids, r_held; friendly mode only).
class idscp_axi_mem_driver extends idscp_dv_driver #(idscp_axi_txn);

  virtual idscp_axi_if vif;
  idscp_axi_mem_cfg cfg;
  idscp_dv_sparse_mem mem;

  longint unsigned cycle = 0;
  idscp_axi_txn aw_wait[$];  // AW accepted, data not complete, in AW order
  bit [63:0] wbuf_data[$];  // W beats not yet matched to an AW
  bit [7:0] wbuf_strb[$];
  bit wbuf_last[$];
  idscp_axi_txn b_pend[$];  // writes waiting for their B
  idscp_axi_txn r_pend[$];  // reads waiting for their R burst
  idscp_axi_txn b_cur;  // B being presented
  idscp_axi_txn r_cur;  // read burst being returned
  int unsigned r_beat;
  bit r_showing;  // an R beat is on the bus
  int unsigned writes_open = 0;
  int unsigned reads_open = 0;
  int unsigned writes_done = 0;
  int unsigned reads_done = 0;
  int unsigned protocol_errors = 0;
  // Hostile mode: R bursts started and not finished (interleaved), with their next beat.
  idscp_axi_txn r_open[$];
  int unsigned r_open_beat[$];
  int r_open_idx;  // entry of r_open whose beat is on the bus
  // Mid-burst hold, a testbench's stimulus (friendly mode only): at the handshake of the
  // first beat of a burst of more than one beat whose ID is set in r_hold_ids, the burst is
  // parked (r_parked), r_held is set and r_hold_ids cleared. While r_held is set the parked
  // burst presents no beat and other IDs' bursts go on (AXI4 lets a responder space the beats
  // of a burst as it likes and interleave the read data of different IDs); no later burst of
  // the parked burst's ID starts. Once the testbench clears r_held, the parked burst resumes
  // when no other burst is on the bus.
  bit [255:0] r_hold_ids = '0;
  bit r_held = 1'b0;
  bit [7:0] r_held_id = '0;
  int unsigned r_holds = 0;
  idscp_axi_txn r_parked;
  int unsigned r_parked_beat;

  function new(string name, virtual idscp_axi_if vif, idscp_axi_mem_cfg cfg,
               idscp_dv_sparse_mem mem);
    super.new(name);
    this.vif = vif;
    this.cfg = cfg;
    this.mem = mem;
  endfunction

  function bit chance(int unsigned pct);
    if (pct >= 100) return 1'b1;
    return ($urandom_range(99) < pct);
  endfunction

  function void proto_error(string msg);
    protocol_errors++;
    idscp_dv_report::error(name, {"[ASSERT FAILED] AXI protocol: ", msg});
  endfunction

  task drive_idle();
    vif.aw_ready <= 1'b0;
    vif.w_ready  <= 1'b0;
    vif.ar_ready <= 1'b0;
    vif.b_valid  <= 1'b0;
    vif.b_id     <= '0;
    vif.b_resp   <= '0;
    vif.r_valid  <= 1'b0;
    vif.r_id     <= '0;
    vif.r_data   <= '0;
    vif.r_resp   <= '0;
    vif.r_last   <= 1'b0;
  endtask

  function void reset_state();
    aw_wait.delete();
    wbuf_data.delete();
    wbuf_strb.delete();
    wbuf_last.delete();
    b_pend.delete();
    r_pend.delete();
    r_open.delete();
    r_open_beat.delete();
    b_cur       = null;
    r_cur       = null;
    r_showing   = 1'b0;
    r_held      = 1'b0;
    r_parked    = null;
    writes_open = 0;
    reads_open  = 0;
  endfunction

  // Applies a complete write to memory and queues its B.
  function void complete_write(idscp_axi_txn t);
    bit [63:0] addrs[$];
    bit [1:0] err;
    bit [1:0] beat_err;
    bit [1:0] first_beat_err = 2'b00;
    for (int unsigned i = 0; i < t.num_beats(); i++) begin
      addrs.push_back(idscp_axi_util::beat_addr(t.addr, t.size, t.len, t.burst, i));
    end
    err = cfg.txn_error(addrs, 1'b1);
    for (int unsigned i = 0; i < t.num_beats(); i++) begin
      bit [7:0] lanes = idscp_axi_util::lane_mask(addrs[i], t.size, cfg.data_bytes);
      if (t.last[i] != (i == t.num_beats() - 1)) begin
        proto_error(
            $sformatf(
            "WLAST=%0d on beat %0d of %0d (%s)", t.last[i], i, t.num_beats(), t.convert2string()));
      end
      if ((t.strb[i] & ~lanes) != 0) begin
        proto_error($sformatf(
                    "WSTRB %0h outside the lanes %0h of beat %0d (%s)",
                    t.strb[i],
                    lanes,
                    i,
                    t.convert2string()
                    ));
      end
      beat_err = cfg.beat_error(addrs[i], 1'b1);
      if (beat_err != 0 && first_beat_err == 0) first_beat_err = beat_err;
    end
    if (hostile_write_at_b()) begin
      cfg.hostile.deferred_writes++;
    end else begin
      apply_write(t, addrs, err);
    end
    if (err == 0) err = first_beat_err;
    t.resp.delete();
    t.resp.push_back(err);
    t.due_cycle = cycle + 64'(cfg.write_latency) + hostile_extra_latency();
    b_pend.push_back(t);
  endfunction

  // Writes the beats of a write to memory, except where an error range answers.
  function void apply_write(idscp_axi_txn t, bit [63:0] addrs[$], bit [1:0] txn_err);
    for (int unsigned i = 0; i < t.num_beats(); i++) begin
      if (txn_err == 0 && cfg.beat_error(addrs[i], 1'b1) == 0) begin
        mem.write(idscp_axi_util::bus_word(addrs[i], cfg.data_bytes), t.data[i], t.strb[i],
                  cfg.data_bytes);
      end
    end
  endfunction

  // Index of a due response to present, or -1: the oldest of its ID, random across IDs; none
  // of ID blocked_id (an unfinished burst of that ID is parked).
  function int pick(ref idscp_axi_txn q[$], input int blocked_id = -1);
    int cand[$];
    for (int i = 0; i < q.size(); i++) begin
      bit older_same_id = 1'b0;
      for (int j = 0; j < i; j++) begin
        if (q[j].id == q[i].id) older_same_id = 1'b1;
      end
      if (!older_same_id && int'(q[i].id) != blocked_id && q[i].due_cycle <= cycle &&
          !(!q[i].is_write && cfg.hold_r && q[i].id == cfg.hold_r_id)) begin
        cand.push_back(i);
      end
      if (!cfg.reorder) break;
    end
    if (cand.size() == 0) return -1;
    return cand[$urandom_range(cand.size()-1)];
  endfunction

  // Read data and responses of a burst, taken from memory when it starts.
  function void fill_read(idscp_axi_txn t);
    bit [63:0] addrs[$];
    bit [ 1:0] err;
    for (int unsigned i = 0; i < t.num_beats(); i++) begin
      addrs.push_back(idscp_axi_util::beat_addr(t.addr, t.size, t.len, t.burst, i));
    end
    err = cfg.txn_error(addrs, 1'b0);
    t.data.delete();
    t.resp.delete();
    for (int unsigned i = 0; i < t.num_beats(); i++) begin
      bit [63:0] word = mem.read(
          idscp_axi_util::bus_word(addrs[i], cfg.data_bytes), cfg.data_bytes
      );
      bit [1:0] beat_err = cfg.beat_error(addrs[i], 1'b0);
      if (beat_err != 0) word = ~word;
      t.data.push_back(word);
      t.resp.push_back(err != 0 ? err : beat_err);
    end
  endfunction

  task sample ();
    idscp_axi_txn t;
    if (vif.aw_valid && vif.aw_ready) begin
      t              = new();
      t.is_write     = 1'b1;
      t.id           = vif.aw_id;
      t.addr         = vif.aw_addr;
      t.len          = vif.aw_len;
      t.size         = vif.aw_size;
      t.burst        = vif.aw_burst;
      t.data_bytes   = cfg.data_bytes;
      t.accept_cycle = cycle;
      aw_wait.push_back(t);
      writes_open++;
    end
    if (vif.w_valid && vif.w_ready) begin
      wbuf_data.push_back(vif.w_data);
      wbuf_strb.push_back(vif.w_strb);
      wbuf_last.push_back(vif.w_last);
    end
    while (aw_wait.size() > 0 && wbuf_data.size() > 0) begin
      t = aw_wait[0];
      t.data.push_back(wbuf_data.pop_front());
      t.strb.push_back(wbuf_strb.pop_front());
      t.last.push_back(wbuf_last.pop_front());
      if (t.last[$] && t.data.size() < t.num_beats()) begin
        proto_error(
            $sformatf(
            "WLAST on beat %0d of %0d (%s)", t.data.size() - 1, t.num_beats(), t.convert2string()));
      end
      if (t.data.size() == t.num_beats()) begin
        void'(aw_wait.pop_front());
        complete_write(t);
      end
    end
    if (vif.ar_valid && vif.ar_ready) begin
      t              = new();
      t.is_write     = 1'b0;
      t.id           = vif.ar_id;
      t.addr         = vif.ar_addr;
      t.len          = vif.ar_len;
      t.size         = vif.ar_size;
      t.burst        = vif.ar_burst;
      t.data_bytes   = cfg.data_bytes;
      t.accept_cycle = cycle;
      t.due_cycle    = cycle + 64'(cfg.read_latency) + hostile_extra_latency();
      hostile_read_accepted(t);
      r_pend.push_back(t);
      reads_open++;
    end
    if (vif.b_valid && vif.b_ready) begin
      hostile_write_b_done(b_cur);
      b_cur = null;
      writes_open--;
      writes_done++;
    end
    if (vif.r_valid && vif.r_ready && hostile_interleave()) begin
      hostile_r_beat_done();
    end else if (vif.r_valid && vif.r_ready) begin
      r_showing = 1'b0;
      r_beat++;
      if (r_beat == 1 && r_cur.num_beats() > 1 && r_hold_ids[r_cur.id]) begin
        r_held        = 1'b1;
        r_held_id     = r_cur.id;
        r_hold_ids    = '0;
        r_parked      = r_cur;
        r_parked_beat = r_beat;
        r_cur         = null;
        r_holds++;
      end else if (r_beat == r_cur.num_beats()) begin
        r_cur = null;
        reads_open--;
        reads_done++;
      end
    end
  endtask

  task drive();
    int idx;
    vif.aw_ready <= (writes_open < cfg.max_outstanding) && chance(
        cfg.aw_ready_pct
    ) && !hostile_stall(
        idscp_axi_mem_hostile::ChAw
    );
    vif.w_ready <= chance(cfg.w_ready_pct) && !hostile_stall(idscp_axi_mem_hostile::ChW);
    vif.ar_ready <= (reads_open < cfg.max_outstanding) && chance(
        cfg.ar_ready_pct
    ) && !hostile_stall(
        idscp_axi_mem_hostile::ChAr
    );
    // Write responses.
    if (b_cur == null && chance(
            cfg.b_valid_pct
        ) && !hostile_stall(
            idscp_axi_mem_hostile::ChB
        )) begin
      idx = pick(b_pend);
      if (idx >= 0) begin
        b_cur = b_pend[idx];
        b_pend.delete(idx);
      end
    end
    if (b_cur != null) begin
      vif.b_valid <= 1'b1;
      vif.b_id    <= b_cur.id;
      vif.b_resp  <= b_cur.resp[0];
    end else begin
      vif.b_valid <= 1'b0;
    end
    // Read data.
    if (hostile_interleave()) begin
      hostile_drive_r();
      return;
    end
    if (r_cur == null && r_parked != null && !r_held) begin
      r_cur    = r_parked;
      r_beat   = r_parked_beat;
      r_parked = null;
    end
    if (r_cur == null && chance(cfg.r_valid_pct)) begin
      idx = pick(r_pend, (r_parked != null) ? int'(r_parked.id) : -1);
      if (idx >= 0) begin
        r_cur = r_pend[idx];
        r_pend.delete(idx);
        r_beat = 0;
        if (!hostile_read_at_accept()) fill_read(r_cur);
      end
    end
    if (r_cur != null && !r_showing && chance(
            cfg.r_valid_pct
        ) && !hostile_stall(
            idscp_axi_mem_hostile::ChR
        )) begin
      r_showing = 1'b1;
    end
    if (r_cur != null && r_showing) begin
      vif.r_valid <= 1'b1;
      vif.r_id    <= r_cur.id;
      vif.r_data  <= r_cur.data[r_beat];
      vif.r_resp  <= r_cur.resp[r_beat];
      vif.r_last  <= (r_beat == r_cur.num_beats() - 1);
    end else begin
      vif.r_valid <= 1'b0;
    end
  endtask

  virtual task run();
    reset_state();
    drive_idle();
    forever begin
      @(posedge vif.clk_i);
      if (!vif.rst_ni) begin
        reset_state();
        drive_idle();
      end else begin
        cycle++;
        sample ();
        drive();
      end
    end
  endtask

  function int unsigned outstanding();
    return writes_open + reads_open;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Hostile mode (cfg.hostile, idscp_axi_mem_hostile); every method is a no-op without it.
  // ------------------------------------------------------------------------------------------
  function bit hostile_read_at_accept();
    return cfg.hostile != null && cfg.hostile.read_at_accept;
  endfunction

  function bit hostile_write_at_b();
    return cfg.hostile != null && cfg.hostile.write_at_b;
  endfunction

  function bit hostile_interleave();
    return cfg.hostile != null && cfg.hostile.interleave;
  endfunction

  function longint unsigned hostile_extra_latency();
    if (cfg.hostile == null) return 0;
    return 64'(cfg.hostile.extra_latency());
  endfunction

  function bit hostile_stall(idscp_axi_mem_hostile::channel_e ch);
    if (cfg.hostile == null) return 1'b0;
    return cfg.hostile.stall(ch);
  endfunction

  // Whether bus words of two transactions overlap.
  function bit overlaps(idscp_axi_txn a, idscp_axi_txn b);
    for (int unsigned i = 0; i < a.num_beats(); i++) begin
      bit [63:0] wa = idscp_axi_util::bus_word(
          idscp_axi_util::beat_addr(a.addr, a.size, a.len, a.burst, i), cfg.data_bytes
      );
      for (int unsigned j = 0; j < b.num_beats(); j++) begin
        if (wa == idscp_axi_util::bus_word(
                idscp_axi_util::beat_addr(b.addr, b.size, b.len, b.burst, j), cfg.data_bytes
            )) begin
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  // AR accepted: the read data is sampled now, before any write still waiting for its B.
  function void hostile_read_accepted(idscp_axi_txn t);
    if (!hostile_read_at_accept()) return;
    fill_read(t);
    foreach (b_pend[i]) begin
      if (overlaps(t, b_pend[i])) begin
        cfg.hostile.stale_windows++;
        break;
      end
    end
    if (b_cur != null && overlaps(t, b_cur)) cfg.hostile.stale_windows++;
  endfunction

  // B handshake: a deferred write becomes visible.
  function void hostile_write_b_done(idscp_axi_txn t);
    bit [63:0] addrs[$];
    if (!hostile_write_at_b()) return;
    for (int unsigned i = 0; i < t.num_beats(); i++) begin
      addrs.push_back(idscp_axi_util::beat_addr(t.addr, t.size, t.len, t.burst, i));
    end
    apply_write(t, addrs, cfg.txn_error(addrs, 1'b1));
  endfunction

  // R with interleaving: when no beat is on the bus, the next beat comes from a random open
  // burst or from a due burst whose ID has none open (one ID's bursts stay in order). A beat
  // on the bus stays until its handshake.
  task hostile_drive_r();
    int cand[$];  // r_open entries, or -1 for a new burst
    int pick_new;
    int sel;
    if (!r_showing && chance(cfg.r_valid_pct) && !hostile_stall(idscp_axi_mem_hostile::ChR)) begin
      foreach (r_open[i]) cand.push_back(i);
      pick_new = hostile_pick_new_read();
      if (pick_new >= 0) cand.push_back(-1);
      if (cand.size() > 0) begin
        sel = cand[cfg.hostile.choose(cand.size())];
        if (sel < 0) begin
          r_open.push_back(r_pend[pick_new]);
          r_open_beat.push_back(0);
          if (!hostile_read_at_accept()) fill_read(r_pend[pick_new]);
          r_pend.delete(pick_new);
          sel = r_open.size() - 1;
        end
        if (r_open.size() > 1) cfg.hostile.interleaved_beats++;
        r_open_idx = sel;
        r_cur      = r_open[sel];
        r_beat     = r_open_beat[sel];
        r_showing  = 1'b1;
      end
    end
    if (r_showing) begin
      vif.r_valid <= 1'b1;
      vif.r_id    <= r_cur.id;
      vif.r_data  <= r_cur.data[r_beat];
      vif.r_resp  <= r_cur.resp[r_beat];
      vif.r_last  <= (r_beat == r_cur.num_beats() - 1);
    end else begin
      vif.r_valid <= 1'b0;
    end
  endtask

  // Index in r_pend of a due read that may start: the oldest of its ID, with no open burst of
  // its ID; random among those; -1 if none.
  function int hostile_pick_new_read();
    int cand[$];
    for (int i = 0; i < r_pend.size(); i++) begin
      bit blocked = 1'b0;
      for (int j = 0; j < i; j++) begin
        if (r_pend[j].id == r_pend[i].id) blocked = 1'b1;
      end
      foreach (r_open[k]) begin
        if (r_open[k].id == r_pend[i].id) blocked = 1'b1;
      end
      if (!blocked && r_pend[i].due_cycle <= cycle) cand.push_back(i);
    end
    if (cand.size() == 0) return -1;
    return cand[cfg.hostile.choose(cand.size())];
  endfunction

  // R handshake with interleaving.
  function void hostile_r_beat_done();
    r_showing = 1'b0;
    r_open_beat[r_open_idx]++;
    if (r_open_beat[r_open_idx] == r_cur.num_beats()) begin
      r_open.delete(r_open_idx);
      r_open_beat.delete(r_open_idx);
      reads_open--;
      reads_done++;
    end
    r_cur = null;
  endfunction

endclass
