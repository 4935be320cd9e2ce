// Top-level testbench, included in module tb_top: the peripheral crossbar's tagged requester
// (the control core's register port) and a target that never answers (programs top_xbar_*).
// xbar_end_checks() runs at the end of every test and checks only the tests this file names.
// Testbench device (control-core store in the device window, seen in the retirement trace):
//   XBAR_AON   1 stops clk_aon (held low from its next falling edge), 0 lets it run again
//              XbarRunDelay core cycles later
//              (the always-on reset stays released: the watchdog page allows it only with the
//              core reset, so the never-answering watchdog is made by the stopped clock)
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
// +xbar_trace prints every cycle with a control-core register request and every target
// response arrival for it (lines "XBAR <cycle> ...").
// End checks (top_xbar*): as many abandoned requests as the program has rounds (XbarRounds),
// each accepted while clk_aon was stopped and delivered late, nothing outstanding at the end,
// at least one request-phase time-out, clk_aon running at the end, and at least one cycle in
// which two or more responses arrived for the control core.

localparam logic [31:0] XbarAonDev = 32'h4000_0050;
localparam int unsigned XbarNumTgt = idscp_reg_pkg::PeriphNumTgt;
localparam int unsigned XbarDstLocal = XbarNumTgt;  // the crossbar's own err answer
localparam int unsigned XbarNumTags = 1 << RegTagW;
localparam int unsigned XbarRounds = 10;  // XBAR_ROUNDS of top_xbar_ctrl.c
// clk_aon restarts this many core cycles after the retirement of the store that asks for it,
// so that the watchdog's late response reaches the crossbar while the program's reads that
// follow the store are answered (the program moves them by 0 to 7 cycles from round to round).
localparam int unsigned XbarRunDelay = 8;

// Destination of a register-bus address, from the register map: the peripheral region
// 0x0200_0000 to 0x0200_FFFF, 4 KB blocks at offsets 0x0000 (system control) to 0x4000 (error
// management unit), the interrupt controller's 32 KB at 0x8000, nothing at 0x5000 to 0x7FFF.
function automatic int unsigned xbar_decode(logic [31:0] addr);
  if (addr[31:16] != 16'h0200) return XbarDstLocal;
  if (addr[15]) return 5;
  if (addr[14:12] <= 3'd4) return int'(addr[14:12]);
  return XbarDstLocal;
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

xbar_state_e            xbar_state                  [XbarNumTags];
int unsigned            xbar_dst                    [XbarNumTags];
logic            [31:0] xbar_addr                   [XbarNumTags];
bit                     xbar_abandoned              [XbarNumTags];
xbar_rsp_t              xbar_expected               [          $];
// Per target: requester kinds of the requests it accepted, in order.
idscp_src_kind_e        xbar_tgt_kinds              [ XbarNumTgt] [$];
bit                     xbar_local_due = 1'b0;
int unsigned            xbar_local_tag = 0;
int unsigned            xbar_accepts = 0;
int unsigned            xbar_delivered = 0;
int unsigned            xbar_abandon_count = 0;
int unsigned            xbar_late_delivered = 0;
int unsigned            xbar_req_phase_timeouts = 0;
int unsigned            xbar_multi_arrival = 0;
int unsigned            xbar_wdt_accept_stopped = 0;
int unsigned            xbar_errors = 0;
bit                     xbar_aon_stopped = 1'b0;
bit                     xbar_trace = 1'b0;
int unsigned            xbar_aon_stops = 0;

initial begin
  xbar_trace = $test$plusargs("xbar_trace") != 0;
  for (int unsigned k = 0; k < XbarNumTags; k++) begin
    xbar_state[k]     = XbarFree;
    xbar_dst[k]       = 0;
    xbar_addr[k]      = '0;
    xbar_abandoned[k] = 1'b0;
  end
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

always @(posedge clk_core) begin
  int unsigned            d;
  int unsigned            tag;
  int unsigned            arrivals;
  xbar_rsp_t              exp_rsp;
  idscp_src_kind_e        kind;
  logic            [31:0] addr;
  if (running) begin
    // Acceptance first: the waiting rules are decided from the state before this cycle.
    if (xbar_trace && u_dut.rreq_valid[0]) begin
      $display("XBAR %0d request %08h tag %0d ready %0d", cycle, u_dut.rreq[0].addr,
               u_dut.rreq_tag[0], u_dut.rreq_ready[0]);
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
      xbar_state[tag]     = XbarInFlight;
      xbar_dst[tag]       = d;
      xbar_addr[tag]      = addr;
      xbar_abandoned[tag] = 1'b0;
      if (d == 3 && xbar_aon_stopped) xbar_wdt_accept_stopped++;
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
                                "xbar: late response of abandoned %08h (tag %0d) delivered at cycle %0d",
                                xbar_addr[exp_rsp.tag],
                                exp_rsp.tag,
                                cycle
                                ));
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
    // Target acceptances, for the target-side order.
    for (int unsigned t = 0; t < XbarNumTgt; t++) begin
      if (u_dut.rtgt_req_valid[t] && u_dut.rtgt_req_ready[t]) begin
        xbar_tgt_kinds[t].push_back(u_dut.rtgt_req[t].src.kind);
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
        idscp_dv_report::info("top", $sformatf(
                              "xbar: %08h (tag %0d) abandoned by the core at cycle %0d",
                              xbar_addr[found],
                              found,
                              cycle
                              ));
      end else begin
        xbar_req_phase_timeouts++;
        idscp_dv_report::info("top", $sformatf(
                              "xbar: %08h timed out before acceptance at cycle %0d",
                              32'(u_dut.ctrl_timeout_err.addr),
                              cycle
                              ));
      end
    end
  end
