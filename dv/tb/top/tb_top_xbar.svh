// Top-level testbench, included in module tb_top: the peripheral crossbar's tagged requester
// (the control core's register port) with a target that answers late (programs top_xbar_*).
// xbar_end_checks() runs at the end of every test and checks only the tests this file names.
// Testbench device (control-core store in the device window, seen in the retirement trace;
// acted on in top_xbar* tests only):
//   XBAR_PAUSE  bits 3:0: R, bits 7:4: W, each 0 to XbarPauseMax clk_aon periods. At the
//               watchdog's next acceptance of a control-core read, the testbench's clock gate
//               holds clk_aon low from its next falling edge for R whole periods (R rising
//               edges are left out), so that the read is answered about 4R core cycles later
//               than usual. At the watchdog's next answer to a control-core write, the same
//               for W periods, so that its request handshake returns to idle about 4W cycles
//               later and the next request waits in the crossbar's slot meanwhile. 0 disarms.
//   The gate (clk_aon_en of tb_top) changes only while the free-running clock is low, so
//   clk_aon has no short pulse and its edges stay on their grid; both resets stay released.
//   The watchdog page bounds each wait of its register interface for the always-on side
//   (WdtAonTimeout, 64 core cycles, from acceptance to answer and from answer to the return
//   to idle): each paused read must still be answered within it, without err (a return past
//   the bound would make the next read answer with err), after the control core has abandoned
//   it (checked here).
// Scoreboard of the control core's register port, in every test, written from the peripheral
// crossbar page ("Outstanding requests", "Responses"): read-only probes of the requester port
// 0 handshakes and of every target port. Each accepted request is decoded here from the
// register map (block windows of the peripheral region); a request must not be accepted with a
// tag still outstanding or to a destination that still owes the control core a response; each
// target response to a request of kind SrcCtrl (in the target's acceptance order) answers the
// control core's request in flight to that target; a request with no target is answered with
// err and zero data in the next cycle; responses are delivered one per cycle in arrival order,
// same-cycle arrivals in ascending target index, the crossbar's own answer last, each with the
// tag of the request it answers. A request whose address matches a register-port time-out
// event of the core while it is outstanding is counted as abandoned.
// top_xbar* only, from the control-core page ("Access time-out"): every control-core load or
// store of the peripheral region that retires takes the response delivered for its own request
// (address, data of a word load), never a late one; a trapped access is either answered with
// err or timed out.
// +xbar_trace prints every cycle with a control-core register request, every target response
// arrival for it and every control-core retirement (lines "XBAR <cycle> ...").

localparam logic [31:0] XbarPauseDev = 32'h4000_0070;
localparam int unsigned XbarNumTgt = idscp_reg_pkg::PeriphNumTgt;
localparam int unsigned XbarDstLocal = XbarNumTgt;  // the crossbar's own err answer
localparam int unsigned XbarDstWdt = idscp_reg_pkg::PeriphTgtWdt;
localparam int unsigned XbarDstIntc = idscp_reg_pkg::PeriphTgtIntc;
localparam int unsigned XbarNumTags = 1 << RegTagW;
// The watchdog page's wait bound of its register interface (WdtAonTimeout), in core cycles.
localparam int unsigned XbarWdtBound = 64;
// Longest pause the device takes: an allowed access takes at most 19 core cycles, and each
// left-out clk_aon period adds 4, so 11 periods stay within the bound.
localparam int unsigned XbarPauseMax = 11;
localparam int unsigned XbarPauseWrRounds = 25;  // rounds whose watchdog write is paused too
// The program (top_xbar_ctrl.c): rounds, each with one paused watchdog read abandoned; rounds
// of the "wait" kind, whose next watchdog read waits in the crossbar for the late response and
// is then accepted; rounds of the "request-phase" kind, whose next watchdog read times out
// there; rounds with an abandoned interrupt-controller CLAIM read as well.
localparam int unsigned XbarRounds = 26;
localparam int unsigned XbarWaitRounds = 3;
localparam int unsigned XbarReqPhaseRounds = 3;
localparam int unsigned XbarClaimRounds = 2;

