// Load-store unit TCM turn: bounds each hart's wait on the TCM compute data port.
//
// The port is shared by the harts, and a refused TCM access is withdrawn and replayed by the
// pipeline, so the TCM arbiter's anti-starvation counter (per port) bounds the port's wait but
// not a hart's. Per target (ITCM, DTCM) this unit keeps a mask of the harts whose request to
// that target was refused (not granted, or not presented because of the turn) and a turn among
// them. While the mask of a target is not empty, only the turn hart's request to that target is
// presented (req_allow_o); the others are answered replay with a wake in the next cycle and
// enter the mask. The turn hart's bit is cleared when the TCM grants its request (unless the
// request stage holds a request of the same hart that the TCM did not take: that younger
// request is discarded in cycle 1), when the hart is cancelled, or when the turn hart has not
// presented a request to the target for TcmTurnTimeout cycles; the turn then moves to the next
// hart of the mask in round-robin order.
// Timing: req_allow_o is a mux of a register by the request's hart and target (the allow
// masks are registers: all ones with an empty mask, else the one-hot turn). The grant enters
// only the next-state masks, the round-robin pick and the registers.
module idscp_lsu_tcm_turn
  import idscp_lsu_pkg::*;
#(
    parameter int unsigned NumHarts = 4,
    // Derived, do not override
    parameter int unsigned HartW    = (NumHarts > 1) ? $clog2(NumHarts) : 1
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic [NumHarts-1:0] hart_cancel_i,
    // Cycle 0 request
    input  logic                req_want_i,     // the request would be presented to the TCM
    input  logic [   HartW-1:0] req_h_i,
    input  logic                req_itcm_i,     // its target is the ITCM (else the DTCM)
    input  logic                req_gnt_i,      // presented and granted
    input  logic                req_pass_ok_i,  // no refused request of the hart before it
    output logic                req_allow_o     // the request may be presented
);

  `include "idscp_assert.svh"

  localparam int unsigned NumTgt = 2;  // 0: ITCM, 1: DTCM
  localparam logic [TcmTurnCntW-1:0] IdleMax = TcmTurnCntW'(TcmTurnTimeout - 1);

  logic [NumTgt-1:0][NumHarts-1:0] wait_d;
  logic [NumTgt-1:0][NumHarts-1:0] wait_q;
  logic [NumTgt-1:0][NumHarts-1:0] allow_d;
  logic [NumTgt-1:0][NumHarts-1:0] allow_q;
  logic [NumTgt-1:0][   HartW-1:0] turn_d;
  logic [NumTgt-1:0][   HartW-1:0] turn_q;
  logic [NumTgt-1:0][TcmTurnCntW-1:0] idle_d;
  logic [NumTgt-1:0][TcmTurnCntW-1:0] idle_q;
  logic [NumTgt-1:0] sel;

  assign sel[0] = req_want_i && req_itcm_i;
  assign sel[1] = req_want_i && !req_itcm_i;
  assign req_allow_o = allow_q[req_itcm_i?0 : 1][req_h_i];

  for (genvar t = 0; t < NumTgt; t++) begin : gen_tgt
    logic turn_pres;  // the turn hart presents a request to this target
    logic time_out;

    assign turn_pres = sel[t] && (req_h_i == turn_q[t]) && allow_q[t][req_h_i];
    assign time_out  = (wait_q[t] != '0) && !turn_pres && (idle_q[t] == IdleMax);

    always_comb begin
      wait_d[t] = wait_q[t];
      if (sel[t] && !req_gnt_i) begin
        wait_d[t][req_h_i] = 1'b1;
      end
      if (sel[t] && req_gnt_i && req_pass_ok_i) begin
        wait_d[t][req_h_i] = 1'b0;
      end
      if (time_out) begin
        wait_d[t][turn_q[t]] = 1'b0;
      end
      wait_d[t] = wait_d[t] & ~hart_cancel_i;
    end

    // Round-robin: the turn stays while its hart waits, else it goes to the next waiting hart
    // after it (and stays where it is while no hart waits).
    // The candidate k places after the turn wraps past the last hart by one subtraction (no
    // modulo on the turn register); the nearest waiting candidate is written last and wins.
    always_comb begin
      int unsigned cand;
      turn_d[t] = turn_q[t];
      cand      = 0;
      if (!wait_d[t][turn_q[t]]) begin
        for (int unsigned k = NumHarts; k >= 1; k--) begin
          cand = 32'(turn_q[t]) + k;
          if (cand >= NumHarts) begin
            cand = cand - NumHarts;
          end
          if (wait_d[t][cand]) begin
            turn_d[t] = HartW'(cand);
          end
        end
      end
    end

    always_comb begin
      allow_d[t] = '1;
      if (wait_d[t] != '0) begin
        allow_d[t] = '0;
        allow_d[t][turn_d[t]] = 1'b1;
      end
    end

    always_comb begin
      idle_d[t] = '0;
      if ((wait_d[t] != '0) && (turn_d[t] == turn_q[t]) && !turn_pres && (idle_q[t] != IdleMax))
      begin
        idle_d[t] = idle_q[t] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q  <= '0;
      allow_q <= '1;
      turn_q  <= '0;
      idle_q  <= '0;
    end else begin
      wait_q  <= wait_d;
      allow_q <= allow_d;
      turn_q  <= turn_d;
      idle_q  <= idle_d;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
  for (genvar t = 0; t < NumTgt; t++) begin : gen_chk
    // With a waiting hart only the turn hart may present, and the turn hart waits.
    `IDSCP_ASSERT(TurnOnly, (wait_q[t] != '0) |-> (allow_q[t] == (NumHarts'(1) << turn_q[t])))
    `IDSCP_ASSERT(TurnWaits, (wait_q[t] != '0) |-> wait_q[t][turn_q[t]])
    `IDSCP_ASSERT(AllowAll, (wait_q[t] == '0) |-> (allow_q[t] == '1))
  end
  `IDSCP_ASSERT(GntAllowed, req_gnt_i |-> (req_want_i && req_allow_o))
  `IDSCP_ASSERT_KNOWN(AllowKnown, req_allow_o)

endmodule