end

// clk_aon stop and restart on the program's request.
task automatic xbar_aon_set(bit stop);
  if (stop && !xbar_aon_stopped) begin
    @(negedge clk_aon);
    force clk_aon = 1'b0;
    xbar_aon_stopped = 1'b1;
    xbar_aon_stops++;
    idscp_dv_report::info("top", $sformatf("xbar: clk_aon stopped at cycle %0d", cycle));
  end else if (!stop && xbar_aon_stopped) begin
    repeat (XbarRunDelay) @(posedge clk_core);
    release clk_aon;
    xbar_aon_stopped = 1'b0;
    idscp_dv_report::info("top", $sformatf("xbar: clk_aon running again at cycle %0d", cycle));
  end
endtask

always @(posedge clk_core) begin
  if (running && is_store(ctrl_tr) && ctrl_tr.mem_addr == XbarAonDev) begin
    fork
      automatic bit stop = ctrl_tr.mem_wdata[0];
      xbar_aon_set(stop);
    join_none
  end
end

function automatic void xbar_end_checks();
  int unsigned outstanding = 0;
  for (int unsigned k = 0; k < XbarNumTags; k++) begin
    if (xbar_state[k] != XbarFree) outstanding++;
  end
  if (test_name.substr(0, 7) != "top_xbar") return;
  checks++;
  idscp_dv_report::info("top", $sformatf(
                        {
                          "xbar: %0d accepted, %0d delivered, %0d abandoned, %0d late delivered, ",
                          "%0d request-phase time-outs, %0d cycles with several arrivals, ",
                          "%0d clk_aon stops, %0d watchdog accepts while stopped"
                        },
                        xbar_accepts,
                        xbar_delivered,
                        xbar_abandon_count,
                        xbar_late_delivered,
                        xbar_req_phase_timeouts,
                        xbar_multi_arrival,
                        xbar_aon_stops,
                        xbar_wdt_accept_stopped
                        ));
  if (xbar_abandon_count != XbarRounds || xbar_late_delivered != XbarRounds) begin
    xbar_error($sformatf(
               "%0d abandoned and %0d late delivered, expected %0d each",
               xbar_abandon_count,
               xbar_late_delivered,
               XbarRounds
               ));
  end
  if (xbar_wdt_accept_stopped != XbarRounds || xbar_aon_stops != XbarRounds) begin
    xbar_error($sformatf(
               "%0d watchdog requests accepted in %0d clk_aon stops, expected %0d",
               xbar_wdt_accept_stopped,
               xbar_aon_stops,
               XbarRounds
               ));
  end
  if (xbar_req_phase_timeouts == 0) xbar_error("no request-phase time-out");
  if (xbar_multi_arrival == 0) xbar_error("no cycle with two responses arriving at once");
  if (outstanding != 0 || xbar_expected.size() != 0) begin
    xbar_error($sformatf(
               "%0d requests outstanding, %0d responses undelivered at the end",
               outstanding,
               xbar_expected.size()
               ));
  end
  if (xbar_aon_stopped) xbar_error("clk_aon still stopped at the end");
endfunction
