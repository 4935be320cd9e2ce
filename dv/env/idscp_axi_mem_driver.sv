// Responder of the AXI4 memory agent: a sparse memory behind the design's manager port.
//
// One process samples the handshakes at each rising edge and drives the next cycle's ready and
// response signals with non-blocking assignments. AW and W are matched in order (W beats may
// come before their AW); a write is applied to memory when its last beat and AW are both in,
// and its B is due write_latency cycles later. An AR's first R beat is due read_latency cycles
// after acceptance; the read data is taken from memory when the burst starts. Due responses
// are returned in order per ID and, with reorder set, in random order across IDs; a read
// burst is returned whole before the next one starts. Errors come from the configuration's
// address ranges. WLAST placement and the strobes of narrow writes are checked here.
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
    b_cur       = null;
    r_cur       = null;
    r_showing   = 1'b0;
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
      if (err == 0 && beat_err == 0) begin
        mem.write(idscp_axi_util::bus_word(addrs[i], cfg.data_bytes), t.data[i], t.strb[i],
                  cfg.data_bytes);
      end
      if (beat_err != 0 && first_beat_err == 0) first_beat_err = beat_err;
    end
    if (err == 0) err = first_beat_err;
    t.resp.delete();
    t.resp.push_back(err);
    t.due_cycle = cycle + 64'(cfg.write_latency);
    b_pend.push_back(t);
  endfunction

  // Index of a due response to present, or -1: the oldest of its ID, random across IDs.
  function int pick(ref idscp_axi_txn q[$]);
    int cand[$];
    for (int i = 0; i < q.size(); i++) begin
      bit older_same_id = 1'b0;
      for (int j = 0; j < i; j++) begin
        if (q[j].id == q[i].id) older_same_id = 1'b1;
      end
      if (!older_same_id && q[i].due_cycle <= cycle) cand.push_back(i);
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
      t.due_cycle    = cycle + 64'(cfg.read_latency);
      r_pend.push_back(t);
      reads_open++;
    end
    if (vif.b_valid && vif.b_ready) begin
      b_cur = null;
      writes_open--;
      writes_done++;
    end
    if (vif.r_valid && vif.r_ready) begin
      r_showing = 1'b0;
      r_beat++;
      if (r_beat == r_cur.num_beats()) begin
        r_cur = null;
        reads_open--;
        reads_done++;
      end
    end
  endtask

  task drive();
    int idx;
    vif.aw_ready <= (writes_open < cfg.max_outstanding) && chance(cfg.aw_ready_pct);
    vif.w_ready  <= chance(cfg.w_ready_pct);
    vif.ar_ready <= (reads_open < cfg.max_outstanding) && chance(cfg.ar_ready_pct);
    // Write responses.
    if (b_cur == null && chance(cfg.b_valid_pct)) begin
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
    if (r_cur == null && chance(cfg.r_valid_pct)) begin
      idx = pick(r_pend);
      if (idx >= 0) begin
        r_cur = r_pend[idx];
        r_pend.delete(idx);
        r_beat = 0;
        fill_read(r_cur);
      end
    end
    if (r_cur != null && !r_showing && chance(cfg.r_valid_pct)) r_showing = 1'b1;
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

endclass
