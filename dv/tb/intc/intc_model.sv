// Reference model of the interrupt controller, written from the interrupt controller page
// (Registers, Sources, Claim and complete, Timer and software interrupts, Pipeline timing)
// and the register map, section "Interrupt controller (0x8000)". step() is one clk_core edge:
// it takes the pins as the synchronizer's first flop samples them, the access of the cycle
// and the hart resets, answers the access from the registered state of the cycle, and
// computes every register of the next cycle: the two synchronizer flops and the registered
// copy, the gateway (pending, in service, deferred, claimer), the two selection stages,
// mtime, mtip and MSIP.
class intc_model extends idscp_dv_scoreboard;

  typedef struct {
    bit          valid;
    bit [2:0]    prio;
    int unsigned idx;
  } cand_t;

  typedef struct {
    bit                        req_valid;
    idscp_pkg::idscp_reg_req_t req;
    bit [63:0]                 pins;
    bit [3:0]                  hart_rst;
  } in_t;

  // The outcome of one edge: whether the presented request was accepted, and whether an
  // answer (err, read data) is due in the next cycle.
  typedef struct {
    bit        accepted;
    bit        valid;
    bit        err;
    bit [31:0] rdata;
  } rsp_t;

  localparam int MaxCtx = 5;

  int unsigned                            ns;
  int unsigned                            nh;
  int unsigned                            nc;
  bit                        [      63:0] smask;
  // Registers
  bit                        [      63:0] sync1;
  bit                        [      63:0] sync2;
  bit                        [      63:0] sync_prev;
  bit                        [      63:0] pending;
  bit                        [      63:0] in_service;
  bit                        [      63:0] deferred;
  int unsigned                            claimer      [    64];
  bit                        [      63:0] trigger;
  bit                        [       2:0] prio         [    64];
  bit                        [      63:0] en           [MaxCtx];
  bit                        [       2:0] thr          [MaxCtx];
  cand_t                                  st1          [MaxCtx];
  cand_t                                  best         [MaxCtx];
  bit                        [      31:0] mtime_lo;
  bit                        [      31:0] mtime_hi;
  bit                        [      63:0] mtimecmp     [MaxCtx];
  bit                        [MaxCtx-1:0] mtip;
  bit                        [MaxCtx-1:0] msip;
  // A CLAIM read held in front of the registers (page, "Claim and complete")
  bit                                     hold_valid;
  idscp_pkg::idscp_reg_req_t              hold_req;
  int unsigned                            hold_wait;
  bit                                     hold_retry;
  // Statistics
  int unsigned                            n_claims               = 0;
  int unsigned                            n_empty                = 0;
  int unsigned                            n_completes            = 0;
  int unsigned                            n_ignored              = 0;
  int unsigned                            n_rst_comp             = 0;
  int unsigned                            n_defer_edges          = 0;
  int unsigned                            n_retries              = 0;

  function new(string name, int unsigned ns, int unsigned nh);
    super.new(name);
    this.ns = ns;
    this.nh = nh;
    nc      = nh + 1;
    smask   = (ns == 64) ? '1 : ((64'd1 << ns) - 1);
    reset();
  endfunction

  function void reset();
    sync1      = '0;
    sync2      = '0;
    sync_prev  = '0;
    pending    = '0;
    in_service = '0;
    deferred   = '0;
    trigger    = '0;
    for (int s = 0; s < 64; s++) begin
      claimer[s] = 0;
      prio[s]    = '0;
    end
    for (int c = 0; c < MaxCtx; c++) begin
      en[c]       = '0;
      thr[c]      = '0;
      st1[c]      = '{valid: 0, prio: 0, idx: 0};
      best[c]     = '{valid: 0, prio: 0, idx: 0};
      mtimecmp[c] = '1;
    end
    mtime_lo   = '0;
    mtime_hi   = '0;
    mtip       = '0;
    msip       = '0;
    hold_valid = 1'b0;
    hold_req   = '0;
    hold_wait  = 0;
    hold_retry = 1'b0;
  endfunction

  // The port takes a request in this cycle (no claim is held).
  function bit ready();
    return !hold_valid;
  endfunction

  // A read of a CLAIM offset of any context slot, whoever the requester.
  function bit is_claim_read(idscp_pkg::idscp_reg_req_t q);
    return !q.we && q.addr[14:12] == 3'd1 && !q.addr[11] && q.addr[7:2] == 6'h03;
  endfunction

  function bit [31:0] be_bits(bit [3:0] be);
    return {{8{be[3]}}, {8{be[2]}}, {8{be[1]}}, {8{be[0]}}};
  endfunction

  function bit [31:0] wmask(bit [31:0] cur, bit [31:0] wd, bit [3:0] be, bit [31:0] m);
    bit [31:0] sel = be_bits(be) & m;
    return (cur & ~sel) | (wd & sel);
  endfunction

  // Highest priority, lowest index among the eligible sources of context c.
  function cand_t select(int c);
    cand_t r = '{valid: 0, prio: 0, idx: 0};
    for (int s = 0; s < int'(ns); s++) begin
      if (pending[s] && en[c][s] && prio[s] > thr[c] && (!r.valid || prio[s] > r.prio)) begin
        r.valid = 1'b1;
        r.prio  = prio[s];
        r.idx   = s;
      end
    end
    return r;
  endfunction

  function bit meip(int c);
    return best[c].valid;
  endfunction

  function bit eligible(int c, int unsigned s);
    return pending[s] && en[c][s] && prio[s] > thr[c];
  endfunction

  // One clk_core edge.
  function rsp_t step(in_t in);
    rsp_t                             r = '{accepted: 0, valid: 0, err: 0, rdata: '0};
    bit                               acc_valid = 1'b0;
    idscp_pkg::idscp_reg_req_t        acc_req = '0;
    bit                        [63:0] claim_s = '0;
    int unsigned                      claim_ctx = 0;
    bit                        [63:0] comp_s = '0;
    bit                        [63:0] rise = sync2 & ~sync_prev;
    bit [63:0] n_pending, n_in_service, n_deferred;
    bit [      63:0] n_trigger = trigger;
    bit [       2:0] n_prio                                               [    64];
    bit [      63:0] n_en                                                 [MaxCtx];
    bit [       2:0] n_thr                                                [MaxCtx];
    bit [      63:0] n_cmp                                                [MaxCtx];
    bit [MaxCtx-1:0] n_msip = msip;
    bit [      31:0] n_lo = mtime_lo + 1;
    bit [      31:0] n_hi = mtime_hi + ((mtime_lo == '1) ? 32'd1 : 32'd0);
    for (int s = 0; s < 64; s++) n_prio[s] = prio[s];
    for (int c = 0; c < MaxCtx; c++) begin
      n_en[c]  = en[c];
      n_thr[c] = thr[c];
      n_cmp[c] = mtimecmp[c];
    end
    // Hart resets complete every source claimed by their context
    for (int s = 0; s < int'(ns); s++) begin
      if (in_service[s] && claimer[s] >= 1 && in.hart_rst[claimer[s]-1]) begin
        comp_s[s] = 1'b1;
        n_rst_comp++;
      end
    end
    // The access of this cycle: a released claim, or a presented request that is not a claim.
    // A claim is held for two cycles, so that the best source it takes describes the state of
    // its accepting cycle; if that source is no longer eligible at the release, it is tried
    // once more two cycles later.
    if (hold_valid) begin
      int unsigned hc = int'(hold_req.addr[10:8]);
      if (hold_wait != 0) begin
        hold_wait--;
      end else if (!hold_retry && hc < nc && best[hc].valid && !eligible(hc, best[hc].idx)) begin
        hold_retry = 1'b1;
        hold_wait  = 1;
        n_retries++;
      end else begin
        acc_valid  = 1'b1;
        acc_req    = hold_req;
        hold_valid = 1'b0;
      end
    end else if (in.req_valid) begin
      r.accepted = 1'b1;
      if (is_claim_read(in.req)) begin
        hold_valid = 1'b1;
        hold_req   = in.req;
        hold_wait  = 1;
        hold_retry = 1'b0;
      end else begin
        acc_valid = 1'b1;
        acc_req   = in.req;
      end
    end
    r.valid = acc_valid;
    if (acc_valid) begin
      idscp_pkg::idscp_src_kind_e k = acc_req.src.kind;
      bit [14:0] off = acc_req.addr[14:0];
      bit [31:0] wd = acc_req.wdata;
      bit we = acc_req.we;
      bit        any = (k == idscp_pkg::SrcCtrl) || (k == idscp_pkg::SrcHart) ||
                       (k == idscp_pkg::SrcAxiSub) || (k == idscp_pkg::SrcDebug);
      bit        cfgw = (k == idscp_pkg::SrcCtrl) || (k == idscp_pkg::SrcAxiSub) ||
                        (k == idscp_pkg::SrcDebug);
      r.err = 1'b1;
      if (off[1:0] != 0) begin
        r.err = 1'b1;
      end else if (off < 15'h100) begin
        // PRIORITY[s]
        int unsigned s = int'(off[7:2]);
        if (we ? cfgw : any) begin
          r.err = 1'b0;
          if (s < ns) begin
            if (we) n_prio[s] = 3'(wmask(32'(prio[s]), wd, acc_req.be, 32'h7));
            else r.rdata = 32'(prio[s]);
          end
        end
      end else if (off == 15'h100 || off == 15'h104) begin
        if (!we && any) begin
          r.err   = 1'b0;
          r.rdata = (off == 15'h100) ? pending[31:0] : pending[63:32];
        end
      end else if (off == 15'h108 || off == 15'h10C) begin
        bit hi = (off == 15'h10C);
        if (we ? cfgw : any) begin
          r.err = 1'b0;
          if (we) begin
            bit [31:0] cur = hi ? trigger[63:32] : trigger[31:0];
            bit [31:0] m = hi ? smask[63:32] : smask[31:0];
            bit [31:0] nv = wmask(cur, wd, acc_req.be, m);
            if (hi) n_trigger[63:32] = nv;
            else n_trigger[31:0] = nv;
          end else begin
            r.rdata = hi ? trigger[63:32] : trigger[31:0];
          end
        end
      end else if (off >= 15'h1000 && off < 15'h1500 && off[7:0] < 8'h10) begin
        int unsigned c = int'(off[10:8]);
        // A context past NumCtx has no own hart
        bit own = (c >= nc) ? 1'b0 : (c == 0) ? (k == idscp_pkg::SrcCtrl) :
            (k == idscp_pkg::SrcHart && int'(acc_req.src.hart) == c - 1);
        bit present = (c < nc);
        case (off[3:2])
          2'd3: begin
            // CLAIM: own hart only; none past NumCtx
            if (own && present) begin
              r.err = 1'b0;
              if (!we) begin
                int unsigned i = best[c].idx;
                if (best[c].valid && eligible(c, i)) begin
                  r.rdata    = 32'h8000_0000 | 32'(i);
                  claim_s[i] = 1'b1;
                  claim_ctx  = c;
                  n_claims++;
                end else begin
                  n_empty++;
                end
              end else if (acc_req.be[0]) begin
                int unsigned i = int'(wd[5:0]);
                if (i < ns && in_service[i] && claimer[i] == c && !comp_s[i]) begin
                  comp_s[i] = 1'b1;
                  n_completes++;
                end else begin
                  n_ignored++;
                end
              end
            end
          end
          default: begin
            if (cfgw || own) begin
              r.err = 1'b0;
              if (present) begin
                if (off[3:2] == 2'd2) begin
                  if (we) n_thr[c] = 3'(wmask(32'(thr[c]), wd, acc_req.be, 32'h7));
                  else r.rdata = 32'(thr[c]);
                end else begin
                  bit hi = off[2];
                  bit [31:0] cur = hi ? en[c][63:32] : en[c][31:0];
                  bit [31:0] m = hi ? smask[63:32] : smask[31:0];
                  if (we) begin
                    bit [31:0] nv = wmask(cur, wd, acc_req.be, m);
                    if (hi) n_en[c][63:32] = nv;
                    else n_en[c][31:0] = nv;
                  end else begin
                    r.rdata = cur;
                  end
                end
              end
            end
          end
        endcase
      end else if (off == 15'h4000 || off == 15'h4004) begin
        if (we ? cfgw : any) begin
          r.err = 1'b0;
          if (we) begin
            if (off == 15'h4000) begin
              n_lo = wmask(mtime_lo, wd, acc_req.be, '1);
              n_hi = mtime_hi;
            end else begin
              n_hi = wmask(mtime_hi, wd, acc_req.be, '1);
            end
          end else begin
            r.rdata = (off == 15'h4000) ? mtime_lo : mtime_hi;
          end
        end
      end else if (off >= 15'h4100 && off < 15'h4150 && off[3:2] != 2'd3) begin
        int unsigned c = int'(off[6:4]);
        // A context past NumCtx has no own hart
        bit own = (c >= nc) ? 1'b0 : (c == 0) ? (k == idscp_pkg::SrcCtrl) :
            (k == idscp_pkg::SrcHart && int'(acc_req.src.hart) == c - 1);
        bit present = (c < nc);
        if (off[3:2] == 2'd2) begin
          // MSIP: every requester
          if (any) begin
            r.err = 1'b0;
            if (present) begin
              if (we) begin
                if (acc_req.be[0]) n_msip[c] = wd[0];
              end else begin
                r.rdata = 32'(msip[c]);
              end
            end
          end
        end else if (cfgw || own) begin
          bit hi = off[2];
          r.err = 1'b0;
          if (present) begin
            if (we) begin
              if (hi) n_cmp[c][63:32] = wmask(mtimecmp[c][63:32], wd, acc_req.be, '1);
              else n_cmp[c][31:0] = wmask(mtimecmp[c][31:0], wd, acc_req.be, '1);
            end else begin
              r.rdata = hi ? mtimecmp[c][63:32] : mtimecmp[c][31:0];
            end
          end
        end
      end
      if (r.err || we) r.rdata = '0;
    end
    // Gateway
    for (int s = 0; s < 64; s++) begin
      n_pending[s]    = pending[s];
      n_in_service[s] = in_service[s];
      n_deferred[s]   = deferred[s];
      if (s >= int'(ns)) continue;
      if (!trigger[s]) begin
        n_in_service[s] = (in_service[s] || claim_s[s]) && !comp_s[s];
        n_pending[s]    = sync2[s] && !n_in_service[s];
        n_deferred[s]   = 1'b0;
      end else if (claim_s[s]) begin
        n_pending[s]    = 1'b0;
        n_in_service[s] = 1'b1;
        n_deferred[s]   = rise[s];
        if (rise[s]) n_defer_edges++;
      end else if (comp_s[s]) begin
        n_in_service[s] = 1'b0;
        n_pending[s]    = pending[s] || deferred[s] || rise[s];
        n_deferred[s]   = 1'b0;
      end else if (in_service[s]) begin
        n_deferred[s] = deferred[s] || rise[s];
        if (rise[s] && !deferred[s]) n_defer_edges++;
      end else begin
        n_pending[s] = pending[s] || rise[s];
      end
      if (claim_s[s]) claimer[s] = claim_ctx;
    end
    // Selection stages: stage 1 from this cycle's state, stage 2 from stage 1
    for (int c = 0; c < int'(nc); c++) begin
      best[c] = st1[c];
      st1[c]  = select(c);
    end
    // Timer
    for (int c = 0; c < int'(nc); c++) mtip[c] = ({mtime_hi, mtime_lo} >= mtimecmp[c]);
    mtime_lo   = n_lo;
    mtime_hi   = n_hi;
    // Registers
    sync_prev  = sync2;
    sync2      = sync1;
    sync1      = in.pins & smask;
    pending    = n_pending;
    in_service = n_in_service;
    deferred   = n_deferred;
    trigger    = n_trigger;
    for (int s = 0; s < 64; s++) prio[s] = n_prio[s];
    for (int c = 0; c < MaxCtx; c++) begin
      en[c]       = n_en[c];
      thr[c]      = n_thr[c];
      mtimecmp[c] = n_cmp[c];
    end
    msip = n_msip;
    return r;
  endfunction

endclass
