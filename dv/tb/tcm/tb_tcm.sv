// Testbench of the TCM subsystem (idscp_tcm) against the reference model tcm_model (with its
// arbitration model tcm_arb_model), written from the TCM subsystem page. One engine drives the
// five ports every cycle (requests at the falling edge, decided from the model), checks each
// port's ready and each bank's scrubber request and grant against the model's arbitration,
// applies accepted requests to the model at the rising edge, checks the responses one cycle
// later and every error event through the error-event scoreboard, the waiting bounds of the
// specification on every bank in every cycle (tcm_bound_monitor), and the DTCM write snoop one
// cycle after each acceptance. The scrubber's grants are predicted exactly while no word holds
// an injected error (scrub_exact); otherwise a scrubber read may be followed by a write-back,
// and while a test sets scrub_relaxed a cycle in which a bank grants nothing is not checked.
// Tests: tcm_random, tcm_starve, tcm_ecc, tcm_reset, tcm_scrub, tcm_scrub_wait,
// tcm_scrub_collide, tcm_inject, tcm_upset, tcm_upset_collide, tcm_sup_upset, tcm_voter,
// tcm_fw_low, tcm_pair, tcm_pair_torn, tcm_pair_ecc, tcm_pair_starve, tcm_pair_random,
// tcm_intermittent, tcm_place, tcm_place_dtcm (+cycles=<n>). A compute 8-byte block access is
// checked against the model's two-bank rule and its wait bounds.
module tb_tcm #(
    parameter int unsigned Config = 0
);

  import idscp_pkg::*;
  import idscp_dv_pkg::*;
  import idscp_tcm_pkg::*;

  localparam idscp_cfg_pkg::idscp_cfg_t Cfg = idscp_cfg_pkg::get_cfg(Config);
  localparam int unsigned ItcmIdxW = $clog2(Cfg.ItcmBytes / 8);
  localparam int unsigned DtcmIdxW = $clog2(Cfg.DtcmBytes / 8);

  `include "tcm_arb_model.sv"
  `include "tcm_model.sv"
  `include "tcm_bound_monitor.sv"

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1250ps clk = ~clk;
  end

  idscp_dv_watchdog #(.DefaultMaxCycles(400_000)) u_watchdog (.clk_i(clk));

  // Ports: 0 ctrl_d, 1 ctrl_if, 2 sub, 3 cmp_d, 4 cmp_if.
  idscp_tcm_cfg_t                   tcm_cfg;
  logic                             req_valid    [5];
  logic                             req_ready    [5];
  idscp_tcm_req_t                   req          [5];
  logic                             rsp_valid    [5];
  idscp_tcm_rsp_t                   rsp          [5];
  idscp_err_event_t [TcmNumErr-1:0] err;
  logic                             init_done;
  idscp_err_inj_t   [          2:0] inj;
  logic             [          2:0] inj_done;
  idscp_tcm_snoop_t [          1:0] wr_snoop;
  logic                             sup_mismatch;

  idscp_tcm #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .rst_tmr_ni         ({3{rst_n}}),
      .cfg_i              (tcm_cfg),
      .ctrl_d_req_valid_i (req_valid[0]),
      .ctrl_d_req_ready_o (req_ready[0]),
      .ctrl_d_req_i       (req[0]),
      .ctrl_d_rsp_valid_o (rsp_valid[0]),
      .ctrl_d_rsp_o       (rsp[0]),
      .ctrl_if_req_valid_i(req_valid[1]),
      .ctrl_if_req_ready_o(req_ready[1]),
      .ctrl_if_req_i      (req[1]),
      .ctrl_if_rsp_valid_o(rsp_valid[1]),
      .ctrl_if_rsp_o      (rsp[1]),
      .sub_req_valid_i    (req_valid[2]),
      .sub_req_ready_o    (req_ready[2]),
      .sub_req_i          (req[2]),
      .sub_rsp_valid_o    (rsp_valid[2]),
      .sub_rsp_o          (rsp[2]),
      .cmp_d_req_valid_i  (req_valid[3]),
      .cmp_d_req_ready_o  (req_ready[3]),
      .cmp_d_req_i        (req[3]),
      .cmp_d_rsp_valid_o  (rsp_valid[3]),
      .cmp_d_rsp_o        (rsp[3]),
      .cmp_if_req_valid_i (req_valid[4]),
      .cmp_if_req_ready_o (req_ready[4]),
      .cmp_if_req_i       (req[4]),
      .cmp_if_rsp_valid_o (rsp_valid[4]),
      .cmp_if_rsp_o       (rsp[4]),
      .err_o              (err),
      .init_done_o        (init_done),
      .inj_i              (inj),
      .inj_done_o         (inj_done),
      .wr_snoop_o         (wr_snoop),
      .sup_mismatch_o     (sup_mismatch)
  );

  // ------------------------------------------------------------------------------------------
  // Engine state
  // ------------------------------------------------------------------------------------------
  tcm_model model;
  idscp_err_scoreboard err_sb;
  idscp_tcm_cov cov;
  int unsigned checks = 0;
  longint unsigned cyc = 0;
  // Expected responses of the requests accepted at the last edge.
  bit exp_valid[5];
  bit [63:0] exp_rdata[5];
  bit exp_err[5];
  bit exp_poison[5];
  bit exp_dknown[5];
  // Expected DTCM write snoop of the requests accepted at the last edge, per DTCM bank.
  bit exp_snoop_valid[2];
  bit [31:2] exp_snoop_addr[2];
  int unsigned snoops = 0;
  // The scrubber may take bank cycles that the model does not predict.
  bit scrub_relaxed = 1'b0;
  int unsigned scrub_events = 0;  // ErrSrcScrub events seen
  int unsigned scrub_run[3];  // current run of denied cycles of each bank's scrubber request
  int unsigned scrub_run_max[3];
  int unsigned scrub_gnts[3];
  int unsigned inj_done_cnt[3];
  longint unsigned last_acc_cyc[5];
  // Bank busy with a pending write: certain, or possible (the write may have been dropped).
  bit busy_sure[3][longint unsigned];
  bit busy_maybe[3][longint unsigned];
  longint unsigned rmw_cycle[3];
  bit [31:0] rmw_word[3];
  longint unsigned last_touch[string];
  // Directed requests per port (held until accepted), then random traffic.
  idscp_tcm_req_t dir_q[5][$];
  bit random_on = 1'b0;
  int unsigned valid_pct[5];
  // Current and longest runs of denied cycles of each port (a run ends with a grant or a cycle
  // without a request), and the longest of the compute ports.
  int unsigned deny_run[5];
  int unsigned max_deny_port[5];
  int unsigned max_deny_cmp = 0;
  // The waiting bounds of the specification, checked from the observed grants.
  tcm_bound_monitor mon;
  // Block accesses: share of cmp_d's random requests.
  int unsigned pair_pct = 0;
  // Cycles in which a free DTCM bank with a fixed request that the read-modify-write hold does
  // not keep back granted nothing while the block access was refused (the hold of the fixed
  // group for the block access), in all and per bank; cycles in which a waiting block access
  // let a fixed request through; cycles in which a free bank did not grant a fixed
  // read-modify-write that the model holds (the read-modify-write hold), per bank.
  int unsigned pair_hold_cycles = 0;
  int unsigned pair_hold_bank[2];
  int unsigned pair_fixed_pass = 0;
  int unsigned rmw_hold_bank[3];
  // Busy cycles of each bank from write-backs of corrected words (certain or possible), for
  // the bounds' E.
  bit wb_busy[3][longint unsigned];
  // The scrubber is predicted exactly (its grants checked; no injected error in the banks, so
  // its reads write nothing back); otherwise a scrubber grant may make the bank busy two cycles
  // later.
  bit scrub_exact = 1'b0;
  int unsigned scrub_checks = 0;
  // Last response seen on each port.
  bit [63:0] last_rdata[5];
  bit last_err[5];
  bit last_poison[5];
  int unsigned grants[5];
  int unsigned par3 = 0;
  int unsigned injected = 0;
  int unsigned inject_pct = 0;
  int unsigned fill_cycles = 0;
  int unsigned fill_len = ((Cfg.ItcmBytes > Cfg.DtcmBytes) ? Cfg.ItcmBytes : Cfg.DtcmBytes) / 8;
  bit [7:0] starve_limit_next;  // set by tests, applied by the engine
  bit scrub_en_next = 1'b0;  // likewise for the scrubber settings
  bit [15:0] scrub_interval_next = '0;
  // Windows of random traffic.
  bit [31:0] itcm_lo;
  bit [31:0] itcm_hi;
  bit [31:0] dtcm_lo;
  bit [31:0] dtcm_hi;
  bit [31:0] priv_end;
  bit [31:0] hot_i[4];
  bit [31:0] hot_d[4];

  function automatic bit tb_check(bit cond, string msg);
    checks++;
    return idscp_dv_report::check(cond, "tb_tcm", msg);
  endfunction

  function automatic idscp_src_t port_src(int port);
    idscp_src_t s;
    s.kind = (port <= 1) ? SrcCtrl : (port == 2) ? SrcAxiSub : SrcHart;
    s.hart = (port >= 3) ? HartIdW'($urandom) : '0;
    return s;
  endfunction

  function automatic idscp_tcm_req_t mk_req(int port, bit [31:0] addr, bit we, bit [7:0] be,
                                            bit [63:0] wdata, idscp_amo_e amo);
    idscp_tcm_req_t r;
    r.addr  = addr;
    r.we    = we;
    r.be    = be;
    r.wdata = wdata;
    r.amo   = amo;
    r.src   = port_src(port);
    return r;
  endfunction

  // ------------------------------------------------------------------------------------------
  // ECC injection into the RAM models (hierarchical access to the arrays)
  // ------------------------------------------------------------------------------------------
  task automatic flip_ram(bit [31:0] addr, bit [71:0] mask);
    int unsigned idx;
    if (model.in_itcm(addr)) begin
      idx = (addr & TcmRegionMask) >> 3;
      u_dut.u_itcm.u_ram.mem_q[ItcmIdxW'(idx)] ^= mask;
    end else begin
      idx = (addr & TcmRegionMask) >> 3;
      if (addr[2]) u_dut.gen_dtcm_bank[1].u_bank.u_ram.mem_q[DtcmIdxW'(idx)] ^= mask[38:0];
      else u_dut.gen_dtcm_bank[0].u_bank.u_ram.mem_q[DtcmIdxW'(idx)] ^= mask[38:0];
    end
  endtask

  // Flips nbits distinct bits of the stored code word of a known word.
  task automatic inject(bit [31:0] addr, int unsigned nbits);
    bit          [71:0] mask = '0;
    int unsigned        width = model.in_itcm(addr) ? 72 : 39;
    string              k = model.key_of(addr);
    while ($countones(mask) < nbits) mask[$urandom_range(width-1)] = 1'b1;
    flip_ram(addr, mask);
    if (model.flips.exists(k)) model.flips[k] ^= mask;
    else model.flips[k] = mask;
    if (model.flips[k] == '0) model.flips.delete(k);
    injected++;
  endtask

  // ------------------------------------------------------------------------------------------
  // Random request generation
  // ------------------------------------------------------------------------------------------
  function automatic bit [31:0] pick_itcm();
    if ($urandom_range(1) == 1) return hot_i[$urandom_range(3)];
    return itcm_lo + ($urandom_range((itcm_hi - itcm_lo) / 8 - 1) * 8);
  endfunction

  // A DTCM word; outside the private window when public is set.
  function automatic bit [31:0] pick_dtcm(bit public_only);
    bit [31:0] lo = (public_only && priv_end > dtcm_lo) ? priv_end : dtcm_lo;
    if ($urandom_range(1) == 1) return hot_d[$urandom_range(3)];
    return lo + ($urandom_range((dtcm_hi - lo) / 4 - 1) * 4);
  endfunction

  function automatic bit [31:0] pick_bad_addr();
    case ($urandom_range(
        3
    ))
      0: return ItcmBase + Cfg.ItcmBytes + ($urandom_range(255) * 4);
      1: return DtcmBase + Cfg.DtcmBytes + ($urandom_range(255) * 4);
      2: return 32'h0300_0000 + ($urandom_range(255) * 4);
      default: return 32'h000F_FFF8;
    endcase
  endfunction

  function automatic bit [31:0] pick_priv();
    return DtcmBase + ($urandom_range(Cfg.DtcmBytes / 16 - 1) * 4);
  endfunction

  function automatic bit [7:0] half_be(bit [31:0] addr, bit partial);
    bit [3:0] b = partial ? 4'($urandom_range(14, 1)) : 4'hF;
    return addr[2] ? {b, 4'h0} : {4'h0, b};
  endfunction

  function automatic idscp_tcm_req_t gen_random(int port);
    int unsigned        pick = $urandom_range(99);
    bit          [31:0] a;
    bit          [63:0] wd = {$urandom, $urandom};
    idscp_amo_e         amo = idscp_amo_e'($urandom_range(9, 1));
    bit                 cmp = (port >= 3);
    if (port == 3 && $urandom_range(99) < pair_pct) begin
      // Block accesses: reads and writes of public blocks, a few into the private window.
      a = (pick < 94) ? (pick_dtcm(1'b1) & ~32'h7) : (pick_priv() & ~32'h7);
      return mk_req(port, a, pick[0], 8'hFF, wd, AmoNone);
    end
    if (port == 1 || port == 4) begin
      // Fetch ports: ITCM reads, some errors.
      if (pick < 88) return mk_req(port, pick_itcm(), 1'b0, 8'hFF, '0, AmoNone);
      if (pick < 92) return mk_req(port, pick_dtcm(1'b1), 1'b0, 8'h0F, '0, AmoNone);
      if (pick < 94) return mk_req(port, pick_bad_addr(), 1'b0, 8'hFF, '0, AmoNone);
      if (pick < 97 && cmp) return mk_req(port, pick_itcm(), 1'b1, 8'hFF, wd, AmoNone);
      if (cmp) return mk_req(port, pick_priv(), 1'b0, 8'h0F, '0, AmoNone);
      return mk_req(port, pick_itcm(), 1'b0, 8'hFF, '0, AmoNone);
    end
    if (pick < 22) return mk_req(port, pick_itcm(), 1'b0, 8'hFF, '0, AmoNone);
    if (pick < 30) begin
      if (cmp) return mk_req(port, pick_itcm(), 1'b1, 8'hFF, wd, AmoNone);  // firewall
      return mk_req(port, pick_itcm(), 1'b1, 8'hFF, wd, AmoNone);
    end
    if (pick < 36) begin
      a = pick_itcm();
      return mk_req(port, a, 1'b1, 8'($urandom_range(254, 1)), wd, AmoNone);
    end
    if (pick < 56) begin
      a = pick_dtcm(cmp);
      return mk_req(port, a, 1'b0, half_be(a, 1'b0), '0, AmoNone);
    end
    if (pick < 68) begin
      a = pick_dtcm(cmp);
      return mk_req(port, a, 1'b1, half_be(a, 1'b0), wd, AmoNone);
    end
    if (pick < 78) begin
      a = pick_dtcm(cmp);
      return mk_req(port, a, 1'b1, half_be(a, 1'b1), wd, AmoNone);
    end
    if (pick < 90 && port == 3) begin
      a = pick_dtcm(1'b1);
      return mk_req(port, a, 1'b1, half_be(a, 1'b0), wd, amo);
    end
    if (pick < 93) begin
      return mk_req(port, pick_bad_addr(), ($urandom_range(1) == 1), 8'hFF, wd, AmoNone);
    end
    if (pick < 95) begin
      // DTCM write with strobes in the other half, or an AMO with partial strobes.
      a = pick_dtcm(cmp);
      if (port == 3 && $urandom_range(1) == 1) begin
        return mk_req(port, a, 1'b1, half_be(a, 1'b1), wd, amo);
      end
      return mk_req(port, a, 1'b1, a[2] ? 8'h01 : 8'h10, wd, AmoNone);
    end
    if (port == 3) begin
      if (pick < 97) return mk_req(port, pick_itcm(), 1'b1, 8'hFF, wd, amo);  // AMO to ITCM
      a = pick_priv();
      return mk_req(port, a, ($urandom_range(1) == 1), half_be(a, 1'b0), wd, AmoNone);
    end
    a = pick_dtcm(1'b0);
    return mk_req(port, a, 1'b0, half_be(a, 1'b0), '0, AmoNone);
  endfunction

  // A random request made predictable: partial writes, AMOs and reads need a known word.
  function automatic bit legalize(int port, inout idscp_tcm_req_t r);
    bit [7:0] full;
    if (model.is_pair(port, r)) begin
      if (!model.known({r.addr[31:3], 3'b000}) || !model.known({r.addr[31:3], 3'b100})) begin
        r.we = 1'b1;
      end
      return 1'b1;
    end
    if (model.is_err(port, r) || model.known(r.addr)) return 1'b1;
    if (port == 1 || port == 4) return 1'b0;
    full  = model.in_itcm(r.addr) ? 8'hFF : (r.addr[2] ? 8'hF0 : 8'h0F);
    r.we  = 1'b1;
    r.be  = full;
    r.amo = AmoNone;
    return 1'b1;
  endfunction

  // ------------------------------------------------------------------------------------------
  // One cycle of the engine
  // ------------------------------------------------------------------------------------------
  task automatic check_responses();
    for (int b = 0; b < 2; b++) begin
      void'(tb_check(
          wr_snoop[b].valid === exp_snoop_valid[b],
          $sformatf(
              "cycle %0d DTCM bank %0d: snoop valid %0b, expected %0b",
              cyc,
              b,
              wr_snoop[b].valid,
              exp_snoop_valid[b])
      ));
      if (exp_snoop_valid[b] && wr_snoop[b].valid === 1'b1) begin
        snoops++;
        void'(tb_check(
            wr_snoop[b].addr === exp_snoop_addr[b],
            $sformatf(
                "cycle %0d DTCM bank %0d: snoop address %08h, expected %08h",
                cyc,
                b,
                {
                  wr_snoop[b].addr, 2'b00
                },
                {
                  exp_snoop_addr[b], 2'b00
                })
        ));
      end
    end
    for (int p = 0; p < 5; p++) begin
      void'(tb_check(
          rsp_valid[p] === exp_valid[p],
          $sformatf(
              "cycle %0d port %0d: rsp_valid %0b, expected %0b", cyc, p, rsp_valid[p], exp_valid[p])
      ));
      if (!exp_valid[p] || rsp_valid[p] !== 1'b1) continue;
      last_rdata[p]  = rsp[p].rdata;
      last_err[p]    = rsp[p].err;
      last_poison[p] = rsp[p].poison;
      void'(tb_check(
          rsp[p].err === exp_err[p],
          $sformatf(
              "cycle %0d port %0d: err %0b, expected %0b", cyc, p, rsp[p].err, exp_err[p])
      ));
      if (exp_err[p] || !exp_dknown[p]) continue;
      void'(tb_check(
          rsp[p].poison === exp_poison[p],
          $sformatf(
              "cycle %0d port %0d: poison %0b, expected %0b", cyc, p, rsp[p].poison, exp_poison[p])
      ));
      if (exp_poison[p]) continue;
      void'(tb_check(
          rsp[p].rdata === exp_rdata[p],
          $sformatf(
              "cycle %0d port %0d: rdata %016h, expected %016h", cyc, p, rsp[p].rdata, exp_rdata[p])
      ));
    end
  endtask

  task automatic drive_requests();
    for (int p = 0; p < 5; p++) begin
      idscp_tcm_req_t r;
      bit v = 1'b0;
      if (dir_q[p].size() > 0) begin
        r = dir_q[p][0];
        v = 1'b1;
      end else if (random_on && $urandom_range(99) < valid_pct[p]) begin
        r = gen_random(p);
        v = legalize(p, r);
      end else begin
        r = mk_req(p, {$urandom}, 1'b0, '0, '0, AmoNone);  // idle: payload is don't care
      end
      req_valid[p] = v;
      req[p] = r;
    end
  endtask

  // The scrubber of bank b (0 ITCM, 1 and 2 the DTCM banks): its request and its grant in this
  // cycle, observed in the bank.
  function automatic bit scrub_req_of(int b);
    case (b)
      0: return u_dut.u_itcm.u_scrub.req_o === 1'b1;
      1: return u_dut.gen_dtcm_bank[0].u_bank.u_scrub.req_o === 1'b1;
      default: return u_dut.gen_dtcm_bank[1].u_bank.u_scrub.req_o === 1'b1;
    endcase
  endfunction

  function automatic bit scrub_gnt_of(int b);
    case (b)
      0: return u_dut.u_itcm.u_scrub.gnt_i === 1'b1;
      1: return u_dut.gen_dtcm_bank[0].u_bank.u_scrub.gnt_i === 1'b1;
      default: return u_dut.gen_dtcm_bank[1].u_bank.u_scrub.gnt_i === 1'b1;
    endcase
  endfunction

  function automatic string req_str(bit cand[5], bit sreq);
    return $sformatf("%0b%0b%0b%0b%0b%0b", sreq, cand[4], cand[3], cand[2], cand[1], cand[0]);
  endfunction

  function automatic string arb_str(int b);
    return $sformatf(
        "holder %0d, counts %0d/%0d, turns owed: holder %0b place %0b, scrubber wait %0d",
        model.arb.holder[b],
        model.arb.count[b][0],
        model.arb.count[b][1],
        model.arb.holder_turn[b],
        model.arb.place_turn[b],
        model.arb.scrub_wait[b]
    );
  endfunction

  // Coverage of the ITCM's grants in a compute holder's place in this cycle (the model's
  // registers before their update, the observed grant): over a fixed request or without one,
  // one due to cmp_d's DTCM holding alone (no compute holder of the ITCM), and the holder
  // granted over a fixed request while the place turn is owed.
  function automatic void cover_place(bit cand[5], bit rmw[5], int granted);
    int place = model.arb.place_port(0, cand);
    bit fixed = model.arb.fixed_first(0, cand, rmw) >= 0;
    int holder = tcm_arb_model::holder_port(model.arb.holder[0]);
    if (place >= 0 && granted == place) cov.sample_place(fixed ? 1 : 2);
    if (place >= 0 && granted == place && holder < 0) cov.sample_place(6);
    if (holder >= 0 && granted == holder && fixed && model.arb.place_turn[0]) cov.sample_place(5);
  endfunction

  // Checks the readies of the cycle against the model's arbitration and applies the accepted
  // requests (called between the falling and the rising edge, inputs settled). Grants are
  // numbered by port, 5 for the scrubber; the message of a wrong grant lists the bank's
  // requests as scrubber, cmp_if, cmp_d, sub, ctrl_if, ctrl_d and the model's registers.
  task automatic arbitrate_and_apply();
    bit cand[3][5];
    bit rmw[3][5];
    bit held[3][5];
    bit sreq[3];
    bit sgnt[3];
    bit acc[5];
    int win[3];
    bit pair = 1'b0;  // a block access requests both DTCM banks
    bit pair_gnt = 1'b0;
    bit pair_unsure = 1'b0;
    int pair_win[2];
    bit unsure[3];
    bit first;
    bit [7:0] lim_now = tcm_cfg.starve_limit;
    for (int b = 0; b < 3; b++) begin
      for (int p = 0; p < 5; p++) begin
        cand[b][p] = 1'b0;
        rmw[b][p]  = 1'b0;
        held[b][p] = 1'b0;
      end
      sreq[b] = scrub_req_of(b);
      sgnt[b] = scrub_gnt_of(b);
      void'(tb_check(
          sreq[b] == model.arb.scrub_request(
              b, tcm_cfg.scrub_en
          ),
          $sformatf(
              "cycle %0d bank %0d: scrubber request %0b, model %0b",
              cyc,
              b,
              sreq[b],
              model.arb.scrub_request(
                  b, tcm_cfg.scrub_en
              ))
      ));
    end
    void'(tb_check(
        !scrub_exact || model.flips.num() == 0,
        "the scrubber is predicted exactly while words hold injected errors"
    ));
    for (int p = 0; p < 5; p++) begin
      acc[p] = req_valid[p] && req_ready[p];
      if (req_valid[p]) begin
        int b = model.bank_of(p, req[p]);
        if (b < 0) begin
          void'(tb_check(
              req_ready[p],
              $sformatf(
                  "cycle %0d port %0d: erroring request %08h not accepted at once",
                  cyc,
                  p,
                  req[p].addr)
          ));
        end else if (b == 3) begin
          cand[1][p] = 1'b1;
          cand[2][p] = 1'b1;
          pair = 1'b1;
        end else begin
          cand[b][p] = 1'b1;
          rmw[b][p]  = model.is_rmw(p, req[p]);
          held[b][p] = model.arb.held(b, p, rmw[b][p]);
        end
      end
    end
    // A turn that may have been forfeited in a cycle of unsure busy state makes the order of a
    // bank unsure until a grant settles it.
    for (int b = 0; b < 3; b++) unsure[b] = model.arb.holder_turn_x[b];
    first = model.arb.pair_first();
    mon.cyc = cyc;
    mon.relaxed = scrub_relaxed;
    mon.scrub_on = mon.scrub_on || sreq[0] || sreq[1] || sreq[2];
    if (pair) begin
      pair_gnt = model.arb.pair_winners(
          cand[1],
          rmw[1],
          sreq[1],
          busy_sure[1].exists(
              cyc
          ),
          cand[2],
          rmw[2],
          sreq[2],
          busy_sure[2].exists(
              cyc
          ),
          pair_win
      );
      pair_unsure = busy_maybe[1].exists(cyc) || busy_maybe[2].exists(cyc) || scrub_relaxed ||
          unsure[1] || unsure[2];
      if (!pair_unsure) begin
        void'(tb_check(
            acc[3] == pair_gnt,
            $sformatf(
                "cycle %0d: block access %08h granted %0b, model %0b (bank 0: %s; bank 1: %s)",
                cyc,
                req[3].addr,
                acc[3],
                pair_gnt,
                arb_str(
                    1
                ),
                arb_str(
                    2
                ))
        ));
      end
      mon.pair_cycle(acc[3], wb_busy[1].exists(cyc) || wb_busy[2].exists(cyc), first,
                     unsure[1] || unsure[2], model.arb.limit_of(lim_now));
    end else begin
      mon.no_pair_cycle();
    end
    for (int b = 0; b < 3; b++) begin
      int n = 0;
      int granted = -1;
      int exp;
      int unsigned timeouts_before;
      bit place_turn_before;
      int place_now;  // the requester in a compute holder's place that requests, or -1
      bit bpair = pair && (b > 0);
      for (int p = 0; p < 5; p++) begin
        if (cand[b][p]) n++;
        if (cand[b][p] && acc[p]) begin
          void'(tb_check(granted < 0, $sformatf("cycle %0d bank %0d: two grants", cyc, b)));
          granted = p;
        end
      end
      if (sgnt[b]) begin
        void'(tb_check(
            granted < 0 && sreq[b],
            $sformatf(
                "cycle %0d bank %0d: scrubber granted with port %0d, request %0b",
                cyc,
                b,
                granted,
                sreq[b])
        ));
        granted = tcm_arb_model::PScrub;
      end
      exp = bpair ? pair_win[b-1] :
          model.arb.winner(b, cand[b], rmw[b], sreq[b], busy_sure[b].exists(cyc));
      if (bpair ? pair_unsure : unsure[b]) begin
        // Not predictable in this cycle: the model follows the observed grant.
      end else if (busy_sure[b].exists(cyc)) begin
        void'(tb_check(
            granted < 0,
            $sformatf(
                "cycle %0d bank %0d: grant to %0d while its pending write uses the RAM",
                cyc,
                b,
                granted)
        ));
      end else if ((!busy_maybe[b].exists(cyc) && !scrub_relaxed) || granted >= 0) begin
        if (exp == tcm_arb_model::PScrub || granted == tcm_arb_model::PScrub) scrub_checks++;
        void'(tb_check(
            granted == exp,
            $sformatf(
                "cycle %0d bank %0d: granted %0d, model %0d (requests %s, %s, L %0d)",
                cyc,
                b,
                granted,
                exp,
                req_str(
                    cand[b], sreq[b]
                ),
                arb_str(
                    b
                ),
                model.limit_eff())
        ));
      end
      // The hold as observed: a free bank with a fixed request and no grant while the block
      // access waits; and a fixed grant while it waits.
      if (bpair && !acc[3]) begin
        bit bank_free = !busy_sure[b].exists(cyc) && !busy_maybe[b].exists(cyc);
        if (granted < 0 && ((cand[b][0] && !held[b][0]) || (cand[b][2] && !held[b][2])) &&
            bank_free) begin
          pair_hold_cycles++;
          pair_hold_bank[b-1]++;
        end
        if (granted == 0 || granted == 2) pair_fixed_pass++;
      end
      if (((held[b][0] && granted != 0) || (held[b][2] && granted != 2)) && !busy_sure[b].exists(
              cyc
          ) && !busy_maybe[b].exists(
              cyc
          )) begin
        rmw_hold_bank[b]++;
        cov.sample_rsv(b, 3);
      end
      if (model.arb.holder[b] != tcm_arb_model::RNone && granted == tcm_arb_model::holder_port(
              model.arb.holder[b]
          )) begin
        cov.sample_rsv(b, model.arb.holder[b]);
      end
      if (n >= 2 && granted >= 0 && granted < 5) cov.sample_conflict(b, n, granted);
      if (granted >= 3 && granted < 5 && (cand[b][0] || cand[b][1] || cand[b][2])) begin
        cov.sample_starve();
      end
      place_now = model.arb.place_port(b, cand[b]);
      mon.bank_cycle(b, cand[b], held[b], bpair, sreq[b], granted, busy_sure[b].exists(cyc),
                     busy_maybe[b].exists(cyc), wb_busy[b].exists(cyc), model.arb.limit_of(lim_now),
                     tcm_arb_model::holder_port(model.arb.holder[b]), place_now);
      timeouts_before   = model.arb.timeouts[b];
      place_turn_before = model.arb.place_turn[b];
      if (b == 0) cover_place(cand[b], rmw[b], granted);
      model.arb.update(b, cand[b], rmw[b], sreq[b], granted, bpair, busy_sure[b].exists(cyc
                       ) ? 1 : (busy_maybe[b].exists(cyc) ? 2 : 0), lim_now, tcm_cfg.scrub_en,
                       tcm_cfg.scrub_interval);
      if (model.arb.timeouts[b] != timeouts_before) cov.sample_rsv(b, 4);
      if (model.arb.place_turn[b] && !place_turn_before) cov.sample_place(3);
      if (!model.arb.place_turn[b] && place_turn_before) cov.sample_place(4);
      // A scrubber read not predicted exactly may correct its word: the write-back would make
      // the bank busy two cycles later.
      if (granted == tcm_arb_model::PScrub && !scrub_exact) begin
        busy_maybe[b][cyc+2] = 1'b1;
        wb_busy[b][cyc+2] = 1'b1;
      end
      win[b] = granted;
    end
    model.arb.end_cycle();
    if (win[0] >= 0 && win[0] < 5 && win[1] >= 0 && win[1] < 5 && win[2] >= 0 && win[2] < 5) begin
      par3++;
    end
    // Denial streaks of the ports.
    for (int p = 0; p < 5; p++) begin
      if (req_valid[p] && !acc[p]) deny_run[p]++;
      else deny_run[p] = 0;
      if (deny_run[p] > max_deny_port[p]) max_deny_port[p] = deny_run[p];
      if (p >= 3 && deny_run[p] > max_deny_cmp) max_deny_cmp = deny_run[p];
    end
    for (int b = 0; b < 2; b++) exp_snoop_valid[b] = 1'b0;
    for (int p = 0; p < 5; p++) begin
      exp_valid[p] = acc[p];
      if (acc[p]) apply_one(p);
    end
  endtask

  task automatic apply_one(int p);
    bit              [63:0] rdata;
    bit                     e;
    bit                     poison;
    bit                     dknown;
    int                     ecc;
    bit              [ 7:0] syn;
    bit                     rmw;
    int                     b = model.bank_of(p, req[p]);
    string                  k = model.key_of(req[p].addr);
    idscp_err_expect        x;
    if (b == 3) begin
      apply_pair_one(p);
      return;
    end
    grants[p]++;
    last_acc_cyc[p] = cyc;
    if (dir_q[p].size() > 0) void'(dir_q[p].pop_front());
    // A full-word write right after a read-modify-write of the same word drops its pending
    // write: the bank may then not be busy.
    if (b >= 0 && req[p].we && req[p].amo == AmoNone && rmw_cycle[b] + 1 == cyc &&
        rmw_word[b] == (req[p].addr & ~32'(model.in_itcm(
            req[p].addr
        ) ? 7 : 3)) && busy_sure[b].exists(
            cyc + 1
        )) begin
      busy_sure[b].delete(cyc + 1);
      busy_maybe[b][cyc+1] = 1'b1;
    end
    model.apply(p, req[p], rdata, e, poison, dknown, ecc, syn, rmw);
    if (model.snooped(p, req[p])) begin
      exp_snoop_valid[b-1] = 1'b1;
      exp_snoop_addr[b-1]  = req[p].addr[31:2];
    end
    // A read that corrects a single error writes the word back two cycles later.
    if (b >= 0 && ecc == 1 && !req[p].we && req[p].amo == AmoNone) begin
      rmw_cycle[b] = cyc;
      rmw_word[b] = req[p].addr & ~32'(model.in_itcm(req[p].addr) ? 7 : 3);
      busy_sure[b][cyc+2] = 1'b1;
      wb_busy[b][cyc+2] = 1'b1;
    end
    exp_rdata[p]  = rdata;
    exp_err[p]    = e;
    exp_poison[p] = poison;
    exp_dknown[p] = dknown;
    if (b >= 0) last_touch[k] = cyc;
    if (b >= 0 && (req[p].we || req[p].amo != AmoNone) && (req[p].be != (model.in_itcm(
            req[p].addr
        ) ? 8'hFF : (req[p].addr[2] ? 8'hF0 : 8'h0F)) || req[p].amo != AmoNone)) begin
      rmw_cycle[b] = cyc;
      rmw_word[b]  = req[p].addr & ~32'(model.in_itcm(req[p].addr) ? 7 : 3);
      if (rmw) busy_sure[b][cyc+2] = 1'b1;
      else busy_maybe[b][cyc+2] = 1'b1;
    end
    if (model.firewall(p, req[p])) begin
      x = err_sb.expect_event(ErrSrcFirewall, SevUncorrectable, 40'(req[p].addr), 3,
                              $sformatf("firewall port %0d", p));
      x.check_requester = 1'b1;
      x.requester = req[p].src;
      x.check_syndrome = 1'b1;
      x.syndrome = '0;
    end
    if (ecc != 0) begin
      x = err_sb.expect_event(
          model.in_itcm(
              req[p].addr
          ) ? ErrSrcItcm : ErrSrcDtcm,
          (ecc == 1) ? SevCorrectable : SevUncorrectable,
          40'(req[p].addr),
          4,
          $sformatf(
              "ECC port %0d", p)
      );
      x.addr_mask = model.in_itcm(req[p].addr) ? ~40'h7 : ~40'h3;
      x.check_requester = 1'b1;
      x.requester = req[p].src;
      x.check_syndrome = 1'b1;
      x.syndrome = syn;
    end
  endtask

  // An accepted block access: both words, per-bank pending-write supersede, write-backs and ECC
  // events (each bank reports its own word).
  task automatic apply_pair_one(int p);
    bit              [63:0] rdata;
    bit                     poison;
    bit                     dknown;
    int                     ecc    [2];
    bit              [ 7:0] syn    [2];
    idscp_err_expect        x;
    grants[p]++;
    last_acc_cyc[p] = cyc;
    if (dir_q[p].size() > 0) void'(dir_q[p].pop_front());
    for (int w = 0; w < 2; w++) begin
      bit [31:0] a = {req[p].addr[31:3], w[0], 2'b00};
      if (req[p].we && rmw_cycle[w+1] + 1 == cyc && rmw_word[w+1] == a && busy_sure[w+1].exists(
              cyc + 1
          )) begin
        busy_sure[w+1].delete(cyc + 1);
        busy_maybe[w+1][cyc+1] = 1'b1;
      end
    end
    model.apply_pair(req[p], rdata, poison, dknown, ecc, syn);
    exp_rdata[p]  = rdata;
    exp_err[p]    = 1'b0;
    exp_poison[p] = poison;
    exp_dknown[p] = dknown;
    for (int w = 0; w < 2; w++) begin
      bit [31:0] a = {req[p].addr[31:3], w[0], 2'b00};
      last_touch[model.key_of(a)] = cyc;
      if (ecc[w] == 1) begin
        rmw_cycle[w+1] = cyc;
        rmw_word[w+1] = a;
        busy_sure[w+1][cyc+2] = 1'b1;
        wb_busy[w+1][cyc+2] = 1'b1;
      end
      if (ecc[w] != 0) begin
        x = err_sb.expect_event(
            ErrSrcDtcm,
            (ecc[w] == 1) ? SevCorrectable : SevUncorrectable,
            40'(a),
            4,
            $sformatf(
                "ECC block word %0d", w)
        );
        x.addr_mask = ~40'h3;
        x.check_requester = 1'b1;
        x.requester = req[p].src;
        x.check_syndrome = 1'b1;
        x.syndrome = syn[w];
      end
    end
  endtask

  // Random injection into a known word of the windows not touched in the last four cycles.
  task automatic maybe_inject();
    bit    [31:0] a;
    string        k;
    if (inject_pct == 0 || $urandom_range(999) >= inject_pct) return;
    a = ($urandom_range(1) == 1) ? pick_itcm() : pick_dtcm(1'b0);
    k = model.key_of(a);
    if (!model.known(a)) return;
    if (last_touch.exists(k) && last_touch[k] + 4 > cyc) return;
    // At most two flipped bits per word (the codes promise nothing beyond), six words at once.
    if (model.flips.exists(k) || model.flips.num() >= 6) return;
    inject(a, $urandom_range(2, 1));
  endtask

  // After reset every bank writes zero into all its words and accepts nothing until the fill
  // ends: random requests on every port must not be accepted, and no response may appear.
  // Requests to a memory are driven only while no memory can have finished its fill; compute
  // ports send erroring requests only (they wait for both fills and leave the anti-starvation
  // counters alone).
  task automatic fill_step();
    int unsigned early = ((Cfg.ItcmBytes < Cfg.DtcmBytes) ? Cfg.ItcmBytes : Cfg.DtcmBytes) / 8;
    for (int p = 0; p < 5; p++) begin
      void'(tb_check(rsp_valid[p] !== 1'b1, $sformatf("port %0d: response during the fill", p)));
      req_valid[p] = ($urandom_range(1) == 1);
      req[p] = gen_random(p);
      if (p >= 3 || fill_cycles + 4 >= early) begin
        req[p].addr = pick_bad_addr();
        req[p].amo  = AmoNone;
      end
    end
    #1;
    for (int p = 0; p < 5; p++) begin
      void'(tb_check(
          !(req_valid[p] && req_ready[p]),
          $sformatf(
              "port %0d: request %08h accepted during the fill", p, req[p].addr)
      ));
    end
    @(posedge clk);
    fill_cycles++;
  endtask

  // Waits for the end of the fill; the model then holds zero in every word of the windows.
  task automatic wait_fill();
    while (init_done !== 1'b1) begin
      @(negedge clk);
      if (init_done === 1'b1) break;
      fill_step();
    end
    for (int p = 0; p < 5; p++) req_valid[p] = 1'b0;
    model.itcm.delete();
    model.dtcm.delete();
    model.flips.delete();
    for (bit [31:0] a = itcm_lo; a < itcm_hi; a += 8) model.itcm[(a&TcmRegionMask)>>3] = '0;
    for (bit [31:0] a = dtcm_lo; a < dtcm_hi; a += 4) model.dtcm[(a&TcmRegionMask)>>2] = '0;
    void'(tb_check(
        fill_cycles + 2 >= fill_len,
        $sformatf(
            "fill ended after %0d cycles, expected about %0d", fill_cycles, fill_len)
    ));
    fill_cycles = 0;
  endtask

  task automatic step();
    @(negedge clk);
    if (!rst_n) return;
    check_responses();
    maybe_inject();
    // A new limit applies from the cycle after it is presented (specification: "Arbitration").
    model.starve_limit     = tcm_cfg.starve_limit;
    tcm_cfg.starve_limit   = starve_limit_next;
    tcm_cfg.scrub_en       = scrub_en_next;
    tcm_cfg.scrub_interval = scrub_interval_next;
    drive_requests();
    #1;
    arbitrate_and_apply();
    scrub_monitor();
    @(posedge clk);
    cyc++;
    #1;
    foreach (err[i]) begin
      if (err[i].valid === 1'b1 && err[i].src == ErrSrcScrub) scrub_events++;
      err_sb.observe(err[i]);
    end
    err_sb.tick();
    // The error management unit clears arm once the array owner reports the injection.
    for (int k = 0; k < 3; k++) begin
      if (inj_done[k] === 1'b1) begin
        inj_done_cnt[k]++;
        inj[k].arm = 1'b0;
      end
    end
  endtask

  // Scrubber requests and grants of each bank in this cycle (observed in the banks): the run of
  // denied cycles of a request and the number of grants.
  function automatic void scrub_observe(int b, logic rq, logic gt);
    if (rq === 1'b1 && gt !== 1'b1) begin
      scrub_run[b]++;
      if (scrub_run[b] > scrub_run_max[b]) scrub_run_max[b] = scrub_run[b];
    end else begin
      scrub_run[b] = 0;
    end
    if (gt === 1'b1) scrub_gnts[b]++;
  endfunction

  task automatic scrub_monitor();
    scrub_observe(0, u_dut.u_itcm.u_scrub.req_o, u_dut.u_itcm.u_scrub.gnt_i);
    scrub_observe(1, u_dut.gen_dtcm_bank[0].u_bank.u_scrub.req_o,
                  u_dut.gen_dtcm_bank[0].u_bank.u_scrub.gnt_i);
    scrub_observe(2, u_dut.gen_dtcm_bank[1].u_bank.u_scrub.req_o,
                  u_dut.gen_dtcm_bank[1].u_bank.u_scrub.gnt_i);
  endtask

  // The engine runs as one process (one call site of step(), so that the simulator inlines it
  // once); tests change its state between edges and wait for clock edges. A reset requested by
  // a test is applied by the engine between two of its cycles.
  bit engine_run = 1'b0;
  bit reset_req = 1'b0;
  bit filled = 1'b0;

  initial begin : engine
    wait (engine_run);
    wait_fill();
    filled = 1'b1;
    forever begin
      if (reset_req) begin
        pulse_reset();
        reset_req = 1'b0;
      end
      step();
    end
  end

  // Waits until every directed request is accepted, then stops random traffic and lets the
  // last responses and events arrive.
  task automatic drain();
    int unsigned guard = 0;
    while ((dir_q[0].size() + dir_q[1].size() + dir_q[2].size() + dir_q[3].size() +
            dir_q[4].size()) != 0 && guard < 200000) begin
      @(posedge clk);
      guard++;
    end
    random_on = 1'b0;
    repeat (6) @(posedge clk);
  endtask

  task automatic request_reset();
    reset_req = 1'b1;
    while (reset_req) @(posedge clk);
  endtask

  // Full-word writes of random data over the traffic windows (ITCM through ctrl_d, DTCM
  // through sub and ctrl_d), so that every word of the windows is known.
  task automatic init_windows();
    for (bit [31:0] a = itcm_lo; a < itcm_hi; a += 8) begin
      dir_q[0].push_back(mk_req(0, a, 1'b1, 8'hFF, {$urandom, $urandom}, AmoNone));
    end
    for (bit [31:0] a = dtcm_lo; a < dtcm_hi; a += 4) begin
      dir_q[a[2]?0 : 2].push_back(
          mk_req(a[2] ? 0 : 2, a, 1'b1, a[2] ? 8'hF0 : 8'h0F, {$urandom, $urandom}, AmoNone));
    end
    drain();
  endtask

  // Resets the subsystem for a few cycles; the model forgets what the reset may have cut.
  task automatic pulse_reset();
    @(negedge clk);
    rst_n = 1'b0;
    for (int p = 0; p < 5; p++) req_valid[p] = 1'b0;
    foreach (err_sb.expected[i]) err_sb.expected[i].optional = 1'b1;
    for (int p = 0; p < 5; p++) exp_valid[p] = 1'b0;
    for (int b = 0; b < 2; b++) exp_snoop_valid[b] = 1'b0;
    for (int b = 0; b < 3; b++) begin
      busy_sure[b].delete();
      busy_maybe[b].delete();
      wb_busy[b].delete();
    end
    model.reset();
    mon.clear();
    repeat ($urandom_range(3, 1)) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    wait_fill();
  endtask

  `include "tcm_place_util.sv"
  `include "test_tcm_random.sv"
  `include "test_tcm_starve.sv"
  `include "test_tcm_ecc.sv"
  `include "test_tcm_scrub.sv"
  `include "test_tcm_inject.sv"
  `include "test_tcm_upset.sv"
  `include "test_tcm_sup_upset.sv"
  `include "test_tcm_voter.sv"
  `include "test_tcm_fw_low.sv"
  `include "test_tcm_pair.sv"
  `include "test_tcm_pair_starve.sv"
  `include "test_tcm_intermittent.sv"
  `include "test_tcm_place.sv"
  `include "test_tcm_place_dtcm.sv"

  initial begin
    string       test_name;
    int unsigned cycles;
    if (!$value$plusargs("test=%s", test_name)) test_name = "tcm_random";
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    model                  = new(Cfg.ItcmBytes, Cfg.DtcmBytes);
    err_sb                 = new("err_sb");
    cov                    = new();
    tcm_cfg.starve_limit   = 8'(Cfg.StarveLimitReset);
    tcm_cfg.scrub_en       = 1'b0;
    tcm_cfg.scrub_interval = '0;
    inj                    = '0;
    for (int b = 0; b < 2; b++) exp_snoop_valid[b] = 1'b0;
    model.starve_limit = tcm_cfg.starve_limit;
    starve_limit_next  = tcm_cfg.starve_limit;
    for (int p = 0; p < 5; p++) begin
      req_valid[p] = 1'b0;
      req[p] = '0;
      exp_valid[p] = 1'b0;
      valid_pct[p] = 50;
      deny_run[p] = 0;
      max_deny_port[p] = 0;
      grants[p] = 0;
    end
    for (int b = 0; b < 3; b++) rmw_cycle[b] = '1;
    for (int b = 0; b < 3; b++) begin
      scrub_run[b] = 0;
      scrub_run_max[b] = 0;
      scrub_gnts[b] = 0;
      inj_done_cnt[b] = 0;
    end
    mon = new();
    for (int b = 0; b < 2; b++) pair_hold_bank[b] = 0;
    for (int b = 0; b < 3; b++) rmw_hold_bank[b] = 0;
    // Traffic windows: a slice of the ITCM and a slice of the DTCM across the end of the
    // control core's private window.
    priv_end = DtcmBase + Cfg.DtcmBytes / 4;
    itcm_lo  = ItcmBase;
    itcm_hi  = ItcmBase + ((Cfg.ItcmBytes < 4096) ? Cfg.ItcmBytes : 4096);
    dtcm_lo  = (Cfg.DtcmBytes <= 8192) ? DtcmBase : priv_end - 4096;
    dtcm_hi  = (Cfg.DtcmBytes <= 8192) ? DtcmBase + Cfg.DtcmBytes : priv_end + 4096;
    for (int i = 0; i < 4; i++) begin
      hot_i[i] = itcm_lo + 32'(i * 8);
      hot_d[i] = priv_end + 32'(i * 4);
    end
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    engine_run = 1'b1;
    wait (filled);
    case (test_name)
      "tcm_random": test_tcm_random(cycles, 1'b0);
      "tcm_reset": test_tcm_random(cycles, 1'b1);
      "tcm_starve": test_tcm_starve(cycles);
      "tcm_ecc": test_tcm_ecc();
      "tcm_scrub": test_tcm_scrub();
      "tcm_scrub_wait": test_tcm_scrub_wait(cycles);
      "tcm_scrub_collide": test_tcm_scrub_collide();
      "tcm_inject": test_tcm_inject();
      "tcm_upset": test_tcm_upset();
      "tcm_sup_upset": test_tcm_sup_upset(cycles);
      "tcm_upset_collide": test_tcm_upset_collide();
      "tcm_voter": test_tcm_voter();
      "tcm_fw_low": test_tcm_fw_low();
      "tcm_pair": test_tcm_pair();
      "tcm_pair_torn": test_tcm_pair_torn(cycles);
      "tcm_pair_ecc": test_tcm_pair_ecc();
      "tcm_pair_starve": test_tcm_pair_starve(cycles);
      "tcm_intermittent": test_tcm_intermittent(cycles);
      "tcm_place": test_tcm_place();
      "tcm_place_dtcm": test_tcm_place_dtcm();
      "tcm_pair_random": begin
        pair_pct = 40;
        test_tcm_random(cycles, 1'b0);
      end
      default: idscp_dv_report::error("tb_tcm", {"unknown test ", test_name});
    endcase
    err_sb.final_check();
    idscp_dv_report::finish_test(checks + err_sb.checks + mon.checks);
  end

endmodule
