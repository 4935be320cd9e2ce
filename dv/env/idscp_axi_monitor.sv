// Passive AXI4 monitor for either port. Rebuilds every transaction from the channels (W beats
// in AW order, B and R matched to the oldest outstanding transaction of their ID), checks the
// subordinate's side of the protocol (a response for an ID with nothing outstanding, B before
// the write data is complete, RLAST on the last beat only) and publishes complete transactions
// with their responses. Samples the port's coverage.
class idscp_axi_monitor extends idscp_dv_monitor #(idscp_axi_txn);

  virtual idscp_axi_if vif;
  int unsigned data_bytes;
  idscp_axi_cov cov;

  longint unsigned cycle = 0;
  idscp_axi_txn wr_open[$];  // writes in AW order
  idscp_axi_txn rd_open[$];  // reads in AR order
  int unsigned w_matched = 0;  // AW entries in wr_open whose data is complete
  bit [63:0] wbuf_data[$];
  bit [7:0] wbuf_strb[$];
  bit wbuf_last[$];
  int unsigned protocol_errors = 0;

  function new(string name, virtual idscp_axi_if vif, int unsigned data_bytes);
    super.new(name);
    this.vif        = vif;
    this.data_bytes = data_bytes;
    cov             = new();
  endfunction

  function void proto_error(string msg);
    protocol_errors++;
    idscp_dv_report::error(name, {"[ASSERT FAILED] AXI protocol: ", msg});
  endfunction

  function idscp_axi_txn new_txn(bit is_write);
    idscp_axi_txn t = new();
    t.is_write     = is_write;
    t.data_bytes   = data_bytes;
    t.fill_payload = 1'b0;
    t.accept_cycle = cycle;
    if (is_write) begin
      t.id    = vif.aw_id;
      t.addr  = vif.aw_addr;
      t.len   = vif.aw_len;
      t.size  = vif.aw_size;
      t.burst = vif.aw_burst;
      t.lock  = vif.aw_lock;
      t.cache = vif.aw_cache;
      t.prot  = vif.aw_prot;
    end else begin
      t.id    = vif.ar_id;
      t.addr  = vif.ar_addr;
      t.len   = vif.ar_len;
      t.size  = vif.ar_size;
      t.burst = vif.ar_burst;
      t.lock  = vif.ar_lock;
      t.cache = vif.ar_cache;
      t.prot  = vif.ar_prot;
    end
    return t;
  endfunction

  function void sample_stalls();
    if (vif.aw_valid && !vif.aw_ready) cov.sample_stall(0);
    if (vif.w_valid && !vif.w_ready) cov.sample_stall(1);
    if (vif.b_valid && !vif.b_ready) cov.sample_stall(2);
    if (vif.ar_valid && !vif.ar_ready) cov.sample_stall(3);
    if (vif.r_valid && !vif.r_ready) cov.sample_stall(4);
  endfunction

  function void match_w();
    while (w_matched < wr_open.size() && wbuf_data.size() > 0) begin
      idscp_axi_txn t = wr_open[w_matched];
      t.data.push_back(wbuf_data.pop_front());
      t.strb.push_back(wbuf_strb.pop_front());
      t.last.push_back(wbuf_last.pop_front());
      if (t.data.size() == t.num_beats()) w_matched++;
    end
  endfunction

  function void on_b();
    int idx = -1;
    for (int i = 0; i < wr_open.size(); i++) begin
      if (wr_open[i].id == vif.b_id) begin
        idx = i;
        break;
      end
    end
    if (idx < 0) begin
      proto_error($sformatf("B for ID %0h with no write outstanding", vif.b_id));
      return;
    end
    if (idx >= int'(w_matched)) begin
      proto_error($sformatf("B for ID %0h before its write data was complete", vif.b_id));
    end else begin
      w_matched--;
    end
    wr_open[idx].resp.push_back(vif.b_resp);
    wr_open[idx].done_cycle = cycle;
    cov.sample_txn(wr_open[idx]);
    publish(wr_open[idx]);
    wr_open.delete(idx);
  endfunction

  function void on_r();
    int idx = -1;
    idscp_axi_txn t;
    for (int i = 0; i < rd_open.size(); i++) begin
      if (rd_open[i].id == vif.r_id) begin
        idx = i;
        break;
      end
    end
    if (idx < 0) begin
      proto_error($sformatf("R for ID %0h with no read outstanding", vif.r_id));
      return;
    end
    t = rd_open[idx];
    t.data.push_back(vif.r_data);
    t.resp.push_back(vif.r_resp);
    t.last.push_back(vif.r_last);
    if (vif.r_last != (t.data.size() == t.num_beats())) begin
      proto_error($sformatf(
                  "RLAST=%0d on beat %0d of %0d (%s)",
                  vif.r_last,
                  t.data.size() - 1,
                  t.num_beats(),
                  t.convert2string()
                  ));
    end
    if (vif.r_last || t.data.size() == t.num_beats()) begin
      t.done_cycle = cycle;
      cov.sample_txn(t);
      publish(t);
      rd_open.delete(idx);
    end
  endfunction

  virtual task run();
    forever begin
      @(posedge vif.clk_i);
      if (!vif.rst_ni) begin
        wr_open.delete();
        rd_open.delete();
        wbuf_data.delete();
        wbuf_strb.delete();
        wbuf_last.delete();
        w_matched = 0;
        continue;
      end
      cycle++;
      sample_stalls();
      if (vif.aw_valid && vif.aw_ready) begin
        wr_open.push_back(new_txn(1'b1));
        cov.sample_outstanding(wr_open.size() + rd_open.size());
      end
      if (vif.w_valid && vif.w_ready) begin
        wbuf_data.push_back(vif.w_data);
        wbuf_strb.push_back(vif.w_strb);
        wbuf_last.push_back(vif.w_last);
      end
      match_w();
      if (vif.ar_valid && vif.ar_ready) begin
        rd_open.push_back(new_txn(1'b0));
        cov.sample_outstanding(wr_open.size() + rd_open.size());
      end
      if (vif.b_valid && vif.b_ready) on_b();
      if (vif.r_valid && vif.r_ready) on_r();
    end
  endtask

  function int unsigned outstanding();
    return wr_open.size() + rd_open.size();
  endfunction

endclass
