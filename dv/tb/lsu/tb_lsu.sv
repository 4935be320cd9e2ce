// Testbench of the load-store unit (idscp_lsu) with the AXI4 manager (idscp_axi_mgr) and the
// AXI4 memory agent on its port, the TCM subsystem on its TCM port and a register block on its
// register port. Each hart of the configuration runs a random stream of loads, stores, LR/SC,
// AMOs and fences; the testbench follows the pipeline contract (one request per cycle, response
// one cycle later, a replayed request is re-issued after the hart's wake pulse) and checks every
// response against lsu_model. Error events go to the error-event scoreboard.
// Tests: lsu_random, lsu_conflict, lsu_errors, lsu_stream (+ops=<n> per hart); directed:
// lsu_unc_repeat, lsu_store_pressure, lsu_store_order, lsu_cancel, lsu_inject, lsu_burst,
// lsu_snoop, lsu_mgr, lsu_ecc_store, lsu_unc_irq, lsu_pf_victim, lsu_sb_merge, lsu_probe_merge,
// lsu_mgr_wlate, lsu_mgr_wgrant, lsu_unc_handler, lsu_ecc_stuck, lsu_sb_perr_window,
// lsu_b2b_discard, lsu_zilsd, lsu_lru, lsu_ecc_stress, lsu_ecc_b2b, lsu_scrub,
// lsu_scrub_traffic, lsu_scrub_busy, lsu_unc_abandon, lsu_unc_halt, lsu_fault_replay,
// lsu_tcm_b2b, lsu_scrub_store, lsu_pf_error, lsu_tcm_fair (one file each,
// test_lsu_<name>.sv). +zilsd adds 8-byte loads and stores to the random streams; a random
// stream's name may end in _s<N> (a list line pinning +verilator+seed+N). Each issue carries
// the pipeline's reissue bit (rp_ops).
module tb_lsu #(
    parameter int unsigned Config = 0
);

  import idscp_pkg::*;
  import idscp_axi_pkg::*;
  import idscp_cmp_pkg::*;
  import idscp_dv_pkg::*;

  localparam idscp_cfg_pkg::idscp_cfg_t Cfg = idscp_cfg_pkg::get_cfg(Config);
  localparam int unsigned NumHarts = Cfg.NumHarts;

  `include "lsu_model.sv"

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1250ps clk = ~clk;
  end

  idscp_dv_watchdog #(.DefaultMaxCycles(1_500_000)) u_watchdog (.clk_i(clk));

  // Load-store unit
  logic lsu_req_valid;
  lsu_req_t lsu_req;
  logic lsu_rsp_valid;
  lsu_rsp_t lsu_rsp;
  logic [NumHarts-1:0] lsu_wake;
  logic [NumHarts-1:0] hart_cancel;
  logic [NumHarts-1:0] hart_idle;
  // The pipeline's halt (driven by lsu_unc_halt) and the unit's pending uncached accesses
  logic [NumHarts-1:0] unc_hold;
  logic [NumHarts-1:0] unc_pend;
  logic ic_inv_req;
  logic ic_inv_busy;
  logic dc_inv_req;
  logic dc_inv_busy;
  logic tcm_req_valid;
  logic tcm_req_ready;
  idscp_tcm_req_t tcm_req;
  logic tcm_rsp_valid;
  idscp_tcm_rsp_t tcm_rsp;
  logic reg_req_valid;
  logic reg_req_ready;
  idscp_reg_req_t reg_req;
  logic reg_rsp_valid;
  idscp_reg_rsp_t reg_rsp;
  axi_mgr_req_t lsu_axi_req;
  axi_mgr_rsp_t lsu_axi_rsp;
  idscp_err_event_t lsu_err[idscp_lsu_pkg::LsuNumErr];
  idscp_err_inj_t lsu_inj[idscp_lsu_pkg::LsuNumInj];
  logic lsu_inj_done[idscp_lsu_pkg::LsuNumInj];
  idscp_tcm_snoop_t [1:0] tcm_snoop;
  idscp_err_inj_t [2:0] tcm_inj;
  logic [2:0] tcm_inj_done;
  // Control-core data port of the TCM, driven by directed tests (DTCM writes that the
  // reservations must see)
  logic ctrl_d_valid;
  logic ctrl_d_ready;
  idscp_tcm_req_t ctrl_d_req;
  // AXI4 manager
  axi_mgr_req_t client_req[4];
  axi_mgr_rsp_t client_rsp[4];
  axi_mgr_req_t mgr_req;
  axi_mgr_rsp_t mgr_rsp;
  idscp_err_event_t mgr_err[idscp_axi_mgr_pkg::AxiMgrNumErr];
  // TCM (compute data port only)
  idscp_tcm_cfg_t tcm_cfg;
  idscp_err_event_t [idscp_tcm_pkg::TcmNumErr-1:0] tcm_err;
  logic tcm_init_done;
  idscp_tcm_rsp_t unused_rsp[4];
  logic unused_ready[4];
  logic unused_rsp_valid[4];
  int unsigned reg_ready_pct = 60;
  // Data-cache scrubber: off unless a test turns it on (the other tests plant upsets that a
  // lookup must find).
  logic scrub_en = 1'b0;
  logic [15:0] scrub_interval = 16'd16;

  idscp_lsu #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .lsu_req_valid_i (lsu_req_valid),
      .lsu_req_i       (lsu_req),
      .lsu_rsp_valid_o (lsu_rsp_valid),
      .lsu_rsp_o       (lsu_rsp),
      .lsu_wake_o      (lsu_wake),
      .hart_cancel_i   (hart_cancel),
      .hart_idle_o     (hart_idle),
      .hart_unc_hold_i (unc_hold),
      .hart_unc_pend_o (unc_pend),
      .ic_inv_req_o    (ic_inv_req),
      .ic_inv_busy_i   (ic_inv_busy),
      .dc_inv_req_i    (dc_inv_req),
      .dc_inv_busy_o   (dc_inv_busy),
      .dc_scrub_en_i   (scrub_en),
      .scrub_interval_i(scrub_interval),
      .tcm_req_valid_o (tcm_req_valid),
      .tcm_req_ready_i (tcm_req_ready),
      .tcm_req_o       (tcm_req),
      .tcm_rsp_valid_i (tcm_rsp_valid),
      .tcm_rsp_i       (tcm_rsp),
      .tcm_wr_snoop_i  (tcm_snoop),
      .reg_req_valid_o (reg_req_valid),
      .reg_req_ready_i (reg_req_ready),
      .reg_req_o       (reg_req),
      .reg_rsp_valid_i (reg_rsp_valid),
      .reg_rsp_i       (reg_rsp),
      .axi_req_o       (lsu_axi_req),
      .axi_rsp_i       (lsu_axi_rsp),
      .inj_i           (lsu_inj),
      .inj_done_o      (lsu_inj_done),
      .err_o           (lsu_err)
  );

  // Clients 0, 1 and 3 of the manager (control core, instruction cache and debug module ports at
  // the top level), driven by directed tests; idle otherwise.
  axi_mgr_req_t cl0_req;
  axi_mgr_req_t cl1_req;
  axi_mgr_req_t cl3_req;

  always_comb begin
    client_req[0] = cl0_req;
    client_req[1] = cl1_req;
    client_req[2] = lsu_axi_req;
    client_req[3] = cl3_req;
  end
  assign lsu_axi_rsp = client_rsp[2];

  idscp_axi_mgr #(
      .Cfg(Cfg),
      .NumClients(4)
  ) u_mgr (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .cli_rst_i   (1'b0),
      .win_cfg_i   (WinCfgReset),
      .client_req_i(client_req),
      .client_rsp_o(client_rsp),
      .mgr_req_o   (mgr_req),
      .mgr_rsp_i   (mgr_rsp),
      .err_o       (mgr_err)
  );

  idscp_axi_if axi (
      .clk_i (clk),
      .rst_ni(rst_n)
  );
  axi_mgr_req_t conn_req;
  axi_mgr_rsp_t mgr_rsp_raw;

  idscp_axi_mgr_conn u_conn (
      .axi  (axi),
      .req_i(conn_req),
      .rsp_o(mgr_rsp_raw)
  );

  // R-channel modifier between the SoC port and the manager, armed by a test for the next burst
  // of one ID class (then disarmed): MgShort sets RLAST on the second beat and hides the rest;
  // MgLong clears RLAST on the fourth beat and adds a fifth beat with RLAST (the memory is held
  // meanwhile); MgPoison sets the RUSER poison bit on beat mg_poison_beat.
  typedef enum int {
    MgNone,
    MgShort,
    MgLong,
    MgPoison
  } mg_mode_e;

  mg_mode_e            mg_mode = MgNone;
  axi_id_class_e       mg_class;
  bit            [5:0] mg_id;  // ID of the burst being modified
  int unsigned         mg_beat = 0;
  int unsigned         mg_poison_beat = 0;
  bit                  mg_extra = 1'b0;
  int unsigned         mg_done = 0;

  always_comb begin
    mgr_rsp  = mgr_rsp_raw;
    conn_req = mgr_req;
    if (mg_extra) begin
      mgr_rsp.r_valid  = 1'b1;
      mgr_rsp.r.id     = axi_mgr_id_t'(mg_id);
      mgr_rsp.r.data   = 64'h0BAD_0BAD_0BAD_0BAD;
      mgr_rsp.r.resp   = RespOkay;
      mgr_rsp.r.last   = 1'b1;
      mgr_rsp.r.user   = '0;
      conn_req.r_ready = 1'b0;
    end else if (mgr_rsp_raw.r_valid && mg_mode != MgNone && mgr_rsp_raw.r.id.class_ == mg_class &&
                 (mg_beat == 0 || 6'(mgr_rsp_raw.r.id) == mg_id)) begin
      unique case (mg_mode)
        MgShort: begin
          if (mg_beat == 1) mgr_rsp.r.last = 1'b1;
          if (mg_beat >= 2) mgr_rsp.r_valid = 1'b0;
        end
        MgLong: begin
          if (mg_beat == 3) mgr_rsp.r.last = 1'b0;
        end
        default: begin
          if (mg_beat == mg_poison_beat) mgr_rsp.r.user[RUserPoison] = 1'b1;
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      mg_extra <= 1'b0;
      mg_beat  <= 0;
    end else if (mg_extra) begin
      mg_extra <= 1'b0;
    end else if (mgr_rsp_raw.r_valid && conn_req.r_ready && mg_mode != MgNone &&
                 mgr_rsp_raw.r.id.class_ == mg_class &&
                 (mg_beat == 0 || 6'(mgr_rsp_raw.r.id) == mg_id)) begin
      // Only the mode's own burst is counted; the ready of the manager's R FIFO is taken from
      // the request it drives.
      if (mgr_req.r_ready) begin
        mg_id   <= 6'(mgr_rsp_raw.r.id);
        mg_beat <= mg_beat + 1;
        if (mgr_rsp_raw.r.last) begin
          mg_beat <= 0;
          mg_done++;
          if (mg_mode == MgLong) mg_extra <= 1'b1;
          mg_mode <= MgNone;
        end
      end
    end
  end

  logic unused_tcm_sup_mm;

  idscp_tcm #(
      .Cfg(Cfg)
  ) u_tcm (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .rst_tmr_ni         ({3{rst_n}}),
      .cfg_i              (tcm_cfg),
      .ctrl_d_req_valid_i (ctrl_d_valid),
      .ctrl_d_req_ready_o (ctrl_d_ready),
      .ctrl_d_req_i       (ctrl_d_req),
      .ctrl_d_rsp_valid_o (unused_rsp_valid[0]),
      .ctrl_d_rsp_o       (unused_rsp[0]),
      .ctrl_if_req_valid_i(1'b0),
      .ctrl_if_req_ready_o(unused_ready[1]),
      .ctrl_if_req_i      ('0),
      .ctrl_if_rsp_valid_o(unused_rsp_valid[1]),
      .ctrl_if_rsp_o      (unused_rsp[1]),
      .sub_req_valid_i    (1'b0),
      .sub_req_ready_o    (unused_ready[2]),
      .sub_req_i          ('0),
      .sub_rsp_valid_o    (unused_rsp_valid[2]),
      .sub_rsp_o          (unused_rsp[2]),
      .cmp_d_req_valid_i  (tcm_req_valid),
      .cmp_d_req_ready_o  (tcm_req_ready),
      .cmp_d_req_i        (tcm_req),
      .cmp_d_rsp_valid_o  (tcm_rsp_valid),
      .cmp_d_rsp_o        (tcm_rsp),
      .cmp_if_req_valid_i (1'b0),
      .cmp_if_req_ready_o (unused_ready[3]),
      .cmp_if_req_i       ('0),
      .cmp_if_rsp_valid_o (unused_rsp_valid[3]),
      .cmp_if_rsp_o       (unused_rsp[3]),
      .err_o              (tcm_err),
      .init_done_o        (tcm_init_done),
      .inj_i              (tcm_inj),
      .inj_done_o         (tcm_inj_done),
      .wr_snoop_o         (tcm_snoop),
      .sup_mismatch_o     (unused_tcm_sup_mm)
  );

  tb_reg_responder u_regs (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .req_valid_i(reg_req_valid),
      .req_ready_o(reg_req_ready),
      .req_i      (reg_req),
      .rsp_valid_o(reg_rsp_valid),
      .rsp_o      (reg_rsp),
      .ready_pct  (reg_ready_pct)
  );

  // Instruction cache invalidation responder: busy from the cycle after the request for a few
  // cycles.
  int unsigned ic_busy_left = 0;
  always @(posedge clk) begin
    if (ic_inv_req) ic_busy_left <= $urandom_range(6, 1);
    else if (ic_busy_left != 0) ic_busy_left <= ic_busy_left - 1;
  end
  assign ic_inv_busy = (ic_busy_left != 0);

  // ------------------------------------------------------------------------------------------
  // Harts and checking
  // ------------------------------------------------------------------------------------------
  lsu_model model;
  idscp_axi_mem_agent mem_agent;
  idscp_err_scoreboard err_sb;
  int unsigned checks = 0;
  longint unsigned cyc = 0;
  lsu_req_t hart_op[4][$];  // remaining operations per hart
  bit hart_wait[4];  // replayed, waiting for the wake
  bit flush_now[4];  // answered fault or FENCE.I completion in this cycle: not issued
  bit flush_cand[4];
  longint unsigned wait_since[4];
  int unsigned replays = 0;
  int unsigned retries = 0;  // responses with the data-like retry bit
  int unsigned n_cancelled = 0;
  int unsigned done_ops = 0;
  int unsigned faults_seen = 0;
  int unsigned sc_ok = 0;
  int unsigned sc_fail = 0;
  longint unsigned load_bytes = 0;
  bit issued;
  bit issued_cancel;  // the issued request's hart was cancelled
  bit cancel_set[4];  // set by a test: hart_cancel_i from the next request on
  // Set by a directed test: the hart's next completed operation must fault, with this poison.
  bit force_fault[4];
  bit force_poison[4];
  int issued_hart;
  lsu_req_t issued_req;
  int unsigned issue_pct = 90;
  // Directed tests: issue_rr picks the next candidate hart after the last one issued (the
  // pipeline's round-robin thread select) instead of a random one. acc_start is the cycle of an
  // operation's first issue, acc_wait_max the longest first-issue-to-completion wait per hart.
  bit issue_rr = 1'b0;
  int unsigned rr_last = 0;
  longint unsigned acc_start[4];
  longint unsigned acc_wait_max[4];
  bit zilsd_en = 1'b0;  // +zilsd: the random streams include 8-byte loads and stores
  bit [31:0] hot[8];
  // Directed tests: a held hart is not issued; a replay of a hart with hold_on_replay set holds
  // it (the pipeline keeps it parked past its wake).
  bit hart_hold[4];
  bit hold_on_replay[4];
  // The pipeline's replay record, per operation: the operations of each hart answered replay
  // at their last issue and not completed since; an issue of one of them carries reissue (see
  // the load-store unit page, "Uncached accesses"). A test that abandons an operation (a trap
  // in the pipeline) removes it with rp_forget.
  lsu_req_t rp_ops[4][$];
  // Response of the last operation each hart completed (directed tests).
  bit [31:0] done_rdata[4];
  longint unsigned done_cyc[4];
  // Register-bus requests in acceptance order and AXI4 transactions as the monitor publishes
  // them (writes at their B, reads at their last beat).
  idscp_reg_req_t reg_log[$];
  idscp_axi_txn axi_log[$];
  mailbox #(idscp_axi_txn) axi_mbx = new();

  function automatic bit tb_check(bit cond, string msg);
    checks++;
    return idscp_dv_report::check(cond, "tb_lsu", msg);
  endfunction

  // Refill bandwidth: R data accepted at the SoC port on data-cache refill IDs.
  longint unsigned refill_bytes = 0;
  always @(posedge clk) begin
    if (rst_n && axi.r_valid && axi.r_ready && axi.r_id[5:3] == 3'(IdClassDcacheRefill)) begin
      refill_bytes <= refill_bytes + 8;
    end
  end

  always @(posedge clk) begin
    if (rst_n && reg_req_valid === 1'b1 && reg_req_ready === 1'b1) reg_log.push_back(reg_req);
  end

  initial begin : axi_collect
    idscp_axi_txn t;
    forever begin
      axi_mbx.get(t);
      axi_log.push_back(t);
    end
  end

  always @(posedge clk) begin
    if (err_sb != null && rst_n) begin
      foreach (lsu_err[i]) err_sb.observe(lsu_err[i]);
      foreach (mgr_err[i]) err_sb.observe(mgr_err[i]);
      foreach (tcm_err[i]) err_sb.observe(tcm_err[i]);
      err_sb.tick();
    end
  end

  function automatic lsu_req_t mk(int h, lsu_op_e op, bit [31:0] addr, lsu_size_e size,
                                  bit [31:0] wdata, idscp_amo_e amo = AmoNone);
    lsu_req_t r;
    r.hart     = HartIdW'(h);
    r.op       = op;
    r.amo      = amo;
    r.size     = size;
    r.sign_ext = ($urandom_range(1) == 1);
    r.addr     = addr;
    r.wdata    = wdata;
    r.wdata_hi = $urandom;  // used by 8-byte stores only
    r.priv_m   = 1'b0;
    r.reissue  = 1'b0;  // set at issue from rp_ops
    return r;
  endfunction

  function automatic int rp_find(int h, lsu_req_t r);
    r.reissue = 1'b0;
    foreach (rp_ops[h][i]) if (rp_ops[h][i] == r) return i;
    return -1;
  endfunction

  function automatic void rp_forget(int h, lsu_req_t r);
    int i = rp_find(h, r);
    if (i >= 0) rp_ops[h].delete(i);
  endfunction

  // One cycle: check last cycle's response, collect wakes, issue one request.
  task automatic step();
    @(negedge clk);
    cyc++;
    if (issued) begin
      void'(tb_check(lsu_rsp_valid === 1'b1, $sformatf("cycle %0d: no response", cyc)));
      void'(tb_check(lsu_rsp.hart == HartIdW'(issued_hart), "response for the wrong hart"));
      if (idscp_dv_report::verbose) begin
        idscp_dv_report::debug("tb_lsu", $sformatf(
                               "cycle %0d hart %0d %s %s size %0d addr %08h wdata %08h",
                               cyc,
                               issued_hart,
                               issued_req.op.name(),
                               issued_req.amo.name(),
                               32'(issued_req.size),
                               issued_req.addr,
                               issued_req.wdata
                               ));
        idscp_dv_report::debug("tb_lsu", $sformatf(
                               "  -> replay %0b retry %0b fault %0b rdata %08h",
                               lsu_rsp.replay,
                               lsu_rsp.retry,
                               lsu_rsp.fault,
                               lsu_rsp.rdata
                               ));
      end
      if (issued_cancel) begin
        // A cancelled hart's request: refused (replay), no wake, no effect; the operation stays
        // queued for the test to drop or keep.
        void'(tb_check(
            lsu_rsp.replay && !lsu_rsp.fault,
            $sformatf(
                "cycle %0d: cancelled hart %0d answered replay %0b fault %0b",
                cyc,
                issued_hart,
                lsu_rsp.replay,
                lsu_rsp.fault)
        ));
        n_cancelled++;
        // A request in the cycle of a replay response to its hart would be discarded.
        flush_now[issued_hart] = 1'b1;
      end else if (lsu_rsp.retry === 1'b1) begin
        // Data unusable (a double-bit error): no effect, no fault, no wake; the pipeline flushes
        // the hart (the unit discards a request of the hart in this cycle) and performs the
        // operation again.
        void'(tb_check(
            !lsu_rsp.replay && !lsu_rsp.fault,
            $sformatf(
                "cycle %0d: retry with replay %0b fault %0b", cyc, lsu_rsp.replay, lsu_rsp.fault)
        ));
        void'(tb_check(
            issued_req.op inside {LsuLoad, LsuLr, LsuAmo},
            $sformatf(
                "cycle %0d: retry of a %s", cyc, issued_req.op.name())
        ));
        retries++;
        rp_forget(issued_hart, issued_req);
        flush_now[issued_hart] = 1'b1;
      end else if (lsu_rsp.replay) begin
        replays++;
        if (rp_find(issued_hart, issued_req) < 0) begin
          lsu_req_t r = issued_req;
          r.reissue = 1'b0;
          rp_ops[issued_hart].push_back(r);
        end
        if (hold_on_replay[issued_hart]) hart_hold[issued_hart] = 1'b1;
        hart_wait[issued_hart]  = 1'b1;
        wait_since[issued_hart] = cyc;
      end else begin
        // A fault or a FENCE.I completion flushes the hart's next request in the pipeline, and
        // the unit discards one sent in this cycle: the hart is not issued in this cycle.
        if (lsu_rsp.fault || issued_req.op == LsuFenceI) flush_now[issued_hart] = 1'b1;
        rp_forget(issued_hart, issued_req);
        if (cyc - acc_start[issued_hart] > acc_wait_max[issued_hart]) begin
          acc_wait_max[issued_hart] = cyc - acc_start[issued_hart];
        end
        check_done(issued_hart, issued_req);
      end
    end else begin
      void'(
          tb_check(lsu_rsp_valid !== 1'b1, $sformatf("cycle %0d: response without request", cyc)));
    end
    for (int h = 0; h < NumHarts; h++) begin
      if (hart_cancel[h] === 1'b1) begin
        // The wait of a cancelled hart is dropped (no wake comes), and so is its reservation.
        void'(tb_check(
            lsu_wake[h] !== 1'b1, $sformatf("cycle %0d: hart %0d woken while cancelled", cyc, h)
        ));
        hart_wait[h] = 1'b0;
        model.resv_valid[h] = 1'b0;
        rp_ops[h].delete();
      end
      if (hart_wait[h] && lsu_wake[h] === 1'b1 && !(issued && issued_hart == h)) begin
        hart_wait[h] = 1'b0;
      end
      if (hart_wait[h] && cyc - wait_since[h] > 20000) begin
        void'(tb_check(1'b0, $sformatf("hart %0d never woken after its replay", h)));
        hart_wait[h] = 1'b0;
      end
    end
    issued = 1'b0;
    lsu_req_valid = 1'b0;
    flush_cand = flush_now;
    flush_now = '{default: 1'b0};
    // Cancel levels requested by a test take effect with this cycle's request.
    for (int h = 0; h < NumHarts; h++) hart_cancel[h] = cancel_set[h];
    if ($urandom_range(99) < issue_pct) begin
      int cand[$];
      for (int h = 0; h < NumHarts; h++) begin
        if (!hart_wait[h] && !hart_hold[h] && !flush_cand[h] && hart_op[h].size() > 0) begin
          cand.push_back(h);
        end
      end
      if (cand.size() > 0) begin
        issued_hart = cand[$urandom_range(cand.size()-1)];
        if (issue_rr) begin
          issued_hart = cand[0];
          foreach (cand[i]) begin
            if (cand[i] > int'(rr_last)) begin
              issued_hart = cand[i];
              break;
            end
          end
          rr_last = issued_hart;
        end
        issued_req = hart_op[issued_hart][0];
        issued_req.reissue = (rp_find(issued_hart, issued_req) >= 0);
        if (!issued_req.reissue) acc_start[issued_hart] = cyc;
        issued = 1'b1;
        issued_cancel = (hart_cancel[issued_hart] === 1'b1);
        lsu_req_valid = 1'b1;
        lsu_req = issued_req;
      end
    end
  endtask

  task automatic check_done(int h, lsu_req_t r);
    bit        exp_fault = model.faults(r) || force_fault[h];
    bit        predictable;
    bit [31:0] exp;
    void'(hart_op[h].pop_front());
    done_ops++;
    done_rdata[h] = lsu_rsp.rdata;
    done_cyc[h]   = cyc;
    void'(tb_check(
        lsu_rsp.fault == exp_fault,
        $sformatf(
            "cycle %0d hart %0d op %s addr %08h: fault %0b, expected %0b",
            cyc,
            h,
            r.op.name(),
            r.addr,
            lsu_rsp.fault,
            exp_fault)
    ));
    if (force_fault[h]) begin
      void'(tb_check(
          lsu_rsp.poison == force_poison[h],
          $sformatf(
              "cycle %0d hart %0d op %s addr %08h: poison %0b, expected %0b",
              cyc,
              h,
              r.op.name(),
              r.addr,
              lsu_rsp.poison,
              force_poison[h])
      ));
      force_fault[h]  = 1'b0;
      force_poison[h] = 1'b0;
    end
    if (lsu_rsp.fault) faults_seen++;
    // A compute access the TCM firewall blocks is reported by the TCM.
    if (exp_fault && lsu_rsp.fault && ((model.region(
            r.addr
        ) == RegionItcm && r.op != LsuLoad) || model.in_private(
            r.addr
        ))) begin
      idscp_err_expect x = err_sb.expect_event(
          ErrSrcFirewall, SevUncorrectable, 40'(r.addr), 3, "LSU access blocked by the TCM firewall"
      );
      x.check_requester = 1'b1;
      x.requester = '{kind: SrcHart, hart: HartIdW'(h)};
      x.optional = (r.op != LsuLoad && r.op != LsuStore);  // an atomic may fault in the LSU
    end
    if (exp_fault || lsu_rsp.fault) return;
    exp = model.apply(r, predictable);
    if (r.op == LsuSc) begin
      if (lsu_rsp.rdata == 0) sc_ok++;
      else sc_fail++;
    end
    if (r.op == LsuLoad) load_bytes += 64'(model.nbytes(r.size));
    if (predictable && r.op == LsuLoad && r.size == LsuSizeDouble) begin
      void'(tb_check(
          lsu_rsp.rdata_hi == model.res_hi,
          $sformatf(
              "cycle %0d hart %0d 8-byte load addr %08h: rdata_hi %08h, model %08h",
              cyc,
              h,
              r.addr,
              lsu_rsp.rdata_hi,
              model.res_hi)
      ));
    end
    if (predictable && r.op inside {LsuLoad, LsuLr, LsuSc, LsuAmo}) begin
      void'(tb_check(
          lsu_rsp.rdata == exp,
          $sformatf(
              "cycle %0d hart %0d %s%s size %0d addr %08h: rdata %08h, model %08h",
              cyc,
              h,
              r.op.name(),
              (r.op == LsuAmo) ? {" ", r.amo.name()} : "",
              r.size,
              r.addr,
              lsu_rsp.rdata,
              exp)
      ));
    end
  endtask

  // The engine: one process (one call site of step(), inlined once by the simulator).
  bit engine_run = 1'b0;
  initial begin : engine
    wait (engine_run);
    forever step();
  end

  `include "test_lsu.sv"
  `include "test_lsu_unc_repeat.sv"
  `include "test_lsu_store_pressure.sv"
  `include "test_lsu_store_order.sv"
  `include "test_lsu_cancel.sv"
  `include "test_lsu_inject.sv"
  `include "test_lsu_burst.sv"
  `include "test_lsu_snoop.sv"
  `include "test_lsu_mgr.sv"
  `include "test_lsu_ecc_store.sv"
  `include "test_lsu_unc_irq.sv"
  `include "test_lsu_pf_victim.sv"
  `include "test_lsu_sb_merge.sv"
  `include "test_lsu_probe_merge.sv"
  `include "test_lsu_mgr_wlate.sv"
  `include "test_lsu_mgr_wgrant.sv"
  `include "test_lsu_unc_handler.sv"
  `include "test_lsu_ecc_stuck.sv"
  `include "test_lsu_sb_perr_window.sv"
  `include "test_lsu_b2b_discard.sv"
  `include "test_lsu_zilsd.sv"
  `include "test_lsu_lru.sv"
  `include "test_lsu_ecc_stress.sv"
  `include "test_lsu_ecc_b2b.sv"
  `include "test_lsu_scrub.sv"
  `include "test_lsu_scrub_busy.sv"
  `include "test_lsu_unc_abandon.sv"
  `include "test_lsu_unc_halt.sv"
  `include "test_lsu_fault_replay.sv"
  `include "test_lsu_tcm_b2b.sv"
  `include "test_lsu_scrub_store.sv"
  `include "test_lsu_pf_error.sv"
  `include "test_lsu_tcm_fair.sv"

  initial begin
    string test_name;
    int unsigned ops;
    idscp_axi_mem_cfg mcfg;
    if (!$value$plusargs("test=%s", test_name)) test_name = "lsu_random";
    if (!$value$plusargs("ops=%d", ops)) ops = 1500;
    idscp_dv_report::verbose = $test$plusargs("dv_verbose");
    tcm_cfg.starve_limit     = 8'(Cfg.StarveLimitReset);
    tcm_cfg.scrub_en         = 1'b0;
    tcm_cfg.scrub_interval   = '0;
    lsu_req_valid            = 1'b0;
    lsu_req                  = '0;
    hart_cancel              = '0;
    unc_hold                 = '0;
    ctrl_d_valid             = 1'b0;
    cl0_req                  = '0;
    cl1_req                  = '0;
    cl3_req                  = '0;
    zilsd_en                 = $test$plusargs("zilsd");
    ctrl_d_req               = '0;
    tcm_inj                  = '0;
    foreach (lsu_inj[i]) lsu_inj[i] = ErrInjNone;
    dc_inv_req = 1'b0;
    issued     = 1'b0;
    for (int h = 0; h < 4; h++) begin
      hart_wait[h]      = 1'b0;
      cancel_set[h]     = 1'b0;
      force_fault[h]    = 1'b0;
      force_poison[h]   = 1'b0;
      hart_hold[h]      = 1'b0;
      hold_on_replay[h] = 1'b0;
      acc_start[h]      = 0;
      acc_wait_max[h]   = 0;
    end
    {axi.aw_ready, axi.w_ready, axi.ar_ready, axi.b_valid, axi.r_valid} = '0;
    mcfg = new();
    mem_agent = new("axi_mem", axi, mcfg);
    mem_agent.monitor.connect(axi_mbx);
    model  = new(Cfg.ItcmBytes, Cfg.DtcmBytes, mem_agent.mem.pattern_seed);
    err_sb = new("err_sb");
    // The register slots read zero before they are written (tb_reg_responder).
    for (int unsigned a = 0; a < 256; a++) model.mem.write_byte(64'(PeriphBase) + 64'(a), 8'h0);
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    mem_agent.start();
    @(negedge clk);
    rst_n = 1'b1;
    while (tcm_init_done !== 1'b1) @(posedge clk);
    engine_run = 1'b1;
    case (test_name)
      "lsu_unc_repeat":                           test_unc_repeat();
      "lsu_store_pressure":                       test_store_pressure();
      "lsu_store_order":                          test_store_order();
      "lsu_cancel":                               test_lsu_cancel();
      "lsu_inject":                               test_lsu_inject();
      "lsu_burst":                                test_lsu_burst();
      "lsu_snoop":                                test_lsu_snoop();
      "lsu_mgr":                                  test_lsu_mgr();
      "lsu_ecc_store":                            test_lsu_ecc_store();
      "lsu_unc_irq":                              test_lsu_unc_irq();
      "lsu_pf_victim":                            test_lsu_pf_victim();
      "lsu_sb_merge":                             test_lsu_sb_merge();
      "lsu_probe_merge", "lsu_probe_merge_zilsd": test_lsu_probe_merge();
      "lsu_mgr_wlate":                            test_lsu_mgr_wlate();
      "lsu_mgr_wgrant":                           test_lsu_mgr_wgrant();
      "lsu_unc_handler":                          test_lsu_unc_handler();
      "lsu_ecc_stuck":                            test_lsu_ecc_stuck();
      "lsu_sb_perr_window":                       test_lsu_sb_perr_window();
      "lsu_b2b_discard":                          test_lsu_b2b_discard();
      "lsu_zilsd":                                test_lsu_zilsd();
      "lsu_lru":                                  test_lsu_lru();
      "lsu_ecc_stress":                           test_lsu_ecc_stress();
      "lsu_ecc_b2b":                              test_lsu_ecc_b2b();
      "lsu_scrub":                                test_lsu_scrub();
      "lsu_scrub_traffic":                        test_lsu_scrub_traffic(ops);
      "lsu_scrub_busy":                           test_lsu_scrub_busy();
      "lsu_unc_abandon":                          test_lsu_unc_abandon();
      "lsu_unc_halt":                             test_lsu_unc_halt();
      "lsu_fault_replay":                         test_lsu_fault_replay();
      "lsu_tcm_b2b":                              test_lsu_tcm_b2b();
      "lsu_scrub_store":                          test_lsu_scrub_store();
      "lsu_pf_error":                             test_lsu_pf_error();
      "lsu_tcm_fair":                             test_lsu_tcm_fair();
      default:                                    run_test(test_name, ops);
    endcase
    err_sb.final_check();
    if (mem_agent.cfg.hostile != null) begin
      idscp_dv_report::info("tb_lsu", mem_agent.cfg.hostile.summary());
    end
    idscp_dv_report::finish_test(checks + err_sb.checks);
  end

endmodule
