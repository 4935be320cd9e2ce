// Error management unit: input holds and correctable-error counters.
//
// One holding register per event input. An event arriving in cycle E is loaded at the end of E
// if the hold is empty or its event is taken by the allocation in E (hold_free_i); otherwise it
// is lost and lost_o is high in E + 1. arrived_o[s] is high in E + 1 for every event of
// severity s that arrived in E, logged or not. Counting is two stages: in E the correctable
// events of each group are counted (an adder tree over the inputs) into a registered
// increment; in E + 1 the counter register adds it, saturating at 0xFFFF. count_o is the
// counter plus the pending increment, so the count includes the event from E + 1. thr_hit_o is
// high in E + 1 when a count steps from below its non-zero threshold to at or above it. A count
// write (cnt_wr_i, value in cnt_wdata_i, computed from count_o) sets the count at the end of
// its cycle and discards the events of that cycle; a threshold write takes effect at the end
// of its cycle. Handshakes: none; every input is a single-cycle strobe. count_o and thr_hit_o
// are one adder behind flops; the other outputs come from flops.
module idscp_emu_capture
  import idscp_pkg::*;
  import idscp_emu_pkg::*;
#(
    parameter int unsigned NumErrIn = 30
) (
    input  logic                                         clk_i,
    // verilator lint_off SYNCASYNCNET
    input  logic                                         rst_ni,        // also sampled by asserts
    // verilator lint_on SYNCASYNCNET
    // Event inputs and holds
    input  idscp_err_event_t [ NumErrIn-1:0]             err_i,
    input  logic             [ NumErrIn-1:0]             hold_free_i,   // hold's event allocated
    output logic             [ NumErrIn-1:0]             hold_valid_o,
    output emu_rec_t         [ NumErrIn-1:0]             hold_o,
    output logic             [   NumSev-1:0]             arrived_o,     // per severity, E + 1
    output logic                                         lost_o,        // a hold was occupied
    // Counters and thresholds
    input  logic             [NumGroups-1:0]             cnt_wr_i,
    input  logic             [NumGroups-1:0]             thr_wr_i,
    input  logic             [   CountW-1:0]             cnt_wdata_i,
    input  logic             [   CountW-1:0]             thr_wdata_i,
    output logic             [NumGroups-1:0][CountW-1:0] count_o,
    output logic             [NumGroups-1:0][CountW-1:0] thresh_o,
    output logic                                         thr_hit_o
);

  `include "idscp_assert.svh"

  `IDSCP_PARAM_CHECK(gen_num_err_in_check, (NumErrIn >= 1) && (NumErrIn <= MaxErrIn),
                     "idscp_emu_capture: NumErrIn must be 1 to 48")

  // ------------------------------------------------------------------------------------------
  // Holds
  // ------------------------------------------------------------------------------------------
  logic     [NumErrIn-1:0] hold_valid_q;
  logic     [NumErrIn-1:0] hold_valid_d;
  logic     [NumErrIn-1:0] hold_load;
  logic     [NumErrIn-1:0] in_lost;
  emu_rec_t [NumErrIn-1:0] hold_q;

  for (genvar i = 0; i < NumErrIn; i++) begin : gen_hold
    emu_rec_t in_rec;

    assign in_rec.src       = err_i[i].src;
    assign in_rec.sev       = sev_of(err_i[i].sev);
    assign in_rec.addr      = err_i[i].addr;
    assign in_rec.syndrome  = err_i[i].syndrome;
    assign in_rec.requester = err_i[i].requester;
    assign hold_load[i]     = err_i[i].valid && (!hold_valid_q[i] || hold_free_i[i]);
    assign in_lost[i]       = err_i[i].valid && hold_valid_q[i] && !hold_free_i[i];
    assign hold_valid_d[i]  = hold_load[i] || (hold_valid_q[i] && !hold_free_i[i]);

    always_ff @(posedge clk_i) begin
      if (hold_load[i]) begin
        hold_q[i] <= in_rec;
      end
    end
  end

  // Arrivals per severity, for the interrupt causes.
  logic [NumSev-1:0] arrived_d;

  always_comb begin
    arrived_d = '0;
    for (int unsigned i = 0; i < NumErrIn; i++) begin
      for (int unsigned s = 0; s < NumSev; s++) begin
        if (err_i[i].valid && (sev_of(err_i[i].sev) == idscp_err_sev_e'(s))) begin
          arrived_d[s] = 1'b1;
        end
      end
    end
  end

  logic [NumSev-1:0] arrived_q;
  logic              lost_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_valid_q <= '0;
      arrived_q    <= '0;
      lost_q       <= 1'b0;
    end else begin
      hold_valid_q <= hold_valid_d;
      arrived_q    <= arrived_d;
      lost_q       <= |in_lost;
    end
  end

  assign hold_valid_o = hold_valid_q;
  assign hold_o       = hold_q;
  assign arrived_o    = arrived_q;
  assign lost_o       = lost_q;

  // ------------------------------------------------------------------------------------------
  // Counting, first stage: per group, the number of correctable events of this cycle. A
  // balanced adder tree over the inputs (leaves padded to a power of two), log2 levels deep.
  // ------------------------------------------------------------------------------------------
  localparam int unsigned Leaves = 1 << $clog2(NumErrIn);

  logic       [NumErrIn-1:0] in_corr;  // a correctable event on the input
  emu_group_e [NumErrIn-1:0] in_group;

  for (genvar i = 0; i < NumErrIn; i++) begin : gen_in_group
    assign in_corr[i]  = err_i[i].valid && (err_i[i].sev == SevCorrectable);
    assign in_group[i] = group_of(err_i[i].src);
  end

  logic [NumGroups-1:0][IncW-1:0] inc_d;
  logic [NumGroups-1:0][IncW-1:0] inc_q;

  for (genvar k = 0; k < NumGroups; k++) begin : gen_group_sum
    logic [2*Leaves-1:1][IncW-1:0] node;

    for (genvar n = 0; n < Leaves; n++) begin : gen_leaf
      if (n < NumErrIn) begin : gen_in
        assign node[Leaves+n] = IncW'(in_corr[n] && (in_group[n] == emu_group_e'(k)));
      end else begin : gen_pad
        assign node[Leaves+n] = '0;
      end
    end

    for (genvar n = 1; n < Leaves; n++) begin : gen_sum
      assign node[n] = node[2*n] + node[2*n+1];
    end

    assign inc_d[k] = node[1];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inc_q <= '0;
    end else begin
      for (int unsigned k = 0; k < NumGroups; k++) begin
        // A count write wins over the events of its own cycle.
        inc_q[k] <= cnt_wr_i[k] ? '0 : inc_d[k];
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Counting, second stage: saturating add and threshold step.
  // ------------------------------------------------------------------------------------------
  logic [NumGroups-1:0][CountW-1:0] count_q;
  logic [NumGroups-1:0][CountW-1:0] count_d;
  logic [NumGroups-1:0][CountW-1:0] count_add;  // the count including the pending increment
  logic [NumGroups-1:0][CountW-1:0] thresh_q;
  logic [NumGroups-1:0]             hit;

  for (genvar k = 0; k < NumGroups; k++) begin : gen_counter
    logic [CountW:0] sum;

    assign sum = {1'b0, count_q[k]} + (CountW + 1)'(inc_q[k]);
    assign count_add[k] = sum[CountW] ? CountMax : sum[CountW-1:0];
    assign count_d[k] = cnt_wr_i[k] ? cnt_wdata_i : count_add[k];
    assign hit[k] = (thresh_q[k] != '0) && (count_q[k] < thresh_q[k])
                    && (count_add[k] >= thresh_q[k]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q[k]  <= '0;
        thresh_q[k] <= '0;
      end else begin
        count_q[k] <= count_d[k];
        if (thr_wr_i[k]) begin
          thresh_q[k] <= thr_wdata_i;
        end
      end
    end

    // A counter never wraps: at the maximum it stays there until written.
    `IDSCP_ASSERT(CountNoWrap, (count_q[k] == CountMax) && !cnt_wr_i[k] |=> count_q[k] == CountMax)
  end

  assign count_o   = count_add;
  assign thresh_o  = thresh_q;
  assign thr_hit_o = |hit;

  `IDSCP_ASSERT_KNOWN(HoldValidKnown, hold_valid_o)
  `IDSCP_ASSERT_KNOWN(ArrivedKnown, arrived_o)
  `IDSCP_ASSERT_KNOWN(LostKnown, lost_o)
  `IDSCP_ASSERT_KNOWN(CountKnown, count_o)
  `IDSCP_ASSERT_KNOWN(ThreshKnown, thresh_o)
  `IDSCP_ASSERT_KNOWN(ThrHitKnown, thr_hit_o)
  `IDSCP_ASSERT_KNOWN(CntWrKnown, {cnt_wr_i, thr_wr_i})
  `IDSCP_ASSERT_KNOWN(HoldFreeKnown, hold_free_i)
  `IDSCP_ASSERT(HoldFreeOneHot, $onehot0(hold_free_i))
  `IDSCP_ASSERT(HoldFreeOnlyHeld, (hold_free_i & ~hold_valid_q) == '0)
  for (genvar i = 0; i < NumErrIn; i++) begin : gen_in_assert
    `IDSCP_ASSERT_KNOWN(ErrValidKnown, err_i[i].valid)
    `IDSCP_ASSERT_KNOWN_IF(ErrKnown, err_i[i], err_i[i].valid)
    `IDSCP_ASSERT_KNOWN_IF(HoldKnown, hold_q[i], hold_valid_q[i])
  end

endmodule
