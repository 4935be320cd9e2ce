// Reference model of the watchdog, written from the watchdog page (sections Registers,
// Counters and stages, Error events) and the register map, section "Watchdog (0x3000)".
// decide() is the core-domain access check, made at acceptance: it answers refused accesses
// and the two reads that read 0 locally, or marks the access as crossing. step() is one
// clk_aon edge: it performs the crossing access of that edge (if any) on the registered state
// of the edge, then reloads, expires or counts every counter, reload first, then expiry.
class wdt_model extends idscp_dv_scoreboard;

  typedef enum int {
    StOff,
    StFirst,
    StSecond,
    StExpired
  } stage_e;

  localparam bit [11:0] OffCtrl = 12'h000;
  localparam bit [11:0] OffTimeout = 12'h004;
  localparam bit [11:0] OffSecond = 12'h008;
  localparam bit [11:0] OffKick = 12'h00C;
  localparam bit [11:0] OffStatus = 12'h010;
  localparam bit [11:0] OffCount = 12'h014;
  localparam bit [11:0] OffWindow = 12'h018;
  localparam bit [11:0] OffBeat = 12'h020;
  localparam bit [31:0] KickKey = 32'h4B49_434B;
  // Access-event codes
  localparam int CodeKick = 1;
  localparam int CodeBeat = 2;
  localparam int CodeOther = 3;
  localparam int CodeLocked = 4;
  localparam int CodeStage1 = 5;
  localparam int CodeEarly = 6;

  int unsigned        nh;
  bit          [ 3:0] hmask;
  // aon state
  bit                 en;
  bit                 rst_en;
  bit                 win_en;
  bit                 lock;
  bit          [ 3:0] hart_en;
  bit          [31:0] timeout;
  bit          [31:0] second;
  bit          [31:0] window;
  bit          [ 3:0] hto;
  bit                 stage1;
  bit          [ 3:0] beat;
  stage_e             stage;
  bit          [31:0] count;
  bit          [31:0] hcnt            [4];
  bit                 sysrst;
  int unsigned        edges                = 0;  // aon edges stepped
  // What the last edge did (for directed tests)
  bit                 last_stage1_set;
  bit          [ 3:0] last_hto_set;
  bit                 last_kick;
  int unsigned        n_stage1_set         = 0;
  int unsigned        n_hto_set            = 0;
  int unsigned        n_sysrst             = 0;

  function new(string name, int unsigned nh);
    super.new(name);
    this.nh = nh;
    hmask   = 4'((1 << nh) - 1);
    reset();
  endfunction

  function void reset();
    en      = 0;
    rst_en  = 0;
    win_en  = 0;
    lock    = 0;
    hart_en = '0;
    timeout = 32'h000F_4240;
    second  = 32'h0001_86A0;
    window  = 32'hFFFF_FFFF;
    hto     = '0;
    stage1  = 0;
    beat    = '0;
    stage   = StOff;
    count   = '0;
    for (int h = 0; h < 4; h++) hcnt[h] = '0;
    sysrst = 0;
  endfunction

  // An aon edge in the always-on reset: the state stays at its reset value.
  function void reset_edge();
    reset();
    edges++;
  endfunction

  function bit [31:0] eff(bit [31:0] v);
    return (v == 0) ? 32'd1 : v;
  endfunction

  function bit [31:0] ctrl_word();
    return 32'(en) | (32'(hart_en) << 4) | (32'(rst_en) << 8) | (32'(win_en) << 9) |
        (32'(lock) << 12);
  endfunction

  function bit [31:0] status_word();
    return 32'(hto) | (32'(stage1) << 8) | (32'(beat) << 16);
  endfunction

  // Bits of harts past NumHarts in CTRL and STATUS: the page does not define them.
  function bit [31:0] hart_dc(bit [11:0] off);
    bit [3:0] absent = ~hmask;
    if (off == OffCtrl) return 32'(absent) << 4;
    if (off == OffStatus) return 32'(absent) | (32'(absent) << 16);
    return '0;
  endfunction

  function void refuse(wdt_cross_txn t, bit [7:0] codes);
    t.exp_local = 1'b1;
    t.exp_err   = 1'b1;
    t.exp_codes = codes;
    t.exp_rdata = '0;
    t.exp_dc    = '0;
  endfunction

  // Core-domain access check at acceptance.
  function void decide(wdt_cross_txn t);
    bit ctrl = (t.kind == idscp_pkg::SrcCtrl);
    bit reader = ctrl || (t.kind == idscp_pkg::SrcAxiSub) || (t.kind == idscp_pkg::SrcDebug);
    bit [11:0] off = 12'(t.off);
    t.exp_local = 1'b0;
    t.exp_err   = 1'b0;
    t.exp_codes = '0;
    t.exp_rdata = '0;
    t.exp_dc    = '0;
    if (off == OffKick) begin
      if (t.we && ctrl && t.wdata == KickKey && t.be == 4'hF) return;
      if (!t.we && ctrl) begin
        t.exp_local = 1'b1;
        return;
      end
      // A read by another requester: the page names code 1 for a refused KICK and code 3
      // for a requester that is not allowed; either describes it.
      refuse(t, t.we ? 8'(1 << CodeKick) : 8'((1 << CodeKick) | (1 << CodeOther)));
    end else if (off >= OffBeat && off < OffBeat + 16 && off[1:0] == 0) begin
      int unsigned h = int'(off[3:2]);
      if (t.kind == idscp_pkg::SrcHart && int'(t.hart) == h && h < nh) begin
        if (!t.we) t.exp_local = 1'b1;
        return;
      end
      // A heartbeat write by the control core or another hart is code 2; other refusals of a
      // heartbeat slot (other kinds, reads, slots without a hart) are code 2 or 3.
      if (t.we && h < nh && (ctrl || t.kind == idscp_pkg::SrcHart)) refuse(t, 8'(1 << CodeBeat));
      else refuse(t, 8'((1 << CodeBeat) | (1 << CodeOther)));
    end else if (off inside {OffCtrl, OffTimeout, OffSecond, OffStatus, OffWindow}) begin
      if (t.we ? ctrl : reader) return;
      refuse(t, 8'(1 << CodeOther));
    end else if (off == OffCount) begin
      if (!t.we && reader) return;
      refuse(t, 8'(1 << CodeOther));
    end else begin
      refuse(t, 8'(1 << CodeOther));
    end
  endfunction

  // One aon edge; op is the crossing access performed on it, or null.
  function void step(wdt_cross_txn op);
    bit        kick = 0;
    bit        en_rise = 0;
    bit [ 3:0] h_reload = '0;
    bit        s1_clr = 0;
    bit [ 3:0] hto_clr = '0;
    bit [ 3:0] beat_clr = '0;
    bit [ 3:0] beat_set = '0;
    bit        s1_set = 0;
    bit [ 3:0] hto_set = '0;
    bit [31:0] tmo = eff(timeout);
    bit [ 3:0] hen_q = hart_en;
    bit        rst_en_q = rst_en;
    bit [11:0] op_off = (op != null) ? 12'(op.off) : '0;
    edges++;
    if (op != null) begin
      op.performed = 1'b1;
      op.perf_edge = edges;
      op.exp_err   = 1'b0;
      op.exp_rdata = '0;
      op.exp_dc    = '0;
      if (!op.we) begin
        op.exp_dc = hart_dc(op_off);
        case (op_off)
          OffCtrl:    op.exp_rdata = ctrl_word();
          OffTimeout: op.exp_rdata = timeout;
          OffSecond:  op.exp_rdata = second;
          OffStatus:  op.exp_rdata = status_word();
          OffCount:   op.exp_rdata = count;
          OffWindow:  op.exp_rdata = window;
          default:    op.exp_rdata = '0;
        endcase
      end else if (op_off inside {OffCtrl, OffTimeout, OffSecond, OffWindow} && lock) begin
        op.exp_err   = 1'b1;
        op.exp_codes = 8'(1 << CodeLocked);
      end else if (op_off == OffCtrl && stage1) begin
        op.exp_err   = 1'b1;
        op.exp_codes = 8'(1 << CodeStage1);
      end else begin
        case (op_off)
          OffCtrl: begin
            bit [3:0] hen_n = op.wdata[7:4] & hmask;
            en_rise  = op.wdata[0] && !en;
            en       = en | op.wdata[0];
            rst_en   = rst_en | op.wdata[8];
            win_en   = op.wdata[9];
            lock     = lock | op.wdata[12];
            h_reload = hen_n & ~hart_en;
            hart_en  = hen_n;
          end
          OffTimeout: timeout = op.wdata;
          OffSecond:  second = op.wdata;
          OffWindow:  window = op.wdata;
          OffKick: begin
            if (en) begin
              if (stage == StFirst && win_en && count > eff(window)) begin
                op.exp_err   = 1'b1;
                op.exp_codes = 8'(1 << CodeEarly);
              end else begin
                kick = 1'b1;
              end
            end
          end
          OffStatus: begin
            hto_clr  = op.wdata[3:0] & hmask;
            s1_clr   = op.wdata[8];
            beat_clr = op.wdata[19:16] & hmask;
            h_reload = h_reload | hto_clr;
          end
          default: begin
            // HEARTBEAT[h] of the own hart
            int unsigned h = int'(op_off[3:2]);
            if (op.be[0] && op.wdata[0]) begin
              h_reload[h] = 1'b1;
              beat_set[h] = 1'b1;
            end
          end
        endcase
      end
    end
    // System stage: reload, expiry, count
    case (stage)
      StOff: begin
        count = '0;
        if (en_rise) begin
          stage = StFirst;
          count = tmo;
        end
      end
      default: begin
        if (kick) begin
          stage = StFirst;
          count = tmo;
        end else if (stage == StFirst) begin
          if (count == 1) begin
            stage  = StSecond;
            count  = eff(second);
            s1_set = 1'b1;
          end else begin
            count--;
          end
        end else if (stage == StSecond) begin
          if (count == 1) begin
            stage = StExpired;
            count = '0;
            if (rst_en_q && !sysrst) begin
              sysrst = 1'b1;
              n_sysrst++;
            end
          end else begin
            count--;
          end
        end
      end
    endcase
    // Hart counters
    for (int h = 0; h < int'(nh); h++) begin
      if (h_reload[h]) begin
        hcnt[h] = tmo;
      end else if (hen_q[h] && hcnt[h] != 0) begin
        if (hcnt[h] == 1) begin
          hto_set[h] = 1'b1;
          hcnt[h]    = '0;
        end else begin
          hcnt[h]--;
        end
      end
    end
    stage1 = (stage1 && !s1_clr) || s1_set;
    hto = (hto & ~hto_clr) | hto_set;
    beat = (beat & ~beat_clr) | beat_set;
    last_stage1_set = s1_set;
    last_hto_set = hto_set;
    last_kick = kick;
    if (s1_set) n_stage1_set++;
    if (hto_set != 0) n_hto_set++;
  endfunction

  // Aon edge on which the system counter expires, counted from edges (0 when it does not
  // count): the counter loaded with N expires on the N-th edge after the load.
  function int unsigned sys_expiry_edge();
    if (stage != StFirst && stage != StSecond) return 0;
    return edges + int'(count);
  endfunction

  function int unsigned hart_expiry_edge(int unsigned h);
    if (!hart_en[h] || hcnt[h] == 0) return 0;
    return edges + int'(hcnt[h]);
  endfunction

endclass
