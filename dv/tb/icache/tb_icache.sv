// Testbench of the instruction cache (idscp_icache) at its own ports, written from the
// architecture specification ("Instruction cache port") and the instruction cache's unit page.
//
// A front-end driver issues at most one fetch per cycle for the configuration's harts and keeps
// the port contract: the response is checked exactly one cycle after acceptance, a hart that
// got hit = 0 requests again only after its ic_wake pulse (or, as the front end may, once in
// the response cycle itself when spec_issue_pct allows it). The AXI4 memory agent (random
// latency, back-pressure, reordering, error lines) serves refills from a memory preloaded with
// random words; a TCM responder grants ITCM reads at random and injects err and poison, and a
// model of the ITCM bypass gives the expected TCM request, answer and wake of each cycle. Every
// hit is compared with tb_icache_ref; fetches outside the ITCM and memory window must fault;
// AR requests, TCM requests, wakes, the invalidation timing and the error events are checked.
// Parity upsets flip one bit of a tag or data RAM word (mem_q of the RAM model) by hierarchical
// reference. An R-channel modifier between the memory agent and the cache ends a chosen burst
// early, extends it past four beats or sets the RUSER poison bit on one beat. Hart cancel and
// error injection are driven by the tests. Tests: icache_random, icache_errors, icache_inv,
// icache_hum, icache_cancel, icache_inject, icache_burst, icache_lru, icache_same_set,
// icache_tag_port, icache_perr_both, icache_scrub, icache_scrub_traffic, icache_scrub_busy,
// icache_itcm_wait.
module tb_icache #(
    parameter int unsigned Config = 0
);

  import idscp_pkg::*;
  import idscp_axi_pkg::*;
  import idscp_cmp_pkg::*;
  import idscp_dv_pkg::*;

  localparam idscp_cfg_pkg::idscp_cfg_t Cfg = idscp_cfg_pkg::get_cfg(Config);
  localparam int unsigned NumHarts = Cfg.NumHarts;
  localparam int unsigned Ways = Cfg.IcacheWays;
  localparam int unsigned Sets = Cfg.IcacheBytes / (Cfg.IcacheWays * Cfg.LineBytes);
  localparam int unsigned IdxW = $clog2(Sets);
  localparam int unsigned TagW = 31 - (5 + IdxW);
  localparam int unsigned TagRamW = TagW + 2;
  localparam int unsigned DataRamW = 66;
  localparam int unsigned WaySpan = Sets * 32;  // bytes between two lines of one set

  `include "tb_icache_ref.sv"

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1250ps clk = ~clk;
  end

  idscp_dv_watchdog #(.DefaultMaxCycles(2_000_000)) u_watchdog (.clk_i(clk));

  // ------------------------------------------------------------------------------------------
  // Design under test
  // ------------------------------------------------------------------------------------------
  logic                            ic_req_valid;
  logic                            ic_req_ready;
  ic_req_t                         ic_req;
  logic                            ic_rsp_valid;
  ic_rsp_t                         ic_rsp;
  logic             [NumHarts-1:0] ic_wake;
  logic                            inv_req;
  logic                            inv_busy;
  logic                            tcm_req_valid;
  logic                            tcm_req_ready;
  idscp_tcm_req_t                  tcm_req;
  logic                            tcm_rsp_valid;
  idscp_tcm_rsp_t                  tcm_rsp;
  axi_mgr_req_t                    axi_req;
  axi_mgr_rsp_t                    axi_rsp;
  axi_mgr_req_t                    conn_req;
  axi_mgr_rsp_t                    axi_rsp_raw;
  idscp_err_event_t                err_ev                  [3];
  logic             [NumHarts-1:0] hart_cancel;
  logic             [NumHarts-1:0] hart_idle;
  idscp_err_inj_t                  inj                     [2];
  logic                            inj_done                [2];
  // Scrubber: off unless a test turns it on (the other tests plant upsets that a lookup must
  // find).
  logic                            scrub_en = 1'b0;
  logic             [        15:0] scrub_interval = 16'd16;

  idscp_icache #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .ic_req_valid_i  (ic_req_valid),
      .ic_req_ready_o  (ic_req_ready),
      .ic_req_i        (ic_req),
      .ic_rsp_valid_o  (ic_rsp_valid),
      .ic_rsp_o        (ic_rsp),
      .ic_wake_o       (ic_wake),
      .hart_cancel_i   (hart_cancel),
      .hart_idle_o     (hart_idle),
      .inv_req_i       (inv_req),
      .inv_busy_o      (inv_busy),
      .tcm_req_valid_o (tcm_req_valid),
      .tcm_req_ready_i (tcm_req_ready),
      .tcm_req_o       (tcm_req),
      .tcm_rsp_valid_i (tcm_rsp_valid),
      .tcm_rsp_i       (tcm_rsp),
      .axi_req_o       (axi_req),
      .axi_rsp_i       (axi_rsp),
      .scrub_en_i      (scrub_en),
      .scrub_interval_i(scrub_interval),
      .inj_i           (inj),
      .inj_done_o      (inj_done),
      .err_o           (err_ev)
  );

  idscp_axi_if axi (
      .clk_i (clk),
      .rst_ni(rst_n)
  );
  idscp_axi_mgr_conn u_conn (
      .axi  (axi),
      .req_i(conn_req),
      .rsp_o(axi_rsp_raw)
  );

  // ------------------------------------------------------------------------------------------
  // R-channel modifier, one burst at a time per refill ID index (armed by a test, disarmed at
  // the end of that burst): MgShort sets RLAST on the second beat and hides the third and
  // fourth; MgLong clears RLAST on the fourth beat and adds a fifth beat with RLAST (the agent
  // is held meanwhile); MgPoison sets the RUSER poison bit on beat mg_poison_beat.
  // ------------------------------------------------------------------------------------------
  typedef enum int {
    MgNone,
    MgShort,
    MgLong,
    MgPoison
  } mg_mode_e;

  mg_mode_e    mg_mode                         [8];
  // Hold of the last beat of the next burst of an ID index (rh_arm): the beat is hidden and the
  // agent held until the cycle rh_release is high; rh_held is high while the agent presents it.
  bit          rh_arm                          [8];
  bit          rh_release = 1'b0;
  bit          rh_held;
  int unsigned mg_beat                         [8];
  int unsigned mg_poison_beat = 0;
  bit          mg_extra = 1'b0;
  axi_mgr_id_t mg_extra_id;
  int unsigned mg_done = 0;  // bursts modified

  initial foreach (mg_mode[i]) mg_mode[i] = MgNone;
  initial foreach (rh_arm[i]) rh_arm[i] = 1'b0;

  always_comb begin
    automatic int unsigned idx = int'(axi_rsp_raw.r.id.index);
    axi_rsp  = axi_rsp_raw;
    conn_req = axi_req;
    rh_held  = axi_rsp_raw.r_valid && rh_arm[idx] && mg_beat[idx] == 3;
    if (rh_held && !rh_release) begin
      axi_rsp.r_valid  = 1'b0;
      conn_req.r_ready = 1'b0;
    end else if (mg_extra) begin
      axi_rsp.r_valid  = 1'b1;
      axi_rsp.r.id     = mg_extra_id;
      axi_rsp.r.data   = 64'hDEAD_BEEF_0BAD_F00D;
      axi_rsp.r.resp   = RespOkay;
      axi_rsp.r.last   = 1'b1;
      axi_rsp.r.user   = '0;
      conn_req.r_ready = 1'b0;
    end else if (axi_rsp_raw.r_valid) begin
      unique case (mg_mode[idx])
        MgShort: begin
          if (mg_beat[idx] == 1) axi_rsp.r.last = 1'b1;
          if (mg_beat[idx] >= 2) axi_rsp.r_valid = 1'b0;
        end
        MgLong: begin
          if (mg_beat[idx] == 3) axi_rsp.r.last = 1'b0;
        end
        MgPoison: begin
          if (mg_beat[idx] == mg_poison_beat) axi_rsp.r.user[RUserPoison] = 1'b1;
        end
        default: begin
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (mg_beat[i]) mg_beat[i] <= 0;
      mg_extra <= 1'b0;
    end else if (mg_extra) begin
      mg_extra <= 1'b0;
    end else if (rst_n && axi_rsp_raw.r_valid && conn_req.r_ready) begin
      automatic int unsigned idx = int'(axi_rsp_raw.r.id.index);
      mg_beat[idx] <= mg_beat[idx] + 1;
      if (axi_rsp_raw.r.last) begin
        mg_beat[idx] <= 0;
        if (rh_arm[idx]) rh_arm[idx] <= 1'b0;
        if (mg_mode[idx] != MgNone) mg_done++;
        if (mg_mode[idx] == MgLong) begin
          mg_extra    <= 1'b1;
          mg_extra_id <= axi_rsp_raw.r.id;
        end
        mg_mode[idx] <= MgNone;
      end
    end
  end

  function automatic bit cancel_of(int h);
    for (int g = 0; g < NumHarts; g++) if (g == h) return hart_cancel[g];
    return 1'b1;
  endfunction

  idscp_axi_mem_agent mem_agent;
  tb_icache_ref       ref_m;
  int unsigned        checks = 0;
  longint unsigned    cyc = 0;

  function automatic bit tb_check(bit cond, string msg);
    checks++;
    return idscp_dv_report::check(cond, "tb_icache", $sformatf("cycle %0d: %s", cyc, msg));
  endfunction

  // ------------------------------------------------------------------------------------------
  // TCM responder: grants at random (or, with tcm_grant_period > 0, only in one cycle of every
  // tcm_grant_period); a granted read is answered in the next cycle with the ITCM word, err and
  // poison at random.
  // ITCM bypass model (unit page, "ITCM bypass"), updated at the end of every cycle: one entry
  // per hart (idle, wait, fill, ready) and the round-robin head over the waiting entries. The
  // TCM request must be the head entry's read while one waits, else exactly the accepted ITCM
  // fetch of a hart that is not cancelled and whose entry is idle. The answer of each ITCM fetch
  // (m_c1_*) and the cycle of each wake after an ITCM hit = 0 come from the model.
  // ------------------------------------------------------------------------------------------
  typedef enum int {
    MIdle,
    MWait,
    MFill,
    MReady
  } m_state_e;

  longint unsigned exp_wake_cycle[4];  // the driver's cycle of the next expected wake
  int unsigned tcm_grant_pct = 70;
  int unsigned tcm_grant_period = 0;
  int unsigned tcm_err_pct = 0;
  bit tcm_sent_err;
  bit tcm_sent_poison;
  bit [63:0] tcm_sent_data;
  int unsigned tcm_grants = 0;
  int unsigned tcm_refusals = 0;
  longint unsigned tcm_cyc = 0;
  m_state_e m_st[4];
  bit [31:0] m_addr[4];
  bit m_err[4];
  int unsigned m_head = 0;
  bit m_c1_valid = 1'b0;  // an ITCM fetch of a hart that is not cancelled
  int unsigned m_c1_hart;
  bit [31:0] m_c1_addr;
  bit m_c1_hit;  // served (the model's answer)
  bit m_c1_err;
  bit m_c1_shadow = 1'b0;  // sent in the cycle of its hart's own unserved answer
  bit m_wake_due[4];  // an ITCM hit = 0 whose wake the model has to place
  int unsigned n_itcm_ent_hit = 0;  // fetches served from their entry
  int unsigned n_itcm_wait = 0;  // entries that started to wait

  initial begin
    for (int h = 0; h < 4; h++) begin
      m_st[h]       = MIdle;
      m_wake_due[h] = 1'b0;
    end
  end

  function automatic void model_reset();
    for (int h = 0; h < 4; h++) begin
      m_st[h]       = MIdle;
      m_wake_due[h] = 1'b0;
    end
    m_head      = 0;
    m_c1_valid  = 1'b0;
    m_c1_shadow = 1'b0;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tcm_rsp_valid <= 1'b0;
      tcm_req_ready <= 1'b0;
      model_reset();
    end else begin
      automatic bit                 f_valid;
      automatic int unsigned        f_h;
      automatic bit          [31:0] f_addr;
      automatic bit                 any_wait = 1'b0;
      automatic bit                 exp_valid;
      automatic bit          [31:0] exp_addr;
      automatic int unsigned        exp_hart;
      automatic bit                 gnt;
      automatic bit                 ent_gnt;
      automatic bit                 fe_gnt;
      automatic bit                 fe_hit;
      automatic bit                 c1_miss;
      automatic bit                 live_miss;
      automatic m_state_e           nx              [4];
      tcm_cyc++;
      f_h = int'(ic_req.hart);
      f_addr = ic_req.addr;
      f_valid = ic_req_valid && ic_req_ready &&
          ref_m.region(ic_req.addr) == tb_icache_ref::RegItcm && !cancel_of(f_h) && f_h < NumHarts;
      for (int h = 0; h < NumHarts; h++) if (m_st[h] == MWait) any_wait = 1'b1;
      if (any_wait) begin
        exp_valid = !cancel_of(int'(m_head));
        exp_addr  = m_addr[m_head];
        exp_hart  = m_head;
      end else begin
        exp_valid = f_valid && m_st[f_h] == MIdle;
        exp_addr  = f_addr;
        exp_hart  = f_h;
      end
      void'(tb_check(
          tcm_req_valid === exp_valid,
          $sformatf(
              "TCM request valid %0b, expected %0b (fetch %08h of hart %0d valid %0b ready %0b)",
              tcm_req_valid,
              exp_valid,
              ic_req.addr,
              ic_req.hart,
              ic_req_valid,
              ic_req_ready)
      ));
      if (tcm_req_valid && exp_valid) begin
        void'(tb_check(
            tcm_req.we == 1'b0 && tcm_req.be == 8'hFF && tcm_req.amo == AmoNone &&
                       tcm_req.src.kind == SrcHart && int'(tcm_req.src.hart) == exp_hart &&
                       tcm_req.addr == exp_addr,
            $sformatf(
                "TCM request fields: addr %08h we %0b be %02h src %0d/%0d, expected %08h hart %0d",
                tcm_req.addr,
                tcm_req.we,
                tcm_req.be,
                tcm_req.src.kind,
                tcm_req.src.hart,
                exp_addr,
                exp_hart)
        ));
        if (tcm_req_ready) tcm_grants++;
        else tcm_refusals++;
      end
      // The responder answers the request presented; the model follows its own expectation
      // (a difference has failed the check above).
      gnt     = exp_valid && tcm_req_ready;
      ent_gnt = any_wait && gnt;
      fe_gnt  = !any_wait && gnt;
      tcm_rsp_valid <= tcm_req_valid && tcm_req_ready;
      if (tcm_req_valid && tcm_req_ready) begin
        tcm_sent_data   = ref_m.read_itcm(tcm_req.addr);
        tcm_sent_err    = ($urandom_range(99) < tcm_err_pct);
        tcm_sent_poison = ($urandom_range(99) < tcm_err_pct);
        tcm_rsp.rdata  <= tcm_sent_data;
        tcm_rsp.err    <= tcm_sent_err;
        tcm_rsp.poison <= tcm_sent_poison;
      end else begin
        tcm_rsp <= '{rdata: {$urandom, $urandom}, err: 1'($urandom), poison: 1'($urandom)};
      end
      if (tcm_grant_period > 0) tcm_req_ready <= ((tcm_cyc + 1) % tcm_grant_period) == 0;
      else tcm_req_ready <= ($urandom_range(99) < tcm_grant_pct);
      // The fetch of this cycle: served from its entry, or by the TCM's grant.
      fe_hit = f_valid && (m_st[f_h] == MFill || m_st[f_h] == MReady) && m_addr[f_h] == f_addr;
      // The fetch in C1 (accepted in the last cycle) that was not served.
      // A fetch sent in the cycle of its hart's own unserved answer changes no entry (the front
      // end drops it); a waiting entry takes the word of a newer unserved fetch.
      c1_miss = m_c1_valid && !m_c1_hit;
      live_miss = c1_miss && !m_c1_shadow;
      // Entries.
      for (int h = 0; h < NumHarts; h++) begin
        automatic bit mine = live_miss && m_c1_hart == h;
        nx[h] = m_st[h];
        case (m_st[h])
          MIdle: if (mine) nx[h] = MWait;
          MWait: begin
            if (ent_gnt && m_head == h && !(mine && m_c1_addr != m_addr[h])) nx[h] = MFill;
          end
          default: begin
            if (mine && m_c1_addr != m_addr[h]) nx[h] = MWait;
            else if (inv_req || (fe_hit && f_h == h)) nx[h] = MIdle;
            else nx[h] = MReady;
          end
        endcase
        if (cancel_of(h)) nx[h] = MIdle;
        if (nx[h] == MWait && mine) begin
          if (m_st[h] != MWait) n_itcm_wait++;
          m_addr[h] = m_c1_addr;
        end
        if (c1_miss && m_c1_hart == h && !cancel_of(h)) m_wake_due[h] = 1'b1;
      end
      if (ent_gnt) m_err[m_head] = tcm_sent_err || tcm_sent_poison;
      for (int h = 0; h < NumHarts; h++) m_st[h] = nx[h];
      // Head: kept while its entry waits and was not granted, else the next waiting entry after
      // it (itself when no other waits).
      if (m_st[m_head] != MWait || ent_gnt) begin
        for (int k = 1; k < NumHarts; k++) begin
          automatic int unsigned i = (m_head + k) % NumHarts;
          if (m_st[i] == MWait) begin
            m_head = i;
            break;
          end
        end
      end
      // Wakes after an ITCM hit = 0: in the first cycle whose entry state is not wait.
      for (int h = 0; h < NumHarts; h++) begin
        if (cancel_of(h)) m_wake_due[h] = 1'b0;
        if (m_wake_due[h] && m_st[h] != MWait) begin
          exp_wake_cycle[h] = cyc + 1;
          m_wake_due[h] = 1'b0;
        end
      end
      // The answer of this cycle's ITCM fetch, checked in the next cycle.
      m_c1_shadow = f_valid && live_miss && m_c1_hart == f_h;
      m_c1_valid = f_valid;
      m_c1_hart = f_h;
      m_c1_addr = f_addr;
      m_c1_hit = fe_gnt || fe_hit;
      if (fe_gnt) m_c1_err = tcm_sent_err || tcm_sent_poison;
      else if (fe_hit) m_c1_err = m_err[f_h];
      if (fe_hit) n_itcm_ent_hit++;
    end
  end

  // ------------------------------------------------------------------------------------------
  // AXI4 requests: fields, and refills in flight per hart (the AR ID index is the hart).
  // ------------------------------------------------------------------------------------------
  bit refill_open[4];
  longint unsigned refill_open_since[4];
  int unsigned ar_count[bit [31:0]];  // line address -> refills requested
  bit miss_line[4][bit [31:0]];  // lines a hart got hit = 0 on, not yet hit

  function automatic bit any_other_refill(int h);
    for (int g = 0; g < NumHarts; g++) begin
      if (g != h && refill_open[g]) return 1'b1;
    end
    return 1'b0;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int h = 0; h < 4; h++) refill_open[h] = 1'b0;
    end else begin
      void'(tb_check(
          !axi_req.aw_valid && !axi_req.w_valid && axi_req.b_ready && axi_req.r_ready,
          "AW/W driven, or B/R not ready"
      ));
      if (axi_req.ar_valid && axi_rsp.ar_ready) begin
        automatic bit [31:0] line = axi_req.ar.addr[31:0];
        automatic int h = int'(axi_req.ar.id.index);
        void'(tb_check(
            axi_req.ar.id.class_ == IdClassIcacheRefill && h < NumHarts,
            $sformatf(
                "AR ID %02h", axi_req.ar.id)
        ));
        void'(tb_check(
            axi_req.ar.addr[39:32] == 0 && line[31] && line[4:0] == 0 &&
                       axi_req.ar.len == 8'd3 && axi_req.ar.size == 3'd3 &&
                       axi_req.ar.burst == BurstIncr && axi_req.ar.cache == 4'b1111 &&
                       axi_req.ar.prot == 3'b100,
            $sformatf(
                "AR fields: addr %010h len %0d size %0d burst %0d cache %b prot %b",
                axi_req.ar.addr,
                axi_req.ar.len,
                axi_req.ar.size,
                axi_req.ar.burst,
                axi_req.ar.cache,
                axi_req.ar.prot)
        ));
        if (h < NumHarts) begin
          void'(tb_check(
              miss_line[h].exists(
                  line
              ),
              $sformatf(
                  "AR of hart %0d for line %08h on which it has no outstanding miss", h, line)
          ));
          void'(tb_check(!refill_open[h], $sformatf("second refill of hart %0d", h)));
          refill_open[h] = 1'b1;
          refill_open_since[h] = cyc;
        end
        if (ar_count.exists(line)) ar_count[line]++;
        else ar_count[line] = 1;
      end
      if (axi_rsp.r_valid && axi_req.r_ready && axi_rsp.r.last) begin
        refill_open[int'(axi_rsp.r.id.index)%4] = 1'b0;
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Error events: every event must match one expected upset, each upset gives exactly one.
  // ------------------------------------------------------------------------------------------
  typedef struct {
    idscp_err_src_e  src;
    idscp_err_sev_e  sev;
    bit [39:0]       addr;
    bit [7:0]        syn;
    bit [7:0]        syn_mask;
    int              hart;
    longint unsigned deadline;
    bit              seen;
    bit              scrub;     // from the scrubber: requester SrcScrub, hart 0
  } exp_ev_t;

  exp_ev_t     exp_ev          [$];
  int unsigned events_seen = 0;

  // Port of each source (unit page, "Errors").
  function automatic int unsigned ev_port(idscp_err_src_e src);
    if (src == ErrSrcIcacheTag) return 0;
    if (src == ErrSrcIcacheData) return 1;
    return 2;
  endfunction

  // An event matches an expected one of its port: source, address, the syndrome bits the test
  // names, severity, and the requester: the hart of the lookup, or the scrubber.
  function automatic bit ev_match(exp_ev_t x, idscp_err_event_t ev, int p);
    bit req_ok;
    if (x.seen || x.src != ev.src || ev_port(x.src) != p || x.addr != ev.addr) return 1'b0;
    if ((ev.syndrome & x.syn_mask) != x.syn || ev.sev != x.sev) return 1'b0;
    if (x.scrub) req_ok = ev.requester.kind == SrcScrub && ev.requester.hart == '0;
    else req_ok = ev.requester.kind == SrcHart && int'(ev.requester.hart) == x.hart;
    return req_ok;
  endfunction

  always @(posedge clk) begin
    for (int p = 0; p < 3; p++) begin
      if (rst_n && err_ev[p].valid) begin
        automatic bit found = 1'b0;
        events_seen++;
        idscp_dv_report::info("tb_icache", $sformatf(
                              "cycle %0d: error event %s addr %010h syndrome %02h hart %0d",
                              cyc,
                              err_ev[p].src.name(),
                              err_ev[p].addr,
                              err_ev[p].syndrome,
                              err_ev[p].requester.hart
                              ));
        foreach (exp_ev[i]) begin
          if (ev_match(exp_ev[i], err_ev[p], p)) begin
            exp_ev[i].seen = 1'b1;
            found = 1'b1;
            break;
          end
        end
        void'(tb_check(
            found,
            $sformatf(
                "unexpected event on port %0d: %s sev %s addr %010h syndrome %02h hart %0d/%0d",
                p,
                err_ev[p].src.name(),
                err_ev[p].sev.name(),
                err_ev[p].addr,
                err_ev[p].syndrome,
                err_ev[p].requester.kind,
                err_ev[p].requester.hart)
        ));
      end
    end
  end

  // Checks that every expected event was seen by its deadline; drops the old entries.
  task automatic check_events_done();
    for (int i = exp_ev.size() - 1; i >= 0; i--) begin
      if (exp_ev[i].seen) begin
        checks++;
        exp_ev.delete(i);
      end else if (exp_ev[i].deadline < cyc) begin
        void'(tb_check(
            1'b0,
            $sformatf(
                "expected %s event (addr %010h hart %0d) not seen",
                exp_ev[i].src.name(),
                exp_ev[i].addr,
                exp_ev[i].hart)
        ));
        exp_ev.delete(i);
      end
    end
  endtask

  // ------------------------------------------------------------------------------------------
  // Parity upsets: one bit of a tag or data word of one way, flipped at a negative edge in the
  // arrays of the unit page ("Arrays"): the metadata RAM holds one set per row, {data parity of
  // words 3..0, parity, valid, tag}, the data parity of word k in bits TagRamW + 2k (bits 31:0)
  // and TagRamW + 2k + 1 (bits 63:32); the data RAM holds the 64-bit words. A data bit index is
  // one of the injection word {parity 63:32, parity 31:0, data}: 0 to 63 in the data RAM, 64
  // and 65 in the metadata.
  // ------------------------------------------------------------------------------------------

  bit                        inj_req = 1'b0;
  bit                        inj_data;
  int unsigned               inj_way;
  int unsigned               inj_idx;
  int unsigned               inj_bit;
  int unsigned               peek_set = 0;
  logic        [TagRamW-1:0] peek_tag       [Ways];

  for (genvar gw = 0; gw < Ways; gw++) begin : g_ram
    assign peek_tag[gw] = u_dut.gen_way[gw].u_way.u_meta_ram.u_ram.mem_q[peek_set][TagRamW-1:0];
    always @(negedge clk) begin
      if (inj_req && inj_way == gw) begin
        automatic int unsigned set = inj_data ? inj_idx / 4 : inj_idx;
        automatic int unsigned mbit;
        if (inj_data && inj_bit < 64) begin
          u_dut.gen_way[gw].u_way.u_data_ram.u_ram.mem_q[inj_idx][inj_bit] =
              ~u_dut.gen_way[gw].u_way.u_data_ram.u_ram.mem_q[inj_idx][inj_bit];
        end else begin
          mbit = inj_data ? TagRamW + 2 * (inj_idx % 4) + (inj_bit - 64) : inj_bit;
          u_dut.gen_way[gw].u_way.u_meta_ram.u_ram.mem_q[set][mbit] =
              ~u_dut.gen_way[gw].u_way.u_meta_ram.u_ram.mem_q[set][mbit];
        end
      end
    end
  end

  task automatic flip_bit(bit data, int unsigned way, int unsigned idx, int unsigned bit_i);
    inj_data = data;
    inj_way  = way;
    inj_idx  = idx;
    inj_bit  = bit_i;
    inj_req  = 1'b1;
    @(negedge clk);
    #100ps;
    inj_req = 1'b0;
  endtask

  // The way whose tag RAM word holds a valid tag of addr (array layout of the unit page:
  // parity, valid, tag), or -1.
  function automatic int way_of(bit [31:0] addr);
    for (int w = 0; w < Ways; w++) begin
      if (peek_tag[w][TagW] && peek_tag[w][TagW-1:0] == addr[30:5+IdxW]) return w;
    end
    return -1;
  endfunction

  `include "tb_icache_driver.sv"
  `include "test_icache_random.sv"
  `include "test_icache_errors.sv"
  `include "test_icache_inv.sv"
  `include "test_icache_hum.sv"
  `include "test_icache_cancel.sv"
  `include "test_icache_inject.sv"
  `include "test_icache_burst.sv"
  `include "test_icache_lru.sv"
  `include "test_icache_same_set.sv"
  `include "test_icache_tag_port.sv"
  `include "test_icache_perr_both.sv"
  `include "test_icache_scrub.sv"
  `include "test_icache_scrub_busy.sv"
  `include "test_icache_itcm_wait.sv"

  initial begin
    string            test_name;
    idscp_axi_mem_cfg mcfg;
    if (!$value$plusargs("test=%s", test_name)) test_name = "icache_random";
    ic_req_valid = 1'b0;
    ic_req = '0;
    inv_req = 1'b0;
    hart_cancel = '0;
    inj[0] = ErrInjNone;
    inj[1] = ErrInjNone;
    {axi.aw_ready, axi.w_ready, axi.ar_ready, axi.b_valid, axi.r_valid} = '0;
    mcfg = new();
    mem_agent = new("axi_mem", axi, mcfg);
    ref_m = new(Cfg.ItcmBytes, Cfg.DtcmBytes, mem_agent.mem);
    drv_init();
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    mem_agent.start();
    @(negedge clk);
    rst_n   = 1'b1;
    drv_run = 1'b1;
    case (test_name)
      "icache_random": test_icache_random();
      "icache_errors": test_icache_errors();
      "icache_inv":    test_icache_inv();
      "icache_hum":    test_icache_hum();
      "icache_cancel": test_icache_cancel();
      "icache_inject": test_icache_inject();
      "icache_burst":  test_icache_burst();
      "icache_lru":    test_icache_lru();
      "icache_same_set": test_icache_same_set();
      "icache_tag_port": test_icache_tag_port();
      "icache_perr_both": test_icache_perr_both();
      "icache_scrub": test_icache_scrub();
      "icache_scrub_traffic": test_icache_scrub_traffic();
      "icache_scrub_busy": test_icache_scrub_busy();
      "icache_itcm_wait": test_icache_itcm_wait();
      default: idscp_dv_report::error("tb_icache", {"unknown test ", test_name});
    endcase
    drain();
    check_events_done();
    mem_agent.final_check();
    print_stats();
    idscp_dv_report::finish_test(checks);
  end

endmodule
