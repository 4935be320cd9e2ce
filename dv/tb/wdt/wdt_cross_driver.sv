// Register-bus driver of the watchdog's register target: the shared register-bus driver
// (one access at a time, held until req_ready) with the watchdog's clock crossing. At
// acceptance the model's access check decides the answer (local in the next cycle, or
// performed on the third aon edge after the core edge that hands it to the request handshake,
// the one after the accepting edge: two synchronizer edges, then the performing edge); each
// answer is checked for its latency (1 for a local answer, 14 to 19 cycles for a crossing one),
// err, the access-event code and read data, and err_access_o in every cycle. A core reset
// asserted before the hand-over edge withdraws the access (never performed); one asserted
// after it leaves it to be performed and its answer dropped. aon_op() names the crossing
// access that an aon edge performs. Around an
// always-on reset or a stopped clk_aon (the page, "Behaviour across an always-on reset") a
// crossing access is not performed if a reset came before its performing edge, and its answer
// may instead be err with code 7 (always-on side unavailable): locally while the side is
// unavailable, or when the reset or the time-out ends its wait. An access so answered before
// its performing edge is still performed on it (late) unless a reset comes first. Any other
// answer must be the model's. The environment runs drive() 100 ps after each core edge and
// accept() 100 ps before it.
class wdt_cross_driver extends idscp_reg_driver;

  localparam int unsigned LocalLat = 1;
  localparam int unsigned CrossLatMin = 14;
  localparam int unsigned CrossLatMax = 19;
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

  virtual tb_wdt_if wvif;
  wdt_model model;
  wdt_aon_clock aon_clk;
  wdt_cross_txn dropped;  // accepted before a core reset: performed, never answered
  wdt_cross_txn late;  // answered with code 7 before its performing edge: performed later
  longint unsigned edge_ps;  // time of the core edge that started the cycle
  int unsigned n_local = 0;
  int unsigned n_cross = 0;
  int unsigned cross_lat_min = 1000;
  int unsigned cross_lat_max = 0;
  bit placed_miss = 1'b0;
  longint unsigned clear_rsp_cycle = 0;  // answer of a write that cleared the status
  bit aon_rst_seen = 1'b0;  // an always-on reset was seen in the run
  longint unsigned aon_rst_kc = 0;  // the last core cycle that saw it
  bit aon_stop_seen = 1'b0;  // clk_aon was stopped in the run
  longint unsigned aon_stop_kc = 0;  // the last core cycle that saw it stopped
  int unsigned n_no_answer = 0;  // err answers with code 7
  int unsigned n_rst_normal = 0;  // accesses near a reset or stop answered normally
  int unsigned n_late = 0;  // accesses performed after their code-7 answer
  event accepted;  // triggered 100 ps before the edge that accepts an access
  int unsigned ae_now = 0;  // aon edges so far (set by the environment)
  longint unsigned rst_fall_ps = 0;  // when the core reset last fell (set by the environment)
  int unsigned n_withdrawn_cross = 0;  // crossing accesses withdrawn by a core reset
  int unsigned n_dropped = 0;  // crossing accesses performed after a core reset

  function new(string name, virtual idscp_reg_if vif, virtual tb_wdt_if wvif, wdt_model model,
               wdt_aon_clock aon_clk);
    super.new(name, vif, model, idscp_pkg::PeriphBase | 32'(idscp_pkg::PeriphWdtOffs));
    this.wvif       = wvif;
    this.model      = model;
    this.aon_clk    = aon_clk;
    idle_pct        = 10;
    max_outstanding = 1;
  endfunction

  // The accepted access not yet answered, or null.
  function wdt_cross_txn out_txn();
    wdt_cross_txn t;
    if (outq.size() == 0) return null;
    void'($cast(t, outq[0]));
    return t;
  endfunction

  // The crossing access that aon edge edge_n performs, or null; perf: the always-on side
  // performs one on that edge (decides an access whose hand-over a core reset may have cut).
  function wdt_cross_txn aon_op(int unsigned edge_n, bit perf);
    wdt_cross_txn out = out_txn();
    if (out != null && !out.exp_local && !out.performed && !out.aon_rst && out.acc_set &&
        out.acc_aon + PerformEdge == edge_n)
      return out;
    if (dropped != null && !dropped.performed && dropped.acc_aon + PerformEdge == edge_n &&
        (!dropped.maybe || perf))
      return dropped;
    if (late != null && !late.performed && !late.aon_rst && late.acc_aon + PerformEdge == edge_n)
    begin
      n_late++;
      return late;
    end
    return null;
  endfunction

  // Core-domain reset: an accepted crossing access already handed over (the reset fell after
  // its hand-over edge) is still performed in the aon domain, but its answer is dropped; one
  // not yet handed over is withdrawn like a request not yet accepted.
  virtual function void reset();
    wdt_cross_txn out = out_txn();
    handed_over();
    if (out != null && !out.exp_local) begin
      if (rst_fall_ps > out.handover_ps) begin
        dropped = out;
        n_dropped++;
      end else begin
        n_withdrawn_cross++;
      end
    end
    super.reset();
  endfunction

  // Just after the hand-over edge of the access waiting for its answer: the aon edges before
  // that edge (none is within 200 ps of a core edge).
  function void handed_over();
    wdt_cross_txn out = out_txn();
    if (out != null && !out.exp_local && !out.acc_set && longint'($time) > out.handover_ps) begin
      out.acc_aon = ae_now;
      out.acc_set = 1'b1;
    end
  endfunction

  // The access word the always-on side performs for t (the watchdog page, "Registers": the
  // register, write flag, heartbeat index, byte enables and write data of the access).
  function bit [idscp_wdt_pkg::WdtAonReqW-1:0] aon_word(wdt_cross_txn t);
    idscp_wdt_pkg::wdt_aon_req_t w;
    bit [11:0] o = t.off[11:0];
    if (o[11:4] == wdt_model::OffBeat[11:4]) w.sel = idscp_wdt_pkg::WdtRegHeartbeat;
    else begin
      case (o)
        wdt_model::OffCtrl:    w.sel = idscp_wdt_pkg::WdtRegCtrl;
        wdt_model::OffTimeout: w.sel = idscp_wdt_pkg::WdtRegTimeout;
        wdt_model::OffSecond:  w.sel = idscp_wdt_pkg::WdtRegSecond;
        wdt_model::OffKick:    w.sel = idscp_wdt_pkg::WdtRegKick;
        wdt_model::OffStatus:  w.sel = idscp_wdt_pkg::WdtRegStatus;
        wdt_model::OffCount:   w.sel = idscp_wdt_pkg::WdtRegCount;
        default:               w.sel = idscp_wdt_pkg::WdtRegWindow;
      endcase
    end
    w.we    = t.we;
    w.hart  = o[3:2];
    w.be    = t.be;
    w.wdata = t.wdata;
    return w;
  endfunction

  // A crossing access whose wait overlapped an always-on reset or a stopped clk_aon, or that
  // was accepted shortly after one.
  function bit near_aon_fault(wdt_cross_txn t);
    return !t.exp_local && (t.aon_rst || t.aon_stop ||
                            (aon_rst_seen && t.acc_cycle <= aon_rst_kc + longint'(RstShadow)) ||
                            (aon_stop_seen && t.acc_cycle <= aon_stop_kc + longint'(StopShadow)));
  endfunction

  virtual function int unsigned deadline(idscp_reg_txn rt);
    wdt_cross_txn t;
    void'($cast(t, rt));
    if (near_aon_fault(t)) return AonWaitMax;
    return t.exp_local ? LocalLat : CrossLatMax;
  endfunction

  // An access placed on an aon edge is presented in the core cycle whose ending edge falls
  // between its accepting aon edges, with the port free.
  virtual function place_e placement(idscp_reg_txn rt, longint unsigned cyc);
    wdt_cross_txn    n;
    longint unsigned next_edge;
    longint unsigned lo;
    longint unsigned hi;
    void'($cast(n, rt));
    if (n.perform_edge == 0) return PlaceFree;
    // The hand-over edge, one core edge after the accepting one
    next_edge = edge_ps + 2 * aon_clk.core_period_ps;
    lo        = aon_clk.rise(n.perform_edge - PerformEdge);
    hi        = aon_clk.rise(n.perform_edge - PerformEdge + 1);
    if (next_edge > hi) begin
      void'(model.check(
          1'b0,
          $sformatf(
              "cycle %0d: %s cannot be placed on aon edge %0d any more",
              cyc,
              n.convert2string(),
              n.perform_edge)
      ));
      placed_miss    = 1'b1;
      n.perform_edge = 0;
      return PlaceWait;
    end
    if (next_edge > lo && vif.req_ready === 1'b1 && outq.size() == 0) return PlaceNow;
    return PlaceWait;
  endfunction

  virtual function void check_answer(idscp_reg_txn rt, longint unsigned kc);
    wdt_cross_txn t;
    int unsigned lat = int'(kc - rt.acc_cycle);
    bit [7:0] code = wvif.err_access.syndrome - 8'h40;
    void'($cast(t, rt));
    if (near_aon_fault(t)) begin
      if (t.err === 1'b1 && wvif.err_access.valid === 1'b1 && code == 8'(CodeNoAnswer)) begin
        // Answered as unavailable: err, read data 0, code 7, within the page's bound
        n_no_answer++;
        t.exp_local = 1'b1;
        t.exp_err   = 1'b1;
        t.exp_codes = 8'(1 << CodeNoAnswer);
        t.exp_rdata = '0;
        t.exp_dc    = '0;
        void'(model.check(
            lat >= 1 && lat <= AonWaitMax,
            $sformatf(
                "cycle %0d: %s answered unavailable after %0d cycles", kc, t.convert2string(), lat)
        ));
        // A wait ended by the time-out (not a local answer, no reset): the request crossed or
        // is still crossing, and is performed on its edge.
        if (lat > LocalLat && !t.performed && !t.aon_rst) late = t;
        lat = LocalLat;
      end else begin
        // Answered without err: only as the model performed it, never a stale value
        n_rst_normal++;
        void'(model.check(
            t.performed,
            $sformatf(
                "cycle %0d: %s answered, not as unavailable, but not performed",
                kc,
                t.convert2string())
        ));
        // A stopped clk_aon delays the answer up to the time-out
        if (t.aon_stop && lat > CrossLatMax && lat <= AonWaitMax) lat = CrossLatMax;
      end
    end
    if (t.exp_local) begin
      n_local++;
      void'(model.check(
          lat == LocalLat,
          $sformatf(
              "cycle %0d: %s answered after %0d cycles, expected %0d (local)",
              kc,
              t.convert2string(),
              lat,
              LocalLat)
      ));
    end else begin
      n_cross++;
      if (lat < cross_lat_min) cross_lat_min = lat;
      if (lat > cross_lat_max) cross_lat_max = lat;
      void'(model.check(
          lat >= CrossLatMin && lat <= CrossLatMax,
          $sformatf(
              "cycle %0d: %s answered after %0d cycles, expected %0d to %0d",
              kc,
              t.convert2string(),
              lat,
              CrossLatMin,
              CrossLatMax)
      ));
      void'(model.check(
          t.performed,
          $sformatf(
              "cycle %0d: %s answered before its performing aon edge %0d",
              kc,
              t.convert2string(),
              t.acc_aon + PerformEdge)
      ));
    end
    if (!t.exp_local && t.we && t.off == 16'(wdt_model::OffStatus) && !t.exp_err &&
        model.hto == 0 && !model.stage1)
      clear_rsp_cycle = kc;
    check_data(t, kc);
    // The access event comes with every err answer, in the same cycle
    if (t.err === 1'b1 && wvif.err_access.valid === 1'b1) begin
      void'(model.check(
          wvif.err_access.src == idscp_pkg::ErrSrcWatchdog &&
          wvif.err_access.sev == idscp_pkg::SevUncorrectable &&
          wvif.err_access.addr == idscp_pkg::PhysAddrW'(addr_of(
              t
          )) && wvif.err_access.requester.kind == t.kind && wvif.err_access.requester.hart == t.hart
              && wvif.err_access.syndrome[7:3] == 5'b01000 && code < 8 && t.exp_codes[code[2:0]],
          $sformatf(
              {
                "cycle %0d: %s: access event src %0d sev %0d addr %010h syndrome %02h ",
                "req %0d/%0d, expected codes %08b"
              },
              kc,
              t.convert2string(),
              wvif.err_access.src,
              wvif.err_access.sev,
              wvif.err_access.addr,
              wvif.err_access.syndrome,
              wvif.err_access.requester.kind,
              wvif.err_access.requester.hart,
              t.exp_codes)
      ));
    end
  endfunction

  // 100 ps after the core edge that begins cycle kc.
  virtual function void drive(longint unsigned kc);
    wdt_cross_txn out;
    bit           exp_acc_ev;
    handed_over();
    out = out_txn();
    if (wvif.rst_aon_n !== 1'b1) begin
      aon_rst_seen = 1'b1;
      aon_rst_kc   = kc;
      if (out != null) out.aon_rst = 1'b1;
      if (late != null) late.aon_rst = 1'b1;
    end
    if (wvif.aon_stop === 1'b1) begin
      aon_stop_seen = 1'b1;
      aon_stop_kc   = kc;
      if (out != null) out.aon_stop = 1'b1;
    end
    super.drive(kc);
    exp_acc_ev = (vif.rsp_valid === 1'b1) && (vif.rsp.err === 1'b1);
    void'(model.check(
        wvif.err_access.valid === exp_acc_ev,
        $sformatf(
            "cycle %0d: err_access_o valid %0b, expected %0b",
            kc,
            wvif.err_access.valid,
            exp_acc_ev)
    ));
    // req_ready stays low while an access waits for its answer
    out = out_txn();
    if (out != null) begin
      void'(model.check(
          vif.req_ready === 1'b0,
          $sformatf(
              "cycle %0d: req_ready high while %s waits", kc, out.convert2string())
      ));
    end
    idscp_dv_report::debug(
        name, $sformatf(
        "cycle %0d: valid %0b addr %08h ready %0b", kc, vif.req_valid, vif.req.addr, vif.req_ready
        ));
  endfunction

  // 100 ps before the core edge that ends cycle kc (no aon edge is that close to it), after
  // ae aon edges: the access that edge accepts and the model's access check of it.
  function void accept(longint unsigned kc, int unsigned ae);
    wdt_cross_txn t;
    idscp_reg_txn rt = handshake(kc);
    if (rt == null) return;
    void'($cast(t, rt));
    // Hand-over on the core edge after the accepting one; its aon edge count is taken just
    // after that edge (handed_over)
    t.handover_ps = longint'($time) + 100 + aon_clk.core_period_ps;
    t.acc_aon     = ae;
    model.decide(t);
    ->accepted;
    t.exp_valid = 1'b1;
    idscp_dv_report::debug(name, $sformatf(
                           "cycle %0d: accepted %s we %0b local %0b err %0b",
                           kc,
                           t.convert2string(),
                           t.we,
                           t.exp_local,
                           t.exp_err
                           ));
  endfunction

endclass
