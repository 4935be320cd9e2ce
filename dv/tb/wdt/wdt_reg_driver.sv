// Register-bus driver of the watchdog's register target, standing in for the peripheral
// crossbar's slot: it holds each request with its payload until req_ready, one access at a
// time. cycle() runs once per clk_core cycle, just after the rising edge: it notes the
// acceptance of the request presented in the previous cycle (the model's access check), checks
// the response (latency 1 for a local answer, 12 to 17 cycles for a crossing one, err, the
// access-event code and the read data) and err_access_o, and presents the next request.
// aon_op() names the crossing access that the aon edge performs: the third aon edge after
// the accepting core edge (two synchronizer edges, then the performing edge). Around an
// always-on reset or a stopped clk_aon (the page, "Behaviour across an always-on reset") a
// crossing access is not performed if a reset came before its performing edge, and its answer
// may instead be err with code 7 (always-on side unavailable): locally while the side is
// unavailable, or when the reset or the time-out ends its wait. An access so answered before
// its performing edge is still performed on it (late) unless a reset comes first. Any other
// answer must be the model's.
class wdt_reg_driver extends idscp_dv_driver #(wdt_reg_txn);

  localparam int unsigned LocalLat = 1;
  localparam int unsigned CrossLatMin = 12;
  localparam int unsigned CrossLatMax = 17;
  localparam int unsigned PerformEdge = 3;
  localparam int unsigned CodeNoAnswer = 7;
  // An access accepted up to this many core cycles after the always-on reset was last seen
  // may still find the always-on side unavailable (the interface reset is released two edges
  // later and then synchronized).
  localparam int unsigned RstShadow = 8;
  // After clk_aon runs again, the request handshake needs a four-phase return (about six aon
  // edges and six core edges) before the side counts as available again.
  localparam int unsigned StopShadow = 80;
  // The page's bound on a wait for the always-on side, plus the answer's own cycles.
  localparam int unsigned AonWaitMax = idscp_wdt_pkg::WdtAonTimeout + 4;

  virtual tb_wdt_if vif;
  wdt_model model;
  wdt_aon_clock aon_clk;
  wdt_reg_txn waitq[$];
  wdt_reg_txn cur;  // presented in the current cycle
  wdt_reg_txn out;  // accepted, not yet answered
  wdt_reg_txn dropped;  // accepted before a core reset: performed, never answered
  wdt_reg_txn late;  // answered with code 7 before its performing edge: performed later
  bit ready_q = 1'b0;
  int unsigned idle_pct = 10;
  int unsigned n_local = 0;
  int unsigned n_cross = 0;
  int unsigned n_err = 0;
  int unsigned lat_min = 1000;
  int unsigned lat_max = 0;
  bit placed_miss = 1'b0;
  longint unsigned clear_rsp_cycle = 0;  // answer of a write that cleared the status
  bit aon_rst_seen = 1'b0;  // an always-on reset was seen in the run
  longint unsigned aon_rst_kc = 0;  // the last core cycle that saw it
  bit aon_stop_seen = 1'b0;  // clk_aon was stopped in the run
  longint unsigned aon_stop_kc = 0;  // the last core cycle that saw it stopped
  int unsigned n_no_answer = 0;  // err answers with code 7
  int unsigned n_rst_normal = 0;  // accesses near a reset or stop answered normally
  int unsigned n_late = 0;  // accesses performed after their code-7 answer

  function new(string name, virtual tb_wdt_if vif, wdt_model model, wdt_aon_clock aon_clk);
    super.new(name);
    this.vif     = vif;
    this.model   = model;
    this.aon_clk = aon_clk;
  endfunction

  function void add(wdt_reg_txn t);
    waitq.push_back(t);
  endfunction

  function bit idle();
    return (waitq.size() == 0) && (cur == null) && (out == null);
  endfunction

  function bit [31:0] addr_of(wdt_reg_txn t);
    return idscp_pkg::PeriphBase | 32'(idscp_pkg::PeriphWdtOffs) | 32'(t.off);
  endfunction

  function wdt_reg_txn aon_op(int unsigned edge_n);
    if (out != null && !out.exp_local && !out.performed && !out.aon_rst &&
        out.acc_aon + PerformEdge == edge_n)
      return out;
    if (dropped != null && !dropped.performed && dropped.acc_aon + PerformEdge == edge_n)
      return dropped;
    if (late != null && !late.performed && !late.aon_rst && late.acc_aon + PerformEdge == edge_n)
    begin
      n_late++;
      return late;
    end
    return null;
  endfunction

  // Core-domain reset: an accepted crossing access is still performed in the aon domain,
  // but its answer is dropped; a request not yet accepted is withdrawn.
  function void core_reset();
    if (out != null) begin
      if (!out.exp_local) dropped = out;
      out.done = 1'b1;
      out = null;
    end
    if (cur != null) begin
      cur.done = 1'b1;
      cur = null;
    end
    ready_q = 1'b0;
    vif.req_valid = 1'b0;
  endfunction

  // A crossing access whose wait overlapped an always-on reset or a stopped clk_aon, or that
  // was accepted shortly after one.
  function bit near_aon_fault(wdt_reg_txn t);
    return !t.exp_local && (t.aon_rst || t.aon_stop ||
                            (aon_rst_seen && t.acc_cycle <= aon_rst_kc + longint'(RstShadow)) ||
                            (aon_stop_seen && t.acc_cycle <= aon_stop_kc + longint'(StopShadow)));
  endfunction

  function void check_rsp(longint unsigned kc);
    int unsigned lat = int'(kc - out.acc_cycle);
    bit [7:0] code = vif.err_access.syndrome - 8'h40;
    if (near_aon_fault(out)) begin
      if (vif.rsp.err === 1'b1 && vif.err_access.valid === 1'b1 && code == 8'(CodeNoAnswer)) begin
        // Answered as unavailable: err, read data 0, code 7, within the page's bound
        n_no_answer++;
        out.exp_local = 1'b1;
        out.exp_err   = 1'b1;
        out.exp_codes = 8'(1 << CodeNoAnswer);
        out.exp_rdata = '0;
        out.exp_dc    = '0;
        void'(model.check(
            lat >= 1 && lat <= AonWaitMax,
            $sformatf(
                "cycle %0d: %s answered unavailable after %0d cycles",
                kc,
                out.convert2string(),
                lat)
        ));
        // A wait ended by the time-out (not a local answer, no reset): the request crossed or
        // is still crossing, and is performed on its edge.
        if (lat > LocalLat && !out.performed && !out.aon_rst) late = out;
        lat = LocalLat;
      end else begin
        // Answered without err: only as the model performed it, never a stale value
        n_rst_normal++;
        void'(model.check(
            out.performed,
            $sformatf(
                "cycle %0d: %s answered, not as unavailable, but not performed",
                kc,
                out.convert2string())
        ));
        // A stopped clk_aon delays the answer up to the time-out
        if (out.aon_stop && lat > CrossLatMax && lat <= AonWaitMax) lat = CrossLatMax;
      end
    end
    out.rsp_cycle = kc;
    out.err       = vif.rsp.err;
    out.rdata     = vif.rsp.rdata;
    out.done      = 1'b1;
    if (out.exp_local) begin
      n_local++;
      void'(model.check(
          lat == LocalLat,
          $sformatf(
              "cycle %0d: %s answered after %0d cycles, expected %0d (local)",
              kc,
              out.convert2string(),
              lat,
              LocalLat)
      ));
    end else begin
      n_cross++;
      if (lat < lat_min) lat_min = lat;
      if (lat > lat_max) lat_max = lat;
      void'(model.check(
          lat >= CrossLatMin && lat <= CrossLatMax,
          $sformatf(
              "cycle %0d: %s answered after %0d cycles, expected %0d to %0d",
              kc,
              out.convert2string(),
              lat,
              CrossLatMin,
              CrossLatMax)
      ));
      void'(model.check(
          out.performed,
          $sformatf(
              "cycle %0d: %s answered before its performing aon edge %0d",
              kc,
              out.convert2string(),
              out.acc_aon + PerformEdge)
      ));
    end
    if (out.exp_err) n_err++;
    if (!out.exp_local && out.we && out.off == wdt_model::OffStatus && !out.exp_err &&
        model.hto == 0 && !model.stage1)
      clear_rsp_cycle = kc;
    void'(model.check(
        vif.rsp.err === out.exp_err,
        $sformatf(
            "cycle %0d: %s: err %0b, expected %0b",
            kc,
            out.convert2string(),
            vif.rsp.err,
            out.exp_err)
    ));
    void'(model.check(
        ((vif.rsp.rdata ^ out.exp_rdata) & ~out.exp_dc) == 0,
        $sformatf(
            "cycle %0d: %s: rdata %08h, expected %08h (don't care %08h)",
            kc,
            out.convert2string(),
            vif.rsp.rdata,
            out.exp_rdata,
            out.exp_dc)
    ));
    // The access event comes with every err answer, in the same cycle
    if (vif.rsp.err === 1'b1 && vif.err_access.valid === 1'b1) begin
      void'(model.check(
          vif.err_access.src == idscp_pkg::ErrSrcWatchdog &&
          vif.err_access.sev == idscp_pkg::SevUncorrectable &&
          vif.err_access.addr == idscp_pkg::PhysAddrW'(addr_of(
              out
          )) && vif.err_access.requester.kind == out.kind &&
              vif.err_access.requester.hart == out.hart &&
              vif.err_access.syndrome[7:3] == 5'b01000 && code < 8 && out.exp_codes[code[2:0]],
          $sformatf(
              {
                "cycle %0d: %s: access event src %0d sev %0d addr %010h syndrome %02h ",
                "req %0d/%0d, expected codes %08b"
              },
              kc,
              out.convert2string(),
              vif.err_access.src,
              vif.err_access.sev,
              vif.err_access.addr,
              vif.err_access.syndrome,
              vif.err_access.requester.kind,
              vif.err_access.requester.hart,
              out.exp_codes)
      ));
    end
    idscp_dv_report::debug(name, $sformatf(
                           "cycle %0d: %s err %0b rdata %08h lat %0d",
                           kc,
                           out.convert2string(),
                           vif.rsp.err,
                           vif.rsp.rdata,
                           lat
                           ));
    out = null;
  endfunction

  // kc: index of the cycle that the rising edge just began; ae: aon edges so far; now_ps: the
  // time of that rising edge.
  function void cycle(longint unsigned kc, int unsigned ae, longint unsigned edge_ps);
    bit exp_acc_ev;
    // Acceptance at this edge of the request presented in the previous cycle
    if (cur != null && ready_q) begin
      void'(model.check(
          out == null,
          $sformatf(
              "cycle %0d: %s accepted while an access is unanswered", kc, cur.convert2string())
      ));
      cur.acc_cycle = kc - 1;
      cur.acc_aon   = ae;
      model.decide(cur);
      idscp_dv_report::debug(name, $sformatf(
                             "cycle %0d: accepted %s we %0b local %0b err %0b",
                             kc,
                             cur.convert2string(),
                             cur.we,
                             cur.exp_local,
                             cur.exp_err
                             ));
      out = cur;
      cur = null;
    end
    if (vif.rst_aon_n !== 1'b1) begin
      aon_rst_seen = 1'b1;
      aon_rst_kc   = kc;
      if (out != null) out.aon_rst = 1'b1;
      if (late != null) late.aon_rst = 1'b1;
    end
    if (vif.aon_stop === 1'b1) begin
      aon_stop_seen = 1'b1;
      aon_stop_kc   = kc;
      if (out != null) out.aon_stop = 1'b1;
    end
    // Response
    if (vif.rsp_valid === 1'b1) begin
      if (out == null)
        void'(model.check(1'b0, $sformatf("cycle %0d: response without request", kc)));
      else check_rsp(kc);
    end else begin
      void'(model.check(vif.rsp_valid === 1'b0, $sformatf("cycle %0d: rsp_valid unknown", kc)));
      if (out != null && kc - out.acc_cycle > (near_aon_fault(
              out
          ) ? longint'(AonWaitMax) : longint'(CrossLatMax))) begin
        void'(model.check(
            1'b0, $sformatf("cycle %0d: %s never answered", kc, out.convert2string())
        ));
        out.done = 1'b1;
        out = null;
      end
    end
    exp_acc_ev = (vif.rsp_valid === 1'b1) && (vif.rsp.err === 1'b1);
    void'(model.check(
        vif.err_access.valid === exp_acc_ev,
        $sformatf(
            "cycle %0d: err_access_o valid %0b, expected %0b", kc, vif.err_access.valid, exp_acc_ev)
    ));
    // req_ready stays low while an access waits for its answer
    if (out != null) begin
      void'(model.check(
          vif.req_ready === 1'b0,
          $sformatf(
              "cycle %0d: req_ready high while %s waits", kc, out.convert2string())
      ));
    end
    // Next request
    if (cur == null && waitq.size() != 0) begin
      wdt_reg_txn n = waitq[0];
      if (n.perform_edge != 0) begin
        longint unsigned next_edge = edge_ps + aon_clk.core_period_ps;
        longint unsigned lo = aon_clk.rise(n.perform_edge - PerformEdge);
        longint unsigned hi = aon_clk.rise(n.perform_edge - PerformEdge + 1);
        if (next_edge > hi) begin
          void'(model.check(
              1'b0,
              $sformatf(
                  "cycle %0d: %s cannot be placed on aon edge %0d any more",
                  kc,
                  n.convert2string(),
                  n.perform_edge)
          ));
          placed_miss = 1'b1;
          n.perform_edge = 0;
        end else if (next_edge > lo && vif.req_ready === 1'b1 && out == null) begin
          cur = waitq.pop_front();
        end
      end else if ($urandom_range(99) >= idle_pct) begin
        cur = waitq.pop_front();
      end
    end
    vif.req_valid = (cur != null);
    if (cur != null) begin
      vif.req = '{
          addr: addr_of(cur),
          we: cur.we,
          be: cur.be,
          wdata: cur.wdata,
          src: '{kind: cur.kind, hart: cur.hart}
      };
    end else begin
      vif.req = '{
          addr: $urandom,
          we: ($urandom_range(1) == 1),
          be: 4'($urandom_range(15)),
          wdata: $urandom,
          src: '{kind: idscp_pkg::SrcCtrl, hart: 2'($urandom_range(3))}
      };
    end
    ready_q = (vif.req_ready === 1'b1);
    idscp_dv_report::debug(
        name, $sformatf(
        "cycle %0d: valid %0b addr %08h ready %0b", kc, vif.req_valid, vif.req.addr, vif.req_ready
        ));
  endfunction

endclass
