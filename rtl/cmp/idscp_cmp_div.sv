// Compute pipeline iterative divider (DIV, DIVU, REM, REMU), shared by the harts.
//
// Radix-2 restoring division of the operand magnitudes: start_i (the division is in EX) loads
// |a| and |b| and the sign corrections; 32 iteration cycles each produce one quotient bit with
// one 33-bit subtract (about 1.2 ns at the slow corner); one cycle applies the signs; then
// done_o holds the result until ack_i. Division by zero gives all ones and the dividend, and
// the signed overflow case gives the dividend and zero, as the ISA specifies, without special
// paths other than keeping the quotient sign positive for a zero divisor. Latency from start_i
// to done_o: 34 cycles. kill_i (the division was flushed) returns to idle at once.
//
// hold_o asks the issue stage to leave one slot empty exactly IssueToWb cycles before done_o,
// so that the empty slot reaches WB together with the result; if the result is not taken in
// its first done cycle, hold_o stays high until it is.
module idscp_cmp_div
  import idscp_cmp_pipe_pkg::*;
#(
    parameter int unsigned IssueToWb = 4  // cycles from issue select to WB
) (
    input  logic           clk_i,
    input  logic           rst_ni,
    // Start (EX stage)
    input  logic           start_i,
    input  div_op_e        op_i,
    input  logic    [31:0] a_i,       // dividend
    input  logic    [31:0] b_i,       // divisor
    // Kill (the owning division was flushed) and completion
    input  logic           kill_i,
    output logic           busy_o,    // not idle
    output logic           done_o,    // result_o valid
    output logic    [31:0] result_o,
    input  logic           ack_i,     // result written back
    output logic           hold_o     // reserve a writeback slot
);

  `include "idscp_assert.svh"

  localparam int unsigned IterCycles = 32;
  localparam int unsigned CntW = $clog2(IterCycles);
  localparam int unsigned HoldCnt = IterCycles + 1 - IssueToWb;

  `IDSCP_PARAM_CHECK(gen_hold_check, (IssueToWb >= 2) && (IssueToWb <= IterCycles),
                     "idscp_cmp_div: IssueToWb out of range")

  typedef enum logic [1:0] {
    DivIdle = 2'd0,
    DivIter = 2'd1,
    DivSign = 2'd2,
    DivDone = 2'd3
  } div_state_e;

  div_state_e            state_q;
  div_state_e            state_d;
  logic       [CntW-1:0] cnt_q;
  logic       [CntW-1:0] cnt_d;
  logic                  done_late_q;
  logic                  done_late_d;

  // Datapath registers (no reset, loaded under the state machine's control).
  logic       [    31:0] rem_q;  // partial remainder (always below the divisor)
  logic       [    31:0] quo_q;  // dividend bits still to shift in, then the quotient
  logic       [    31:0] divisor_q;
  logic                  quo_neg_q;  // negate the quotient
  logic                  rem_neg_q;  // negate the remainder
  logic                  want_rem_q;  // REM / REMU

  logic                  op_signed;
  logic                  a_neg;
  logic                  b_neg;
  logic       [    31:0] a_abs;
  logic       [    31:0] b_abs;
  logic       [    32:0] rem_shift;
  logic       [    32:0] trial;
  logic                  fits;

  assign op_signed = (op_i == DivDiv) || (op_i == DivRem);
  assign a_neg     = op_signed && a_i[31];
  assign b_neg     = op_signed && b_i[31];
  assign a_abs     = a_neg ? (32'd0 - a_i) : a_i;
  assign b_abs     = b_neg ? (32'd0 - b_i) : b_i;

  // One restoring step: shift the next dividend bit in and subtract the divisor if it fits.
  assign rem_shift = {rem_q, quo_q[31]};
  assign trial     = rem_shift - {1'b0, divisor_q};
  assign fits      = !trial[32];

  // State machine.
  always_comb begin
    state_d     = state_q;
    cnt_d       = cnt_q;
    done_late_d = done_late_q;
    unique case (state_q)
      // Waiting for a division in EX.
      DivIdle: begin
        cnt_d       = '0;
        done_late_d = 1'b0;
        if (start_i) begin
          state_d = DivIter;
        end
      end
      // One quotient bit per cycle.
      DivIter: begin
        cnt_d = cnt_q + 1'b1;
        if (cnt_q == CntW'(IterCycles - 1)) begin
          state_d = DivSign;
        end
      end
      // Apply the signs.
      DivSign: begin
        state_d = DivDone;
      end
      // Result held until written back.
      DivDone: begin
        if (ack_i) begin
          state_d = DivIdle;
        end else begin
          done_late_d = 1'b1;
        end
      end
      default: begin
        state_d = DivIdle;
      end
    endcase
    if (kill_i) begin
      state_d     = DivIdle;
      done_late_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= DivIdle;
      cnt_q       <= '0;
      done_late_q <= 1'b0;
    end else begin
      state_q     <= state_d;
      cnt_q       <= cnt_d;
      done_late_q <= done_late_d;
    end
  end

  // Datapath.
  always_ff @(posedge clk_i) begin
    if ((state_q == DivIdle) && start_i) begin
      rem_q      <= '0;
      quo_q      <= a_abs;
      divisor_q  <= b_abs;
      quo_neg_q  <= (a_neg != b_neg) && (b_i != '0);
      rem_neg_q  <= a_neg;
      want_rem_q <= (op_i == DivRem) || (op_i == DivRemu);
    end else if (state_q == DivIter) begin
      rem_q <= fits ? trial[31:0] : rem_shift[31:0];
      quo_q <= {quo_q[30:0], fits};
    end else if (state_q == DivSign) begin
      if (want_rem_q) begin
        quo_q <= rem_neg_q ? (32'd0 - rem_q) : rem_q;
      end else begin
        quo_q <= quo_neg_q ? (32'd0 - quo_q) : quo_q;
      end
    end
  end

  assign busy_o   = (state_q != DivIdle);
  assign done_o   = (state_q == DivDone);
  assign result_o = quo_q;
  assign hold_o   = ((state_q == DivIter) && (cnt_q == CntW'(HoldCnt))) || done_late_q;

  `IDSCP_ASSERT(StartOnlyIdle, start_i |-> (state_q == DivIdle) || kill_i)
  `IDSCP_ASSERT(AckOnlyDone, ack_i |-> done_o)
  `IDSCP_ASSERT_KNOWN(BusyKnown, busy_o)
  `IDSCP_ASSERT_KNOWN(DoneKnown, done_o)
  `IDSCP_ASSERT_KNOWN(HoldKnown, hold_o)
  `IDSCP_ASSERT_KNOWN_IF(ResultKnown, result_o, done_o)

endmodule
