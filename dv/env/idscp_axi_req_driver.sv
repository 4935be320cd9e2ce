// Driver of the AXI4 requester agent (the testbench as manager of the design's subordinate).
//
// Transactions from the mailbox are issued in order, up to max_outstanding, each held while it
// overlaps an outstanding transaction and either of them writes. AW, W and AR are driven by
// one process with random valid gaps; a write's W beats start no earlier than its AW. B and R
// are matched to the oldest outstanding transaction of their ID; random ready back-pressure.
// A finished transaction gets done = 1 and goes to done_mbx; a reset ends every open one with
// aborted = 1.
class idscp_axi_req_driver extends idscp_dv_driver #(idscp_axi_txn);

  virtual idscp_axi_if     vif;
  idscp_axi_req_cfg        cfg;
  mailbox #(idscp_axi_txn) done_mbx;

  longint unsigned         cycle          = 0;
  idscp_axi_txn            next;
  idscp_axi_txn            aw_q      [$];
  idscp_axi_txn            w_q       [$];
  idscp_axi_txn            ar_q      [$];
  idscp_axi_txn            aw_cur;
  idscp_axi_txn            w_cur;
  idscp_axi_txn            ar_cur;
  int unsigned             w_beat;
  bit                      w_showing;
  idscp_axi_txn            wr_open   [$];
  idscp_axi_txn            rd_open   [$];
  int unsigned             completed      = 0;

  function new(string name, virtual idscp_axi_if vif, idscp_axi_req_cfg cfg);
    super.new(name);
    this.vif = vif;
    this.cfg = cfg;
    done_mbx = new();
  endfunction

  function bit chance(int unsigned pct);
    if (pct >= 100) return 1'b1;
    return ($urandom_range(99) < pct);
  endfunction

  function void finish(idscp_axi_txn t, bit aborted);
    t.done       = 1'b1;
    t.aborted    = aborted;
    t.done_cycle = cycle;
    completed++;
    void'(done_mbx.try_put(t));
  endfunction

  task drive_idle();
    vif.aw_valid <= 1'b0;
    vif.w_valid  <= 1'b0;
    vif.ar_valid <= 1'b0;
    vif.b_ready  <= 1'b0;
    vif.r_ready  <= 1'b0;
    vif.aw_id    <= '0;
    vif.aw_addr  <= '0;
    vif.aw_len   <= '0;
    vif.aw_size  <= '0;
    vif.aw_burst <= '0;
    vif.aw_lock  <= '0;
    vif.aw_cache <= '0;
    vif.aw_prot  <= '0;
    vif.aw_qos   <= '0;
    vif.w_data   <= '0;
    vif.w_strb   <= '0;
    vif.w_last   <= '0;
    vif.ar_id    <= '0;
    vif.ar_addr  <= '0;
    vif.ar_len   <= '0;
    vif.ar_size  <= '0;
    vif.ar_burst <= '0;
    vif.ar_lock  <= '0;
    vif.ar_cache <= '0;
    vif.ar_prot  <= '0;
    vif.ar_qos   <= '0;
  endtask

  function void abort_all();
    foreach (wr_open[i]) finish(wr_open[i], 1'b1);
    foreach (rd_open[i]) finish(rd_open[i], 1'b1);
    wr_open.delete();
    rd_open.delete();
    aw_q.delete();
    w_q.delete();
    ar_q.delete();
    aw_cur    = null;
    w_cur     = null;
    ar_cur    = null;
    w_showing = 1'b0;
  endfunction

  function bit overlaps(idscp_axi_txn a, idscp_axi_txn b);
    bit [63:0] alo;
    bit [63:0] ahi;
    bit [63:0] blo;
    bit [63:0] bhi;
    idscp_axi_util::txn_range(a.addr, a.size, a.len, a.burst, alo, ahi);
    idscp_axi_util::txn_range(b.addr, b.size, b.len, b.burst, blo, bhi);
    return (alo < bhi) && (blo < ahi);
  endfunction

  function bit hazard(idscp_axi_txn t);
    if (!cfg.hazard_check) return 1'b0;
    foreach (wr_open[i]) begin
      if (overlaps(t, wr_open[i])) return 1'b1;
    end
    if (t.is_write) begin
      foreach (rd_open[i]) begin
        if (overlaps(t, rd_open[i])) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function void sample ();
    int idx;
    if (vif.aw_valid && vif.aw_ready) begin
      aw_cur.aw_sent = 1'b1;
      aw_cur = null;
    end
    if (vif.w_valid && vif.w_ready) begin
      w_showing = 1'b0;
      w_beat++;
      if (w_beat == w_cur.num_beats()) w_cur = null;
    end
    if (vif.ar_valid && vif.ar_ready) ar_cur = null;
    if (vif.b_valid && vif.b_ready) begin
      idx = -1;
      foreach (wr_open[i]) begin
        if (wr_open[i].id == vif.b_id && wr_open[i].aw_sent) begin
          idx = i;
          break;
        end
      end
      if (idx < 0) begin
        idscp_dv_report::error(name, $sformatf("B for ID %0h with no write outstanding", vif.b_id));
      end else begin
        wr_open[idx].resp.delete();
        wr_open[idx].resp.push_back(vif.b_resp);
        finish(wr_open[idx], 1'b0);
        wr_open.delete(idx);
      end
    end
    if (vif.r_valid && vif.r_ready) begin
      idx = -1;
      foreach (rd_open[i]) begin
        if (rd_open[i].id == vif.r_id && rd_open[i].aw_sent) begin
          idx = i;
          break;
        end
      end
      if (idx < 0) begin
        idscp_dv_report::error(name, $sformatf("R for ID %0h with no read outstanding", vif.r_id));
      end else begin
        rd_open[idx].data.push_back(vif.r_data);
        rd_open[idx].resp.push_back(vif.r_resp);
        rd_open[idx].last.push_back(vif.r_last);
        if (vif.r_last || rd_open[idx].data.size() == rd_open[idx].num_beats()) begin
          finish(rd_open[idx], 1'b0);
          rd_open.delete(idx);
        end
      end
    end
  endfunction

  function void issue();
    if (next == null) void'(seq_mbx.try_get(next));
    if (next == null) return;
    if (wr_open.size() + rd_open.size() >= cfg.max_outstanding) return;
    if (hazard(next)) return;
    next.issue_cycle = cycle;
    next.done        = 1'b0;
    next.aw_sent     = 1'b0;
    next.data_bytes  = cfg.data_bytes;
    if (next.is_write) begin
      aw_q.push_back(next);
      w_q.push_back(next);
      wr_open.push_back(next);
    end else begin
      next.data.delete();
      next.resp.delete();
      next.last.delete();
      ar_q.push_back(next);
      rd_open.push_back(next);
    end
    next = null;
  endfunction

  task drive();
    // Write address.
    if (aw_cur == null && aw_q.size() > 0 && chance(cfg.aw_valid_pct)) begin
      aw_cur = aw_q.pop_front();
      vif.aw_id    <= aw_cur.id;
      vif.aw_addr  <= aw_cur.addr;
      vif.aw_len   <= aw_cur.len;
      vif.aw_size  <= aw_cur.size;
      vif.aw_burst <= aw_cur.burst;
      vif.aw_lock  <= aw_cur.lock;
      vif.aw_cache <= aw_cur.cache;
      vif.aw_prot  <= aw_cur.prot;
      vif.aw_qos   <= aw_cur.qos;
    end
    vif.aw_valid <= (aw_cur != null);
    // Write data, never ahead of its own AW.
    if (w_cur == null && w_q.size() > 0 && (w_q[0].aw_sent || w_q[0] == aw_cur)) begin
      w_cur  = w_q.pop_front();
      w_beat = 0;
    end
    if (w_cur != null && !w_showing && chance(cfg.w_valid_pct)) begin
      w_showing = 1'b1;
      vif.w_data <= w_cur.data[w_beat];
      vif.w_strb <= w_cur.strb[w_beat];
      vif.w_last <= (w_beat == w_cur.num_beats() - 1);
    end
    vif.w_valid <= (w_cur != null) && w_showing;
    // Read address; the read is matched to R beats only once its AR was issued.
    if (ar_cur == null && ar_q.size() > 0 && chance(cfg.ar_valid_pct)) begin
      ar_cur = ar_q.pop_front();
      ar_cur.aw_sent = 1'b1;
      vif.ar_id    <= ar_cur.id;
      vif.ar_addr  <= ar_cur.addr;
      vif.ar_len   <= ar_cur.len;
      vif.ar_size  <= ar_cur.size;
      vif.ar_burst <= ar_cur.burst;
      vif.ar_lock  <= ar_cur.lock;
      vif.ar_cache <= ar_cur.cache;
      vif.ar_prot  <= ar_cur.prot;
      vif.ar_qos   <= ar_cur.qos;
    end
    vif.ar_valid <= (ar_cur != null);
    vif.b_ready  <= chance(cfg.b_ready_pct);
    vif.r_ready  <= chance(cfg.r_ready_pct);
  endtask

  virtual task run();
    drive_idle();
    forever begin
      @(posedge vif.clk_i);
      if (!vif.rst_ni) begin
        abort_all();
        drive_idle();
      end else begin
        cycle++;
        sample ();
        issue();
        drive();
      end
    end
  endtask

  function int unsigned outstanding();
    return wr_open.size() + rd_open.size() + ((next != null) ? 1 : 0) + seq_mbx.num();
  endfunction

  // Sends one transaction and waits until it is finished.
  task do_txn(idscp_axi_txn t);
    t.done = 1'b0;
    seq_mbx.put(t);
    while (!t.done) @(posedge vif.clk_i);
  endtask

  // Waits until every queued and outstanding transaction is finished.
  task wait_idle();
    while (outstanding() != 0) @(posedge vif.clk_i);
  endtask

endclass
