// Watchdog, always-on part: registers, the system stage counter with its stage FSM, one
// counter per compute hart, the status bits and the system reset request, all in clk_aon.
//
// An access arrives as the destination side of the request handshake (req_valid_i, data stable
// while it is high) and is performed on the clk_aon edge where the response handshake source is
// idle (rsp_ready_i): the register write, the counter reload and the capture of the response
// into the response handshake happen on that one edge, so an access is performed completely or
// not at all. Latency: one clk_aon edge per access. Within one edge, the order is: reload (kick,
// heartbeat, enable rising, timeout clear), then expiry, then count; a kick on the edge where
// the counter would expire therefore wins. sys_reset_req_o comes from a flop and stays high
// until rst_ni. The rights check (requester kind, key, byte enables) is done in the core
// domain; the lock, stage-1 and window checks are done here, on registered state.
module idscp_wdt_aon
  import idscp_pkg::*;
  import idscp_reg_pkg::*;
  import idscp_wdt_pkg::*;
#(
    parameter int unsigned NumHarts = 4
) (
    input  logic                        clk_i,           // clk_aon
    // verilator lint_off SYNCASYNCNET
    input  logic                        rst_ni,          // aon reset, also sampled by assertions
    // verilator lint_on SYNCASYNCNET
    // Access from the request handshake (destination side)
    input  logic                        req_valid_i,
    output logic                        req_ready_o,
    input  wdt_aon_req_t                req_i,
    // Response into the response handshake (source side)
    output logic                        rsp_valid_o,
    input  logic                        rsp_ready_i,
    output wdt_aon_rsp_t                rsp_o,
    // Status levels, from flops
    output logic         [NumHarts-1:0] hart_timeout_o,
    output logic                        stage1_o,
    output logic                        sys_reset_req_o
);

  `include "idscp_assert.svh"

  `IDSCP_PARAM_CHECK(gen_harts_check, (NumHarts >= 1) && (NumHarts <= WdtHeartbeatCount),
                     "idscp_wdt_aon: NumHarts must be 1 to 4")

  // ------------------------------------------------------------------------------------------
  // Access decode
  // ------------------------------------------------------------------------------------------
  logic                      perform;
  logic                      wr;
  logic       [        31:0] be_bits;
  logic                      cfg_sel;
  logic                      lock_refused;
  logic                      stage1_refused;
  logic                      ctrl_wr;
  logic                      timeout_wr;
  logic                      second_wr;
  logic                      window_wr;
  logic                      status_wr;
  logic                      kick_req;
  logic                      kick_early;
  logic                      kick;

  logic                      en_q;
  logic       [NumHarts-1:0] hart_en_q;
  logic                      rst_en_q;
  logic                      win_en_q;
  logic                      lock_q;
  logic       [        31:0] timeout_q;
  logic       [        31:0] second_q;
  logic       [        31:0] window_q;
  wdt_state_e                state_q;
  wdt_state_e                state_d;
  logic       [        31:0] count_q;
  logic       [        31:0] count_d;
  logic                      stage1_q;
  logic       [NumHarts-1:0] hart_timeout_q;
  logic       [NumHarts-1:0] beat_q;
  logic                      sys_reset_q;

  logic       [        31:0] timeout_eff;
  logic       [        31:0] second_eff;
  logic       [        31:0] window_eff;

  // The response is offered only on the performing edge, so the response handshake sees a
  // value that is stable while it is offered.
  assign req_ready_o = rsp_ready_i;
  assign perform = req_valid_i && rsp_ready_i;
  assign rsp_valid_o = perform;
  assign wr = perform && req_i.we;
  assign be_bits = {{8{req_i.be[3]}}, {8{req_i.be[2]}}, {8{req_i.be[1]}}, {8{req_i.be[0]}}};

  assign cfg_sel = (req_i.sel == WdtRegCtrl) || (req_i.sel == WdtRegTimeout) ||
                   (req_i.sel == WdtRegSecond) || (req_i.sel == WdtRegWindow);

  // The lock is checked before the stage-1 rule; both refuse the whole write.
  assign lock_refused = wr && cfg_sel && lock_q;
  assign stage1_refused = wr && (req_i.sel == WdtRegCtrl) && !lock_q && stage1_q;
  assign ctrl_wr = wr && (req_i.sel == WdtRegCtrl) && !lock_q && !stage1_q;
  assign timeout_wr = wr && (req_i.sel == WdtRegTimeout) && !lock_q;
  assign second_wr = wr && (req_i.sel == WdtRegSecond) && !lock_q;
  assign window_wr = wr && (req_i.sel == WdtRegWindow) && !lock_q;
  assign status_wr = wr && (req_i.sel == WdtRegStatus);

  // A value of 0 is taken as 1.
  assign timeout_eff = (timeout_q == '0) ? 32'd1 : timeout_q;
  assign second_eff = (second_q == '0) ? 32'd1 : second_q;
  assign window_eff = (window_q == '0) ? 32'd1 : window_q;

  // A kick is early only in the first stage with the window on; the window is checked against
  // the count of this cycle, so a kick on the expiry edge (count 1) is always inside it.
  assign kick_req = wr && (req_i.sel == WdtRegKick);
  assign kick_early = kick_req && win_en_q && (state_q == WdtStFirst) && (count_q > window_eff);
  assign kick = kick_req && !kick_early && (state_q != WdtStOff);

  // ------------------------------------------------------------------------------------------
  // CTRL, TIMEOUT, SECOND_STAGE, WINDOW
  // ------------------------------------------------------------------------------------------
  logic [        31:0] ctrl_word;
  logic [        31:0] ctrl_new;
  logic                en_rise;
  logic [NumHarts-1:0] hart_en_new;
  logic [NumHarts-1:0] hart_en_rise;

  always_comb begin
    ctrl_word = '0;
    ctrl_word[WdtCtrlEnLsb] = en_q;
    ctrl_word[WdtCtrlHartEnLsb+:NumHarts] = hart_en_q;
    ctrl_word[WdtCtrlRstEnLsb] = rst_en_q;
    ctrl_word[WdtCtrlWinEnLsb] = win_en_q;
    ctrl_word[WdtCtrlLockLsb] = lock_q;
  end

  assign ctrl_new     = reg_write_masked(ctrl_word, req_i.wdata, be_bits, WdtCtrlWrMask);
  assign hart_en_new  = ctrl_new[WdtCtrlHartEnLsb+:NumHarts];
  assign en_rise      = ctrl_wr && !en_q && ctrl_new[WdtCtrlEnLsb];
  assign hart_en_rise = ctrl_wr ? (hart_en_new & ~hart_en_q) : '0;

  // EN, RST_EN and LOCK are set only: a write of 0 leaves them set.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      en_q      <= 1'b0;
      hart_en_q <= '0;
      rst_en_q  <= 1'b0;
      win_en_q  <= 1'b0;
      lock_q    <= 1'b0;
    end else if (ctrl_wr) begin
      en_q      <= en_q || ctrl_new[WdtCtrlEnLsb];
      hart_en_q <= hart_en_new;
      rst_en_q  <= rst_en_q || ctrl_new[WdtCtrlRstEnLsb];
      win_en_q  <= ctrl_new[WdtCtrlWinEnLsb];
      lock_q    <= lock_q || ctrl_new[WdtCtrlLockLsb];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timeout_q <= WdtTimeoutReset;
      second_q  <= WdtSecondStageReset;
      window_q  <= WdtWindowReset;
    end else begin
      if (timeout_wr) begin
        timeout_q <= reg_write_masked(timeout_q, req_i.wdata, be_bits, WdtTimeoutWrMask);
      end
      if (second_wr) begin
        second_q <= reg_write_masked(second_q, req_i.wdata, be_bits, WdtSecondStageWrMask);
      end
      if (window_wr) begin
        window_q <= reg_write_masked(window_q, req_i.wdata, be_bits, WdtWindowWrMask);
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // System stage: priority kick, expiry, count
  // ------------------------------------------------------------------------------------------
  logic expire;
  logic stage1_set;
  logic reset_set;

  assign expire = (count_q == 32'd1);

  always_comb begin
    state_d    = state_q;
    count_d    = count_q;
    stage1_set = 1'b0;
    reset_set  = 1'b0;
    unique case (state_q)
      // Off: held until EN rises; a kick has no effect.
      WdtStOff: begin
        if (en_rise) begin
          state_d = WdtStFirst;
          count_d = timeout_eff;
        end
      end
      // First stage: its expiry sets STAGE1 and starts the second stage.
      WdtStFirst: begin
        if (kick) begin
          count_d = timeout_eff;
        end else if (expire) begin
          state_d    = WdtStSecond;
          count_d    = second_eff;
          stage1_set = 1'b1;
        end else begin
          count_d = count_q - 32'd1;
        end
      end
      // Second stage: a kick returns to the first; its expiry requests the system reset.
      WdtStSecond: begin
        if (kick) begin
          state_d = WdtStFirst;
          count_d = timeout_eff;
        end else if (expire) begin
          state_d   = WdtStExpired;
          count_d   = '0;
          reset_set = rst_en_q;
        end else begin
          count_d = count_q - 32'd1;
        end
      end
      // Expired: counter at 0 until a kick.
      WdtStExpired: begin
        if (kick) begin
          state_d = WdtStFirst;
          count_d = timeout_eff;
        end
      end
      default: begin
        state_d = WdtStOff;
        count_d = '0;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= WdtStOff;
      count_q     <= '0;
      sys_reset_q <= 1'b0;
    end else begin
      state_q     <= state_d;
      count_q     <= count_d;
      sys_reset_q <= sys_reset_q || reset_set;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Per-hart counters: priority reload, expiry, count; stopped while HART_EN[h] is clear and
  // at 0 after the expiry until reloaded.
  // ------------------------------------------------------------------------------------------
  logic [NumHarts-1:0][31:0] hart_count_q;
  logic [NumHarts-1:0]       beat_wr;
  logic [NumHarts-1:0]       timeout_clr;
  logic [NumHarts-1:0]       beat_clr;
  logic [NumHarts-1:0]       hart_reload;
  logic [NumHarts-1:0]       hart_expire;

  for (genvar h = 0; h < NumHarts; h++) begin : gen_hart
    assign beat_wr[h] = wr && (req_i.sel == WdtRegHeartbeat) && (req_i.hart == 2'(h)) &&
                        req_i.be[0] && req_i.wdata[WdtHeartbeatBeatLsb];
    assign timeout_clr[h] = status_wr && be_bits[WdtStatusHartTimeoutLsb+h] &&
                            req_i.wdata[WdtStatusHartTimeoutLsb+h];
    assign beat_clr[h] = status_wr && be_bits[WdtStatusBeatLsb+h] &&
                         req_i.wdata[WdtStatusBeatLsb+h];
    assign hart_reload[h] = beat_wr[h] || hart_en_rise[h] || timeout_clr[h];
    assign hart_expire[h] = hart_en_q[h] && !hart_reload[h] && (hart_count_q[h] == 32'd1);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        hart_count_q[h] <= '0;
      end else if (hart_reload[h]) begin
        hart_count_q[h] <= timeout_eff;
      end else if (hart_en_q[h] && (hart_count_q[h] != '0)) begin
        hart_count_q[h] <= hart_count_q[h] - 32'd1;
      end
    end

    // A clear on the expiry edge is also a reload, so the expiry does not happen.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        hart_timeout_q[h] <= 1'b0;
        beat_q[h]         <= 1'b0;
      end else begin
        hart_timeout_q[h] <= (hart_timeout_q[h] && !timeout_clr[h]) || hart_expire[h];
        beat_q[h]         <= (beat_q[h] && !beat_clr[h]) || beat_wr[h];
      end
    end
  end

  // STAGE1: set by the first-stage expiry, which wins over a clear on the same edge.
  logic stage1_clr;
  assign stage1_clr = status_wr && be_bits[WdtStatusStage1Lsb] && req_i.wdata[WdtStatusStage1Lsb];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage1_q <= 1'b0;
    end else begin
      stage1_q <= (stage1_q && !stage1_clr) || stage1_set;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Response, captured into the response handshake on the performing edge
  // ------------------------------------------------------------------------------------------
  logic [31:0] status_word;
  logic [31:0] rdata;

  always_comb begin
    status_word = '0;
    status_word[WdtStatusHartTimeoutLsb+:NumHarts] = hart_timeout_q;
    status_word[WdtStatusStage1Lsb] = stage1_q;
    status_word[WdtStatusBeatLsb+:NumHarts] = beat_q;
  end

  always_comb begin
    unique case (req_i.sel)
      WdtRegCtrl:    rdata = ctrl_word;
      WdtRegTimeout: rdata = timeout_q;
      WdtRegSecond:  rdata = second_q;
      WdtRegWindow:  rdata = window_q;
      WdtRegStatus:  rdata = status_word;
      WdtRegCount:   rdata = count_q;
      default:       rdata = '0;
    endcase
  end

  always_comb begin
    rsp_o.err   = lock_refused || stage1_refused || kick_early;
    rsp_o.log   = WdtLogNone;
    rsp_o.rdata = req_i.we ? '0 : rdata;
    if (lock_refused) begin
      rsp_o.log = WdtLogLocked;
    end else if (stage1_refused) begin
      rsp_o.log = WdtLogStage1;
    end else if (kick_early) begin
      rsp_o.log = WdtLogEarlyKick;
    end
  end

  assign hart_timeout_o  = hart_timeout_q;
  assign stage1_o        = stage1_q;
  assign sys_reset_req_o = sys_reset_q;

  // The heartbeat index of an access is below NumHarts (checked in the core domain).
  logic unused_req;
  assign unused_req = ^{req_i.hart, perform};

  `IDSCP_ASSERT_KNOWN(ReqValidKnown, req_valid_i)
  `IDSCP_ASSERT_KNOWN_IF(ReqKnown, req_i, req_valid_i)
  `IDSCP_ASSERT_KNOWN(StateKnown, state_q)
  `IDSCP_ASSERT_KNOWN(OutputsKnown, {hart_timeout_o, stage1_o, sys_reset_req_o})
  `IDSCP_ASSERT(HeartbeatInRange,
                (req_valid_i && (req_i.sel == WdtRegHeartbeat)) |-> (32'(req_i.hart) < NumHarts))
  `IDSCP_ASSERT(SysResetHeld, sys_reset_q |=> sys_reset_q)
  `IDSCP_ASSERT(KickBeatsExpiry, (kick && (state_q == WdtStFirst) && !stage1_q) |=> !stage1_q)
  `IDSCP_ASSERT(CountingNonZero,
                ((state_q == WdtStFirst) || (state_q == WdtStSecond)) |-> (count_q != '0))
  `IDSCP_ASSERT(ExpiredAtZero, (state_q == WdtStExpired) |-> (count_q == '0))

endmodule
