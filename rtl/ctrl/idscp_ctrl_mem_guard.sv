// Control-core access time-out and late-response drop (part of the MEM/WB port drivers).
//
// Counts the cycles of a register-port or AXI4 access, from its first request cycle to the
// acceptance and again from the acceptance to the response, saturating at mtimeout (timeout_i, 0
// disables). At the limit the access ends (timed_out_o, one cycle) while it waits for its response,
// or while its request is still presented on the register port (which may withdraw a request that
// was not accepted; expired_o gates its valid) or held back on AXI4; an AXI4 valid that is already
// driven is never withdrawn, so an AXI4 access waits for its request handshakes and times out only
// in the response phase. The response of an access that timed out after its acceptance still comes,
// or may come: it is counted (one on the register port, up to MaxLate per AXI4 channel; the core
// uses one AXI4 ID, so responses return in order) and dropped on arrival (drop outputs), never
// taken as the answer to a later access. While a register response is owed, a new register request
// is held back (one outstanding); while a channel owes MaxLate responses, a new request on it is
// held back. Timing: a 16-bit equality of two flops gates the register request valid.
module idscp_ctrl_mem_guard
  import idscp_ctrl_pkg::*;
(
    input  logic              clk_i,
    input  logic              rst_ni,
    // Access from MEM/WB
    input  ctrl_port_e        port_i,
    input  logic              load_i,
    input  logic              req_active_i,     // request presented (or held back) this cycle
    input  logic              req_wait_i,       // MwAccess: the request waits for acceptance
    input  logic              rsp_wait_i,       // MwResp: the response is awaited
    input  logic              accept_i,         // the request is accepted in this cycle
    input  logic       [15:0] timeout_i,
    // Raw response valids of the ports
    input  logic              reg_rsp_valid_i,
    input  logic              r_valid_i,
    input  logic              b_valid_i,
    // Results
    output logic              expired_o,        // the count reached the limit
    output logic              timed_out_o,      // the access ends with an access fault
    output logic              reg_hold_o,       // hold the register request back
    output logic              ar_hold_o,        // hold the AXI4 read request back
    output logic              aw_hold_o,        // hold the AXI4 write request back
    output logic              reg_drop_o,       // a register response now is a late one
    output logic              r_drop_o,         // an R beat now is a late one
    output logic              b_drop_o,         // a B response now is a late one
    // Voter status
    output logic              mismatch_o
);

  `include "idscp_assert.svh"

  // The AXI4 manager buffers at most two responses of each channel for the control core and
  // accepts no request whose answer it could not buffer: with two owed, a new request is held
  // back here (not driven, so it may still time out) instead of waiting on the manager.
  localparam int unsigned LateW = 2;
  localparam logic [LateW-1:0] MaxLate = 2'd2;

  logic [     15:0] count_q;
  logic [     15:0] count_d;
  logic             reg_late_q;
  logic [LateW-1:0] r_late_q;
  logic [LateW-1:0] b_late_q;
  logic             reg_late_d;
  logic [LateW-1:0] r_late_d;
  logic [LateW-1:0] b_late_d;
  logic             timed_port;
  logic             may_end;
  logic             arrive;
  logic [      1:0] mm;

  assign timed_port = (port_i == PortReg) || (port_i == PortAxi);

  always_comb begin : p_count
    count_d = '0;
    if ((req_active_i || rsp_wait_i) && timed_port && !accept_i) begin
      count_d = (count_q == timeout_i) ? count_q : count_q + 16'd1;
    end
  end

  idscp_tmr_reg #(
      .Width(16)
  ) u_mw_timeout_q (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (count_d),
      .inj_i     ('0),
      .q_o       (count_q),
      .mismatch_o(mm[0])
  );

  assign expired_o  = (timeout_i != 16'd0) && (count_q == timeout_i);
  assign reg_drop_o = reg_late_q;
  assign r_drop_o   = (r_late_q != '0);
  assign b_drop_o   = (b_late_q != '0);
  assign reg_hold_o = reg_late_q;
  assign ar_hold_o  = (r_late_q == MaxLate);
  assign aw_hold_o  = (b_late_q == MaxLate);

  // The own response of the access, not a late one.
  always_comb begin : p_arrive
    unique case (port_i)
      PortReg: arrive = reg_rsp_valid_i && !reg_late_q;
      PortAxi: arrive = load_i ? (r_valid_i && !r_drop_o) : (b_valid_i && !b_drop_o);
      default: arrive = 1'b0;
    endcase
  end

  // Where an access may end early: waiting for its response, presenting a register request,
  // or holding back an AXI4 request.
  always_comb begin : p_may_end
    may_end = rsp_wait_i && timed_port;
    if (req_wait_i && (port_i == PortReg)) begin
      may_end = 1'b1;
    end
    if (req_wait_i && (port_i == PortAxi) && (load_i ? ar_hold_o : aw_hold_o)) begin
      may_end = 1'b1;
    end
  end

  assign timed_out_o = expired_o && may_end && !(rsp_wait_i && arrive);

  // Owed responses: one more for an access that times out after acceptance, one less for each
  // late response that arrives.
  always_comb begin : p_late
    logic owe;
    owe        = timed_out_o && rsp_wait_i;
    reg_late_d = reg_late_q;
    r_late_d   = r_late_q;
    b_late_d   = b_late_q;
    if (reg_late_q && reg_rsp_valid_i) begin
      reg_late_d = 1'b0;
    end
    if (owe && (port_i == PortReg)) begin
      reg_late_d = 1'b1;
    end
    r_late_d = r_late_q + LateW'(owe && (port_i == PortAxi) && load_i) -
               LateW'(r_drop_o && r_valid_i);
    b_late_d = b_late_q + LateW'(owe && (port_i == PortAxi) && !load_i) -
               LateW'(b_drop_o && b_valid_i);
  end

  idscp_tmr_reg #(
      .Width(1 + 2 * LateW)
  ) u_mw_late_q (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       ({reg_late_d, r_late_d, b_late_d}),
      .inj_i     ('0),
      .q_o       ({reg_late_q, r_late_q, b_late_q}),
      .mismatch_o(mm[1])
  );

  assign mismatch_o = |mm;

  // A register response is owed only while the request port is held back, so a register
  // access can never time out after acceptance with one already owed.
  `IDSCP_ASSERT(OneRegOwed, (timed_out_o && rsp_wait_i && (port_i == PortReg)) |-> !reg_late_q)
  `IDSCP_ASSERT(LateNoOverflowR,
                !(ar_hold_o && timed_out_o && rsp_wait_i && load_i && (port_i == PortAxi)))
  `IDSCP_ASSERT_KNOWN(TimedOutKnown, timed_out_o)

endmodule