// Destination of a register-bus address, from the register map: the peripheral region
// 0x0200_0000 to 0x0200_FFFF, 4 KB blocks at offsets 0x0000 (system control) to 0x4000 (error
// management unit), the interrupt controller's 32 KB at 0x8000, nothing at 0x5000 to 0x7FFF.
function automatic int unsigned xbar_decode(logic [31:0] addr);
  if (addr[31:16] != 16'h0200) return XbarDstLocal;
  if (addr[15]) return 5;
  if (addr[14:12] <= 3'd4) return int'(addr[14:12]);
  return XbarDstLocal;
endfunction

// RV32 word loads (lw, c.lw, c.lwsp): the only loads whose data the retirement check compares.
function automatic bit xbar_is_word_load(logic [31:0] insn);
  if (insn[1:0] == 2'b11) return (insn[6:0] == 7'b000_0011) && (insn[14:12] == 3'b010);
  return (insn[15:13] == 3'b010) && (insn[1:0] == 2'b00 || insn[1:0] == 2'b10);
endfunction

// Requests of the control core accepted by the crossbar and not yet delivered, by tag.
typedef enum int unsigned {
  XbarFree,
  XbarInFlight,  // accepted, its destination has not answered
  XbarArrived    // answered, waiting in the crossbar for delivery
} xbar_state_e;

typedef struct {
  logic [31:0] rdata;
  logic        err;
  int unsigned tag;
} xbar_rsp_t;

// A response delivered for a request the core still waits for: its retirement takes it.
typedef struct {
  logic [31:0] addr;
  logic        we;
  logic [31:0] rdata;
  logic        err;
} xbar_taken_t;

// A watchdog acceptance of a control-core request, for the pause checks.
typedef struct {
  longint unsigned cycle;
  bit              we;
  bit              paused;
} xbar_wdt_acc_t;

xbar_state_e                       xbar_state                  [   XbarNumTags];
int unsigned                       xbar_dst                    [   XbarNumTags];
logic            [           31:0] xbar_addr                   [   XbarNumTags];
logic                              xbar_we                     [   XbarNumTags];
bit                                xbar_abandoned              [   XbarNumTags];
xbar_rsp_t                         xbar_expected               [             $];
xbar_taken_t                       xbar_taken                  [             $];
// Per target: requester kinds of the requests it accepted, in order.
idscp_src_kind_e                   xbar_tgt_kinds              [    XbarNumTgt] [$];
xbar_wdt_acc_t                     xbar_wdt_acc                [             $];
bit                                xbar_local_due = 1'b0;
int unsigned                       xbar_accepts = 0;
int unsigned                       xbar_delivered = 0;
int unsigned                       xbar_abandon_count = 0;
int unsigned                       xbar_abandon_dst            [XbarNumTgt + 1];
int unsigned                       xbar_late_delivered = 0;
int unsigned                       xbar_req_phase_timeouts = 0;
int unsigned                       xbar_multi_arrival = 0;
int unsigned                       xbar_multi_outstanding = 0;
int unsigned                       xbar_max_outstanding = 0;
logic            [XbarNumTags-1:0] xbar_tags_used = '0;
// A presented request that waits because its destination owes the core a response.
bit                                xbar_waiting = 1'b0;
int unsigned                       xbar_wait_accepted = 0;
int unsigned                       xbar_wait_timed_out = 0;
int unsigned                       xbar_retire_checked = 0;
int unsigned                       xbar_errors = 0;
bit                                xbar_trace = 1'b0;
bit                                xbar_on = 1'b0;
int unsigned                       xbar_pause_armed = 0;
int unsigned                       xbar_pause_wr_armed = 0;
int unsigned                       xbar_pauses = 0;
int unsigned                       xbar_pauses_wr = 0;
int unsigned                       xbar_pause_ok = 0;
bit                                xbar_pausing = 1'b0;

initial begin
  xbar_trace = $test$plusargs("xbar_trace") != 0;
  for (int unsigned k = 0; k < XbarNumTags; k++) begin
    xbar_state[k]     = XbarFree;
    xbar_dst[k]       = 0;
    xbar_addr[k]      = '0;
    xbar_we[k]        = 1'b0;
    xbar_abandoned[k] = 1'b0;
  end
  for (int unsigned d = 0; d <= XbarNumTgt; d++) xbar_abandon_dst[d] = 0;
end

function automatic void xbar_error(string msg);
  xbar_errors++;
  idscp_dv_report::error("top", $sformatf("xbar: %s (cycle %0d)", msg, cycle));
endfunction

// The in-flight request of the control core to destination d, or -1.
function automatic int xbar_in_flight(int unsigned d);
  for (int unsigned k = 0; k < XbarNumTags; k++) begin
    if (xbar_state[k] == XbarInFlight && xbar_dst[k] == d) return int'(k);
  end
  return -1;
endfunction

function automatic void xbar_arrive(int unsigned d, logic [31:0] rdata, logic err);
  int        k;
  xbar_rsp_t r;
  k = xbar_in_flight(d);
  if (k < 0) begin
    xbar_error($sformatf("response of destination %0d with no control-core request in flight", d));
    return;
  end
  xbar_state[k] = XbarArrived;
  r.rdata       = rdata;
  r.err         = err;
  r.tag         = 32'(k);
  xbar_expected.push_back(r);
endfunction

// The watchdog's answer to a control-core request: a paused one must come without err, within
// the watchdog's wait bound, and after the core abandoned the request.
function automatic void xbar_wdt_answer(idscp_reg_rsp_t rsp);
  xbar_wdt_acc_t   acc;
  int              k;
  longint unsigned lat;
  if (xbar_wdt_acc.size() == 0) begin
    xbar_error("watchdog answer with no control-core acceptance recorded");
    return;
  end
  acc = xbar_wdt_acc.pop_front();
  if (acc.we && xbar_pause_wr_armed != 0) begin
    fork
      automatic int unsigned periods = xbar_pause_wr_armed;
      xbar_aon_pause(periods);
    join_none
    xbar_pause_wr_armed = 0;
    xbar_pauses_wr++;
  end
  if (!acc.paused) return;
  lat = cycle - acc.cycle;
  k   = xbar_in_flight(XbarDstWdt);
  idscp_dv_report::info(
      "top", $sformatf(
      "xbar: paused watchdog access answered %0d cycles after acceptance, err %0d", lat, rsp.err));
  if (rsp.err) begin
    xbar_error("paused watchdog access answered with err");
  end else if (lat >= longint'(XbarWdtBound)) begin
    xbar_error($sformatf("paused watchdog access answered after %0d cycles", lat));
  end else if (k < 0 || !xbar_abandoned[k]) begin
    xbar_error("paused watchdog access answered before the core abandoned it");
  end else begin
    xbar_pause_ok++;
  end
endfunction

always @(posedge clk_core) begin
  int unsigned            d;
  int unsigned            tag;
  int unsigned            arrivals;
  int unsigned            outstanding;
  xbar_rsp_t              exp_rsp;
  xbar_taken_t            taken;
  idscp_src_kind_e        kind;
  logic            [31:0] addr;
  if (running) begin
    // Acceptance first: the waiting rules are decided from the state before this cycle.
    if (xbar_trace && u_dut.rreq_valid[0]) begin
      $display("XBAR %0d request %08h tag %0d ready %0d", cycle, u_dut.rreq[0].addr,
               u_dut.rreq_tag[0], u_dut.rreq_ready[0]);
    end
    if (u_dut.rreq_valid[0] && !u_dut.rreq_ready[0] && xbar_in_flight(
            xbar_decode(u_dut.rreq[0].addr)
        ) >= 0) begin
      xbar_waiting = 1'b1;
    end
    if (u_dut.rreq_valid[0] && u_dut.rreq_ready[0]) begin
      addr = u_dut.rreq[0].addr;
      tag  = 32'(u_dut.rreq_tag[0]);
      d    = xbar_decode(addr);
      xbar_accepts++;
      if (xbar_state[tag] != XbarFree) begin
        xbar_error($sformatf("request %08h accepted with tag %0d still outstanding", addr, tag));
      end else if (xbar_in_flight(d) >= 0) begin
        xbar_error($sformatf("request %08h accepted while destination %0d still owes one", addr, d
                   ));
      end else if (d == XbarDstLocal && xbar_local_due) begin
        xbar_error($sformatf("request %08h accepted while the crossbar owes an answer", addr));
      end
      if (xbar_waiting) begin
        xbar_wait_accepted++;
        idscp_dv_report::info(
            "top", $sformatf(
            "xbar: %08h accepted at cycle %0d after waiting for destination %0d", addr, cycle, d));
      end
      xbar_waiting        = 1'b0;
      xbar_state[tag]     = XbarInFlight;
      xbar_dst[tag]       = d;
      xbar_addr[tag]      = addr;
      xbar_we[tag]        = u_dut.rreq[0].we;
      xbar_abandoned[tag] = 1'b0;
      xbar_tags_used[tag] = 1'b1;
    end
    // Delivery: the head of the arrival order, with its tag.
    if (u_dut.rrsp_valid[0]) begin
      tag = 32'(u_dut.rrsp_tag[0]);
      xbar_delivered++;
      if (xbar_expected.size() == 0) begin
        xbar_error($sformatf("response with tag %0d delivered, none expected", tag));
      end else begin
        exp_rsp = xbar_expected.pop_front();
        if (tag != exp_rsp.tag || u_dut.rrsp[0].rdata != exp_rsp.rdata ||
            u_dut.rrsp[0].err != exp_rsp.err) begin
          xbar_error($sformatf(
                     "delivered tag %0d data %08h err %0d, expected tag %0d data %08h err %0d",
                     tag,
                     u_dut.rrsp[0].rdata,
                     u_dut.rrsp[0].err,
                     exp_rsp.tag,
                     exp_rsp.rdata,
                     exp_rsp.err
                     ));
        end
        if (xbar_abandoned[exp_rsp.tag]) begin
          xbar_late_delivered++;
          idscp_dv_report::info("top", $sformatf(
                                "xbar: late answer to abandoned %08h (tag %0d) delivered at %0d",
                                xbar_addr[exp_rsp.tag],
                                exp_rsp.tag,
                                cycle
                                ));
        end else if (xbar_on) begin
          // The response the core waits for: its access retires next (xbar_retire).
          if (xbar_taken.size() != 0) begin
            xbar_error($sformatf(
                       "response to %08h delivered before the previous access retired",
                       xbar_addr[exp_rsp.tag]
                       ));
          end
          taken.addr  = xbar_addr[exp_rsp.tag];
          taken.we    = xbar_we[exp_rsp.tag];
          taken.rdata = exp_rsp.rdata;
          taken.err   = exp_rsp.err;
          xbar_taken.push_back(taken);
        end
        xbar_state[exp_rsp.tag]     = XbarFree;
        xbar_abandoned[exp_rsp.tag] = 1'b0;
      end
    end
    // Arrivals of this cycle, in ascending target index, the crossbar's own answer last.
    arrivals = 0;
    for (int unsigned t = 0; t < XbarNumTgt; t++) begin
      if (u_dut.rtgt_rsp_valid[t]) begin
        if (xbar_tgt_kinds[t].size() == 0) begin
          xbar_error($sformatf("target %0d answered with no request accepted", t));
        end else begin
          kind = xbar_tgt_kinds[t].pop_front();
          if (kind == SrcCtrl) begin
            if (xbar_trace) $display("XBAR %0d arrival from target %0d", cycle, t);
            if (t == XbarDstWdt) xbar_wdt_answer(u_dut.rtgt_rsp[t]);
            xbar_arrive(t, u_dut.rtgt_rsp[t].rdata, u_dut.rtgt_rsp[t].err);
            arrivals++;
          end
        end
      end
    end
    if (xbar_local_due) begin
      xbar_arrive(XbarDstLocal, '0, 1'b1);
      arrivals++;
      xbar_local_due = 1'b0;
    end
    if (arrivals > 1) xbar_multi_arrival++;
    // A request without a target is answered by the crossbar in the next cycle.
    if (u_dut.rreq_valid[0] && u_dut.rreq_ready[0] && xbar_decode(
            u_dut.rreq[0].addr
        ) == XbarDstLocal) begin
      xbar_local_due = 1'b1;
    end
    // Target acceptances, for the target-side order; a paused watchdog access starts here.
    for (int unsigned t = 0; t < XbarNumTgt; t++) begin
      if (u_dut.rtgt_req_valid[t] && u_dut.rtgt_req_ready[t]) begin
        xbar_tgt_kinds[t].push_back(u_dut.rtgt_req[t].src.kind);
        if (t == XbarDstWdt && u_dut.rtgt_req[t].src.kind == SrcCtrl) begin
          xbar_wdt_acc.push_back('{cycle: cycle, we: u_dut.rtgt_req[t].we,
                                 paused: xbar_pause_armed != 0 && !u_dut.rtgt_req[t].we});
          if (xbar_pause_armed != 0 && !u_dut.rtgt_req[t].we) begin
            fork
              automatic int unsigned periods = xbar_pause_armed;
              xbar_aon_pause(periods);
            join_none
            xbar_pause_armed = 0;
            xbar_pauses++;
          end
        end
      end
    end
    // The core's register-port time-out: the outstanding request of that address is abandoned;
    // with none outstanding the access ended before acceptance.
    if (u_dut.ctrl_timeout_err.valid && u_dut.ctrl_timeout_err.src == ErrSrcPeriph) begin
      int found;
      found = -1;
      for (int unsigned k = 0; k < XbarNumTags; k++) begin
        if (xbar_state[k] != XbarFree && !xbar_abandoned[k] &&
            xbar_addr[k] == 32'(u_dut.ctrl_timeout_err.addr)) begin
          found = int'(k);
        end
      end
      if (found >= 0) begin
        xbar_abandoned[found] = 1'b1;
        xbar_abandon_count++;
        xbar_abandon_dst[xbar_dst[found]]++;
        idscp_dv_report::info("top", $sformatf(
                              "xbar: %08h (tag %0d) abandoned by the core at cycle %0d",
                              xbar_addr[found],
                              found,
                              cycle
                              ));
      end else begin
        xbar_req_phase_timeouts++;
        if (xbar_waiting) xbar_wait_timed_out++;
        idscp_dv_report::info("top", $sformatf(
                              "xbar: %08h timed out before acceptance at cycle %0d%s",
                              32'(u_dut.ctrl_timeout_err.addr),
                              cycle,
                              xbar_waiting ? ", waiting for its destination" : ""
                              ));
      end
      xbar_waiting = 1'b0;
    end
    if (!u_dut.rreq_valid[0]) xbar_waiting = 1'b0;
    outstanding = 0;
    for (int unsigned k = 0; k < XbarNumTags; k++) begin
      if (xbar_state[k] != XbarFree) outstanding++;
    end
    if (outstanding > 1) xbar_multi_outstanding++;
    if (outstanding > xbar_max_outstanding) xbar_max_outstanding = outstanding;
    if (xbar_trace && ctrl_tr.valid) begin
      $display("XBAR %0d retire %08h %08h trap %0d", cycle, ctrl_tr.pc, ctrl_tr.insn, ctrl_tr.trap);
    end
    if (xbar_on && ctrl_tr.valid) xbar_retire(ctrl_tr);
  end
end

// A retired control-core instruction against the responses the core waited for (top_xbar*).
function automatic void xbar_retire(idscp_trace_t r);
  xbar_taken_t taken;
  if (r.trap) begin
    if ((r.cause != 32'd5 && r.cause != 32'd7) || r.tval[31:16] != 16'h0200) return;
    // An access fault in the peripheral region: answered with err, or timed out (no answer).
    if (xbar_taken.size() != 0) begin
      taken = xbar_taken.pop_front();
      if (!taken.err || taken.addr != r.tval) begin
        xbar_error($sformatf(
                   "fault at %08h, but the response taken was for %08h, err %0d",
                   r.tval,
                   taken.addr,
                   taken.err
                   ));
      end
    end
    xbar_retire_checked++;
    return;
  end
  if (!r.mem_valid || r.mem_addr[31:16] != 16'h0200) return;
  xbar_retire_checked++;
  if (xbar_taken.size() == 0) begin
    xbar_error($sformatf("access to %08h retired with no response delivered for it", r.mem_addr));
    return;
  end
  taken = xbar_taken.pop_front();
  if (taken.addr[31:2] != r.mem_addr[31:2] || taken.we != r.mem_we || taken.err) begin
    xbar_error($sformatf(
               "access to %08h (write %0d) retired with the response for %08h (write %0d, err %0d)",
               r.mem_addr,
               r.mem_we,
               taken.addr,
               taken.we,
               taken.err
               ));
  end else if (!r.mem_we && r.rd_we && xbar_is_word_load(r.insn) && r.rd_wdata != taken.rdata) begin
    xbar_error(
        $sformatf(
        "load of %08h returned %08h, its response carried %08h", r.mem_addr, r.rd_wdata, taken.rdata
        ));
  end
endfunction

// The testbench clock gate: P rising edges of clk_aon left out, from its next falling edge.
task automatic xbar_aon_pause(int unsigned periods);
  if (xbar_pausing) begin
    xbar_error("a clk_aon pause armed while one is running");
    return;
  end
  xbar_pausing = 1'b1;
  @(negedge clk_aon_free);
  clk_aon_en = 1'b0;
  idscp_dv_report::info("top", $sformatf(
                        "xbar: clk_aon held low for %0d periods from cycle %0d", periods, cycle));
  repeat (periods) @(negedge clk_aon_free);
  clk_aon_en   = 1'b1;
  xbar_pausing = 1'b0;
endtask

always @(posedge clk_core) begin
  if (running && xbar_on && is_store(ctrl_tr) && ctrl_tr.mem_addr == XbarPauseDev) begin
    if (ctrl_tr.mem_wdata[31:8] != '0 || 32'(ctrl_tr.mem_wdata[3:0]) > XbarPauseMax ||
        32'(ctrl_tr.mem_wdata[7:4]) > XbarPauseMax) begin
      xbar_error($sformatf(
                 "XBAR_PAUSE %08h past the longest pause %0d", ctrl_tr.mem_wdata, XbarPauseMax));
    end else begin
      xbar_pause_armed    = 32'(ctrl_tr.mem_wdata[3:0]);
      xbar_pause_wr_armed = 32'(ctrl_tr.mem_wdata[7:4]);
    end
  end
end

// The test name is read before the test sequence sets running.
initial begin
  wait (running);
  xbar_on = (test_name.len() >= 8) && (test_name.substr(0, 7) == "top_xbar");
end

function automatic void xbar_end_checks();
  int unsigned outstanding = 0;
  for (int unsigned k = 0; k < XbarNumTags; k++) begin
    if (xbar_state[k] != XbarFree) outstanding++;
  end
  if (!xbar_on) return;
  checks++;
  idscp_dv_report::info("top", $sformatf(
                        {
                          "xbar: %0d accepted, %0d delivered, %0d abandoned (%0d watchdog, ",
                          "%0d interrupt controller), %0d late delivered, %0d request-phase ",
                          "time-outs (%0d waiting for their destination), %0d accepted after ",
                          "waiting, %0d cycles with several arrivals, %0d cycles with several ",
                          "outstanding (at most %0d), tags used %b, %0d read pauses (%0d ",
                          "answered late within the bound), %0d write pauses, %0d retirements ",
                          "checked"
                        },
                        xbar_accepts,
                        xbar_delivered,
                        xbar_abandon_count,
                        xbar_abandon_dst[XbarDstWdt],
                        xbar_abandon_dst[XbarDstIntc],
                        xbar_late_delivered,
                        xbar_req_phase_timeouts,
                        xbar_wait_timed_out,
                        xbar_wait_accepted,
                        xbar_multi_arrival,
                        xbar_multi_outstanding,
                        xbar_max_outstanding,
                        xbar_tags_used,
                        xbar_pauses,
                        xbar_pause_ok,
                        xbar_pauses_wr,
                        xbar_retire_checked
                        ));
  if (xbar_abandon_dst[XbarDstWdt] != XbarRounds ||
      xbar_abandon_dst[XbarDstIntc] != XbarClaimRounds ||
      xbar_abandon_count != XbarRounds + XbarClaimRounds ||
      xbar_late_delivered != xbar_abandon_count) begin
    xbar_error($sformatf(
               "%0d abandoned (%0d watchdog, %0d interrupt controller), %0d late delivered",
               xbar_abandon_count,
               xbar_abandon_dst[XbarDstWdt],
               xbar_abandon_dst[XbarDstIntc],
               xbar_late_delivered
               ));
  end
  if (xbar_pauses != XbarRounds || xbar_pause_ok != XbarRounds ||
      xbar_pauses_wr != XbarPauseWrRounds) begin
    xbar_error($sformatf(
               "%0d read pauses, %0d answered late within the bound, %0d write pauses",
               xbar_pauses,
               xbar_pause_ok,
               xbar_pauses_wr
               ));
  end
  if (xbar_wait_timed_out != XbarReqPhaseRounds ||
      xbar_req_phase_timeouts != XbarReqPhaseRounds) begin
    xbar_error($sformatf(
               "%0d request-phase time-outs (%0d waiting for their destination), expected %0d",
               xbar_req_phase_timeouts,
               xbar_wait_timed_out,
               XbarReqPhaseRounds
               ));
  end
  if (xbar_wait_accepted != XbarWaitRounds) begin
    xbar_error($sformatf(
               "%0d requests accepted after waiting for their destination, expected %0d",
               xbar_wait_accepted,
               XbarWaitRounds
               ));
  end
  if (xbar_multi_arrival == 0) xbar_error("no cycle with two responses arriving at once");
  if (xbar_multi_outstanding == 0) xbar_error("never two requests outstanding at once");
  // Tag 3 would need three abandoned requests owed at once; the watchdog is the only target
  // slow enough to stay owed across a trap, so two are owed at most (the control-core unit
  // test has all four owed).
  if (xbar_tags_used[2:0] != 3'b111) begin
    xbar_error($sformatf("tags used %b, expected 0 to 2", xbar_tags_used));
  end
  if (xbar_retire_checked == 0) xbar_error("no register access retired");
  if (outstanding != 0 || xbar_expected.size() != 0 || xbar_taken.size() != 0) begin
    xbar_error($sformatf(
               "%0d requests outstanding, %0d responses undelivered, %0d not retired at the end",
               outstanding,
               xbar_expected.size(),
               xbar_taken.size()
               ));
  end
  if (xbar_pausing || !clk_aon_en) xbar_error("clk_aon still held at the end");
endfunction
