// Reference model of the error management unit, written from its specification
// (doc/units/emu.rst and the register table "Error management unit (0x4000)"). Stepped once
// per cycle with the events, the register access and the injection-done pulses of the cycle;
// every action reads the state at the start of the cycle and updates it at its end, following
// the page's pipeline: an event of cycle E is counted and captured into its input's hold at
// the end of E; in E + 1 the IRQ_STATUS bit of its severity is set and the allocation
// candidate (highest severity, round-robin among equal severities) is chosen and its hold
// freed; in E + 2 the record is written by the allocation rules (free bank, overwrite of a
// lower severity, or loss with the overflow count of a record of the same source); in E + 3
// it is readable, and the registered STATUS.UNCORR/FATAL and SoC outputs follow from the
// banks. ferr is high while an enabled IRQ_STATUS bit is set. The model predicts every
// register read, ferr, the SoC outputs and the injection outputs in every cycle.
class emu_model extends idscp_dv_scoreboard;

  typedef struct {
    bit                          reg_valid;
    idscp_pkg::idscp_reg_req_t   reg_req;
    idscp_pkg::idscp_err_event_t ev[48];
    bit                          inj_done[idscp_pkg::NumInj];
  } cyc_in_t;

  typedef struct {
    bit        err;
    bit [31:0] rdata;
    bit [31:0] dc;
  } rsp_t;

  localparam int unsigned NumInj = idscp_pkg::NumInj;

  int unsigned ni;
  int unsigned nb;
  int unsigned nh;
  longint unsigned cycle = 0;
  int unsigned group_of[32];

  // Capture
  idscp_pkg::idscp_err_event_t hold[48];
  // Allocation winner (registered candidate)
  bit win_v;
  idscp_pkg::idscp_err_event_t win;
  // Round robin per severity: the lowest requesting index at or above rr_ptr wins, else the
  // lowest requesting index; the pointer moves past the grant when its severity won.
  int unsigned rr_ptr[3];
  // Record banks
  bit bv[8];
  idscp_pkg::idscp_err_event_t bank[8];
  bit [15:0] bovf[8];
  // Counters and registers
  bit [15:0] cnt[8];
  bit [15:0] thr[8];
  bit [4:0] irq_en;
  bit [4:0] irq_st;
  bit st_ovf;
  bit unc_q;
  bit fatal_q;
  idscp_pkg::idscp_err_inj_t inj[NumInj];
  // Arrival strobes registered at the end of the arrival cycle, applied one cycle later:
  // threshold crossings, the severities that arrived, and hold overflows.
  bit step_v[8];  // a counter stepped last cycle, from step_old to step_new
  bit [15:0] step_old[8];
  bit [15:0] step_new[8];
  bit [2:0] arr_sev;
  bit arr_ovf;
  // IRQ_STATUS bits whose set cycle is left open: don't care until then (unused by default).
  longint unsigned irq_dc_until[5];
  longint unsigned ovf_dc_until = 0;
  // Statistics
  int unsigned n_events = 0;
  int unsigned n_records = 0;
  int unsigned n_overwrites = 0;
  int unsigned n_lost = 0;
  int unsigned n_hold_ovf = 0;
  int unsigned n_ovf_counts = 0;
  int unsigned n_thr = 0;
  int unsigned n_inj_done = 0;
  int unsigned n_acc_err = 0;
  int unsigned n_clear_race = 0;
  // Per-input records written (for starvation checks)
  int unsigned recs_of_in[48];
  int unsigned win_in;

  function new(string name, int unsigned ni, int unsigned nb, int unsigned nh);
    super.new(name);
    this.ni = ni;
    this.nb = nb;
    this.nh = nh;
    for (int s = 0; s < 32; s++) group_of[s] = 7;
    group_of[idscp_pkg::ErrSrcItcm] = 0;
    group_of[idscp_pkg::ErrSrcDtcm] = 1;
    group_of[idscp_pkg::ErrSrcIcacheTag] = 2;
    group_of[idscp_pkg::ErrSrcIcacheData] = 2;
    group_of[idscp_pkg::ErrSrcDcacheTag] = 3;
    group_of[idscp_pkg::ErrSrcDcacheData] = 3;
    group_of[idscp_pkg::ErrSrcRegfile] = 4;
    group_of[idscp_pkg::ErrSrcCtrlVoter] = 5;
    group_of[idscp_pkg::ErrSrcCtqVoter] = 6;
    reset();
  endfunction

  function void reset();
    for (int i = 0; i < 48; i++) begin
      hold[i] = '0;
      recs_of_in[i] = 0;
    end
    win_v = 1'b0;
    win   = '0;
    for (int v = 0; v < 3; v++) rr_ptr[v] = 0;
    for (int g = 0; g < 8; g++) step_v[g] = 1'b0;
    arr_sev = '0;
    arr_ovf = 1'b0;
    for (int b = 0; b < 8; b++) begin
      bv[b]   = 1'b0;
      bank[b] = '0;
      bovf[b] = '0;
      cnt[b]  = '0;
      thr[b]  = '0;
    end
    irq_en  = 5'b00110;
    irq_st  = '0;
    st_ovf  = 1'b0;
    unc_q   = 1'b0;
    fatal_q = 1'b0;
    for (int k = 0; k < NumInj; k++) inj[k] = '0;
    for (int k = 0; k < 5; k++) irq_dc_until[k] = 0;
  endfunction

  // Injection register k exists: the register files of absent harts have none.
  function bit inj_present(int k);
    return !(k >= int'(idscp_pkg::InjRegfile0) && k < int'(idscp_pkg::InjRegfile0) + 4 &&
             k - int'(idscp_pkg::InjRegfile0) >= int'(nh));
  endfunction

  // INJ_CTRL register layout of injection register k.
  function bit [31:0] inj_reg(int k);
    return 32'(inj[k].arm) | (32'(inj[k].double_err) << 1) | (32'(inj[k].bit_a) << 8) |
        (32'(inj[k].bit_b) << 16);
  endfunction

  function bit ferr();
    return |(irq_st & irq_en);
  endfunction

  // ferr may differ from the model only through a don't-care IRQ_STATUS bit.
  function bit ferr_dc();
    for (int k = 0; k < 5; k++) if (irq_en[k] && cycle <= irq_dc_until[k]) return 1'b1;
    return 1'b0;
  endfunction

  function bit [31:0] status_value();
    bit [31:0] v = '0;
    for (int b = 0; b < int'(nb); b++) v[b] = bv[b];
    v[8]  = st_ovf;
    v[9]  = unc_q;
    v[10] = fatal_q;
    return v;
  endfunction

  function bit [31:0] rec_value(int b, int r);
    if (b >= int'(nb) || !bv[b]) return '0;
    case (r)
      0: return (32'(1) << 31) | (32'(bank[b].sev) << 8) | 32'(bank[b].src);
      1: return bank[b].addr[31:0];
      2: return 32'(bank[b].addr[39:32]);
      3: return 32'(bank[b].syndrome);
      4: return 32'(bank[b].requester.kind) | (32'(bank[b].requester.hart) << 4);
      5: return 32'(bovf[b]);
      default: return '0;
    endcase
  endfunction

  // ------------------------------------------------------------------------------------------
  // One cycle; returns the expected response of this cycle's register access.
  // ------------------------------------------------------------------------------------------
  function rsp_t step(cyc_in_t in);
    rsp_t r;
    // Register side effects
    bit [4:0] en_w = irq_en;
    bit en_we = 1'b0;
    bit [4:0] st_clr = '0;
    bit ovf_clr = 1'b0;
    int cnt_wk = -1;
    bit [15:0] cnt_wv;
    int thr_wk = -1;
    bit [15:0] thr_wv;
    int clr_b = -1;
    int inj_wk = -1;
    idscp_pkg::idscp_err_inj_t inj_wv;
    // Sets of this cycle
    bit [4:0] st_set = '0;
    bit ovf_set = 1'b0;
    int sel = -1;
    idscp_pkg::idscp_err_sev_e best;
    int unsigned add[8] = '{default: 0};
    bit unc_n = 1'b0;
    bit fatal_n = 1'b0;
    bit [2:0] sev_now = '0;
    bit ovf_now = 1'b0;
    int wrote_b = -1;
    r.err = 1'b0;
    r.rdata = '0;
    r.dc = '0;

    if (in.reg_valid) begin
      r = reg_access(
          in.reg_req,
          en_we,
          en_w,
          st_clr,
          ovf_clr,
          cnt_wk,
          cnt_wv,
          thr_wk,
          thr_wv,
          clr_b,
          inj_wk,
          inj_wv
      );
      if (r.err) n_acc_err++;
    end

    // Last cycle's counter steps against the thresholds of this cycle: IRQ_STATUS.CORR_THR.
    for (int g = 0; g < 8; g++) begin
      if (step_v[g] && thr[g] != 0 && step_old[g] < thr[g] && step_new[g] >= thr[g]) begin
        st_set[0] = 1'b1;
        n_thr++;
      end
      step_v[g] = 1'b0;
    end
    // Counters count the correctable events at arrival; a write of the same cycle wins.
    for (int i = 0; i < int'(ni); i++) begin
      if (in.ev[i].valid && in.ev[i].sev == idscp_pkg::SevCorrectable) begin
        add[group_of[in.ev[i].src]]++;
      end
    end
    for (int g = 0; g < 8; g++) begin
      int unsigned nxt = 32'(cnt[g]) + add[g];
      if (nxt > 32'hFFFF) nxt = 32'hFFFF;
      if (g == cnt_wk) begin
        cnt[g] = cnt_wv;
      end else if (add[g] != 0) begin
        // The step is compared with the threshold one cycle later (end of E + 1).
        step_v[g]   = 1'b1;
        step_old[g] = cnt[g];
        step_new[g] = 16'(nxt);
        cnt[g]      = 16'(nxt);
      end
    end
    if (idscp_dv_report::verbose && (cnt_wk >= 0 || thr_wk >= 0 || add[0] + add[1] + add[2] +
                                     add[3] + add[4] + add[5] + add[6] + add[7] != 0)) begin
      idscp_dv_report::debug(name, $sformatf(
                             "cycle %0d: count write %0d=%0d thresh write %0d=%0d %p %p",
                             cycle,
                             cnt_wk,
                             cnt_wv,
                             thr_wk,
                             thr_wv,
                             cnt,
                             thr
                             ));
    end
    if (thr_wk >= 0) thr[thr_wk] = thr_wv;
    // Strobes registered last cycle set IRQ_STATUS (and STATUS.OVERFLOW) at the end of this one.
    if (arr_sev[0]) st_set[4] = 1'b1;
    if (arr_sev[1]) st_set[1] = 1'b1;
    if (arr_sev[2]) st_set[2] = 1'b1;
    if (arr_ovf) begin
      st_set[3] = 1'b1;
      ovf_set   = 1'b1;
    end

    // Allocation of last cycle's candidate.
    if (win_v) allocate(clr_b, ovf_set, st_set, wrote_b);
    win_v = 1'b0;

    // Candidate select over the holds: the highest severity held, round robin within it.
    best  = idscp_pkg::SevCorrectable;
    for (int i = 0; i < int'(ni); i++) begin
      if (!hold[i].valid) continue;
      if (sel < 0 || hold[i].sev > best) begin
        sel  = i;
        best = hold[i].sev;
      end
    end
    if (sel >= 0) begin
      sel = -1;
      for (int i = int'(rr_ptr[best]); i < int'(ni); i++) begin
        if (hold[i].valid && hold[i].sev == best) begin
          sel = i;
          break;
        end
      end
      if (sel < 0) begin
        for (int i = 0; i < int'(ni); i++) begin
          if (hold[i].valid && hold[i].sev == best) begin
            sel = i;
            break;
          end
        end
      end
      win_v = 1'b1;
      win = hold[sel];
      win_in = sel;
      hold[sel] = '0;
      rr_ptr[best] = sel + 1;
    end

    // Capture of this cycle's events; an occupied hold loses the event.
    for (int i = 0; i < int'(ni); i++) begin
      if (!in.ev[i].valid) continue;
      n_events++;
      sev_now[in.ev[i].sev] = 1'b1;
      if (hold[i].valid) begin
        ovf_now = 1'b1;
        n_hold_ovf++;
      end else begin
        hold[i] = in.ev[i];
      end
    end

    // Register writes and sets (a set beats a clear of the same bit).
    if (en_we) irq_en = en_w;
    irq_st = (irq_st & ~st_clr) | st_set;
    st_ovf = (st_ovf && !ovf_clr) || ovf_set;
    // A clear frees its bank unless this cycle's allocation wrote a new record into it.
    if (clr_b >= 0 && clr_b != wrote_b) begin
      bv[clr_b]   = 1'b0;
      bank[clr_b] = '0;
      bovf[clr_b] = '0;
    end
    arr_sev = sev_now;
    arr_ovf = ovf_now;
    // STATUS.UNCORR/FATAL and the SoC outputs, registered from the banks' next state.
    for (int b = 0; b < int'(nb); b++) begin
      if (bv[b] && bank[b].sev == idscp_pkg::SevUncorrectable) unc_n = 1'b1;
      if (bv[b] && bank[b].sev == idscp_pkg::SevFatal) fatal_n = 1'b1;
    end
    unc_q   = unc_n;
    fatal_q = fatal_n;
    for (int k = 0; k < NumInj; k++) begin
      if (k == inj_wk) inj[k] = inj_wv;
      else if (in.inj_done[k] && inj[k].arm) begin
        inj[k].arm = 1'b0;
        n_inj_done++;
      end
    end
    cycle++;
    return r;
  endfunction

  // Allocation rules 1 to 3 for the registered winner, against the banks of this cycle (a
  // REC_CLEAR of this cycle frees its bank only at the end of the cycle).
  function void allocate(int clr_b, inout bit ovf_set, inout bit [4:0] st_set, inout int wrote_b);
    int fb = -1;
    int vb = -1;
    int mb = -1;
    for (int b = 0; b < int'(nb); b++) begin
      if (!bv[b] && fb < 0) fb = b;
      if (bv[b] && bank[b].sev < win.sev && vb < 0) vb = b;
      if (bv[b] && bank[b].src == win.src && mb < 0) mb = b;
    end
    if (fb >= 0) begin
      write_bank(fb);
      wrote_b = fb;
    end else if (win.sev != idscp_pkg::SevCorrectable && vb >= 0) begin
      write_bank(vb);
      wrote_b = vb;
      n_overwrites++;
      ovf_set   = 1'b1;
      st_set[3] = 1'b1;
      if (vb == clr_b) n_clear_race++;
    end else begin
      n_lost++;
      ovf_set   = 1'b1;
      st_set[3] = 1'b1;
      if (mb >= 0) begin
        if (mb == clr_b) n_clear_race++;
        if (bovf[mb] != 16'hFFFF) bovf[mb]++;
        n_ovf_counts++;
      end
    end
  endfunction

  function void write_bank(int b);
    bv[b]   = 1'b1;
    bank[b] = win;
    bovf[b] = '0;
    n_records++;
    recs_of_in[win_in]++;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Register access decode
  // ------------------------------------------------------------------------------------------
  function rsp_t reg_access(idscp_pkg::idscp_reg_req_t q, inout bit en_we, inout bit [4:0] en_w,
                            inout bit [4:0] st_clr, inout bit ovf_clr, inout int cnt_wk,
                            inout bit [15:0] cnt_wv, inout int thr_wk, inout bit [15:0] thr_wv,
                            inout int clr_b, inout int inj_wk,
                            inout idscp_pkg::idscp_err_inj_t inj_wv);
    rsp_t r;
    bit [11:0] off = q.addr[11:0];
    bit rd_ok = q.src.kind inside {idscp_pkg::SrcCtrl, idscp_pkg::SrcAxiSub, idscp_pkg::SrcDebug};
    bit wr_ok = q.src.kind inside {idscp_pkg::SrcCtrl, idscp_pkg::SrcDebug};
    bit [31:0] be_bits = {{8{q.be[3]}}, {8{q.be[2]}}, {8{q.be[1]}}, {8{q.be[0]}}};
    bit [31:0] wv;
    r.err = 1'b0;
    r.rdata = '0;
    r.dc = '0;
    if (q.we ? !wr_ok : !rd_ok) begin
      r.err = 1'b1;
      return r;
    end
    if (off == 12'h000) begin
      if (q.we) begin
        if (be_bits[8] && q.wdata[8]) ovf_clr = 1'b1;
      end else begin
        r.rdata = status_value();
        if (cycle <= ovf_dc_until) r.dc[8] = 1'b1;
      end
    end else if (off == 12'h004) begin
      if (q.we) begin
        en_we = 1'b1;
        en_w  = 5'(idscp_pkg::reg_write_masked(32'(irq_en), q.wdata, be_bits, 32'h1F));
      end else begin
        r.rdata = 32'(irq_en);
      end
    end else if (off == 12'h008) begin
      if (q.we) begin
        st_clr = q.wdata[4:0] & be_bits[4:0];
      end else begin
        r.rdata = 32'(irq_st);
        for (int k = 0; k < 5; k++) if (cycle <= irq_dc_until[k]) r.dc[k] = 1'b1;
      end
    end else if (off >= 12'h040 && off < 12'h080) begin
      int k = int'(off[5:3]);
      if (off[1:0] != 0) begin
        r.err = 1'b1;
      end else if (!off[2]) begin
        if (q.we) begin
          cnt_wk = k;
          cnt_wv = 16'(idscp_pkg::reg_write_masked(32'(cnt[k]), q.wdata, be_bits, 32'hFFFF));
        end else begin
          r.rdata = 32'(cnt[k]);
        end
      end else begin
        if (q.we) begin
          thr_wk = k;
          thr_wv = 16'(idscp_pkg::reg_write_masked(32'(thr[k]), q.wdata, be_bits, 32'hFFFF));
        end else begin
          r.rdata = 32'(thr[k]);
        end
      end
    end else if (off >= 12'h100 && off < 12'h200) begin
      int b = int'(off[7:5]);
      int rg = int'(off[4:2]);
      if (rg == 7) begin
        // Offset 0x1C of a bank is no register: unmapped in every bank.
        r.err = 1'b1;
      end else if (b >= int'(nb)) begin
        r.rdata = '0;
      end else if (rg == 6) begin
        if (q.we && q.be[0] && q.wdata[0]) clr_b = b;
      end else if (q.we) begin
        r.err = 1'b1;
      end else begin
        r.rdata = rec_value(b, rg);
      end
    end else if (off >= 12'h200 && off < 12'h200 + 12'(4 * NumInj)) begin
      int k = int'(off[5:2]);
      if (!inj_present(k)) begin
        r.err = q.we;
      end else if (q.we) begin
        inj_wk = k;
        wv = idscp_pkg::reg_write_masked(inj_reg(k), q.wdata, be_bits, 32'h007F_7F03);
        inj_wv = '{arm: wv[0], double_err: wv[1], bit_a: wv[14:8], bit_b: wv[22:16]};
      end else begin
        r.rdata = inj_reg(k);
      end
    end else begin
      r.err = 1'b1;
    end
    return r;
  endfunction

endclass
