// Error management unit: candidate select and record-bank allocation.
//
// Two stages, one record per cycle. Select (cycle E + 1 of an event captured in E): among the
// held events, the highest severity wins (fatal, uncorrectable, correctable); among the holds of
// that severity a round-robin arbiter of its own picks one, so a source firing every cycle
// cannot starve another of the same severity (a held event waits at most NumErrIn - 1 grants of
// its severity). The winner leaves its hold (hold_free_o, one-hot) and is registered.
// Allocation (E + 2): the winner is written into the lowest free bank; else, if it is
// uncorrectable or fatal, over the lowest bank holding a lower severity; else it is lost and
// the lowest bank holding a record of the same source counts it in its overflow count
// (saturating). lost_o is high in the cycle a winner is lost or overwrites a record. A clear
// (clear_i) frees its bank at the end of the cycle; the allocation of that cycle still sees the
// bank valid, a record written into it in that cycle is kept, an overflow count update is
// dropped. The records are readable from E + 3; uncorr_o / fatal_o are registered from the
// banks' next state, so they change with the record. Handshakes: none.
module idscp_emu_alloc
  import idscp_pkg::*;
  import idscp_emu_pkg::*;
#(
    parameter int unsigned NumErrIn = 30,
    parameter int unsigned ErrBanks = 8
) (
    input  logic                                clk_i,
    // verilator lint_off SYNCASYNCNET
    input  logic                                rst_ni,        // also sampled by asserts
    // verilator lint_on SYNCASYNCNET
    // Holds
    input  logic     [NumErrIn-1:0]             hold_valid_i,
    input  emu_rec_t [NumErrIn-1:0]             hold_i,
    output logic     [NumErrIn-1:0]             hold_free_o,   // selected this cycle
    // Record banks
    input  logic     [ErrBanks-1:0]             clear_i,       // REC_CLEAR accepted
    output logic     [ErrBanks-1:0]             rec_valid_o,
    output emu_rec_t [ErrBanks-1:0]             rec_o,         // qualified by rec_valid_o
    output logic     [ErrBanks-1:0][CountW-1:0] rec_ovf_o,
    output logic                                lost_o,        // not logged, or overwrote
    output logic                                uncorr_o,      // an uncorrectable record
    output logic                                fatal_o        // a fatal record
);

  `include "idscp_assert.svh"

  `IDSCP_PARAM_CHECK(gen_num_err_in_check, (NumErrIn >= 1) && (NumErrIn <= MaxErrIn),
                     "idscp_emu_alloc: NumErrIn must be 1 to 48")
  `IDSCP_PARAM_CHECK(gen_banks_check, (ErrBanks >= 1) && (ErrBanks <= MaxBanks),
                     "idscp_emu_alloc: ErrBanks must be 1 to 8")

  // ------------------------------------------------------------------------------------------
  // Select: one round-robin arbiter per severity, the highest requesting severity wins.
  // ------------------------------------------------------------------------------------------
  logic [NumSev-1:0][NumErrIn-1:0] sev_req;
  logic [NumSev-1:0][NumErrIn-1:0] sev_gnt;
  logic [NumSev-1:0]               sev_any;
  logic [NumSev-1:0]               sev_win;  // one-hot: the severity served this cycle

  always_comb begin
    sev_req = '0;
    for (int unsigned i = 0; i < NumErrIn; i++) begin
      for (int unsigned s = 0; s < NumSev; s++) begin
        sev_req[s][i] = hold_valid_i[i] && (hold_i[i].sev == idscp_err_sev_e'(s));
      end
    end
  end

  localparam int unsigned IdxW = (NumErrIn > 1) ? $clog2(NumErrIn) : 1;

  logic [NumSev-1:0][IdxW-1:0] sev_gnt_idx;  // not used: the grants are one-hot

  for (genvar s = 0; s < NumSev; s++) begin : gen_sev_arb
    assign sev_any[s] = |sev_req[s];

    idscp_arb_rr #(
        .N(NumErrIn)
    ) u_arb (
        .clk_i,
        .rst_ni,
        .req_i    (sev_req[s]),
        .advance_i(sev_win[s]),
        .gnt_o    (sev_gnt[s]),
        .gnt_idx_o(sev_gnt_idx[s])
    );
  end

  assign sev_win[SevFatal] = sev_any[SevFatal];
  assign sev_win[SevUncorrectable] = sev_any[SevUncorrectable] && !sev_any[SevFatal];
  assign sev_win[SevCorrectable] = sev_any[SevCorrectable] && !sev_any[SevUncorrectable]
                                   && !sev_any[SevFatal];

  logic     [NumErrIn-1:0] grant;
  emu_rec_t                sel_rec;

  always_comb begin
    grant = '0;
    for (int unsigned s = 0; s < NumSev; s++) begin
      grant |= sev_gnt[s] & {NumErrIn{sev_win[s]}};
    end
  end

  // AND-OR multiplexer of the one-hot grant.
  always_comb begin
    sel_rec = '0;
    for (int unsigned i = 0; i < NumErrIn; i++) begin
      sel_rec |= hold_i[i] & {$bits(emu_rec_t) {grant[i]}};
    end
  end

  assign hold_free_o = grant;

  logic unused_gnt_idx;
  assign unused_gnt_idx = ^sev_gnt_idx;

  logic     win_valid_q;
  emu_rec_t win_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      win_valid_q <= 1'b0;
    end else begin
      win_valid_q <= |grant;
    end
  end

  always_ff @(posedge clk_i) begin
    if (|grant) begin
      win_q <= sel_rec;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Allocation: free, victim and same-source banks in parallel, lowest index first.
  // ------------------------------------------------------------------------------------------
  logic     [ErrBanks-1:0]             bank_valid_q;
  emu_rec_t [ErrBanks-1:0]             bank_q;
  logic     [ErrBanks-1:0][CountW-1:0] bank_ovf_q;

  logic     [ErrBanks-1:0]             bank_free;
  logic     [ErrBanks-1:0]             bank_lower;  // holds a lower severity than the winner
  logic     [ErrBanks-1:0]             bank_same;  // holds a record of the winner's source
  logic     [ErrBanks-1:0]             free_sel;
  logic     [ErrBanks-1:0]             lower_sel;
  logic     [ErrBanks-1:0]             same_sel;
  logic     [ErrBanks-1:0]             bank_write;
  logic     [ErrBanks-1:0]             ovf_inc;
  logic                                alloc_overwrite;
  logic                                alloc_drop;

  for (genvar b = 0; b < ErrBanks; b++) begin : gen_bank_cmp
    assign bank_free[b]  = !bank_valid_q[b];
    assign bank_lower[b] = bank_valid_q[b] && (bank_q[b].sev < win_q.sev);
    assign bank_same[b]  = bank_valid_q[b] && (bank_q[b].src == win_q.src);
  end

  // Lowest set bit of each vector.
  function automatic logic [ErrBanks-1:0] lowest(logic [ErrBanks-1:0] vec);
    logic [ErrBanks-1:0] sel;
    logic                seen;
    sel  = '0;
    seen = 1'b0;
    for (int unsigned b = 0; b < ErrBanks; b++) begin
      sel[b] = vec[b] && !seen;
      seen   = seen || vec[b];
    end
    return sel;
  endfunction

  assign free_sel  = lowest(bank_free);
  assign lower_sel = lowest(bank_lower);
  assign same_sel  = lowest(bank_same);

  always_comb begin
    bank_write      = '0;
    ovf_inc         = '0;
    alloc_overwrite = 1'b0;
    alloc_drop      = 1'b0;
    if (win_valid_q) begin
      if (|bank_free) begin
        bank_write = free_sel;
      end else if (|bank_lower) begin
        bank_write      = lower_sel;
        alloc_overwrite = 1'b1;
      end else begin
        ovf_inc    = same_sel & ~clear_i;
        alloc_drop = 1'b1;
      end
    end
  end

  assign lost_o = alloc_overwrite || alloc_drop;

  // ------------------------------------------------------------------------------------------
  // Banks
  // ------------------------------------------------------------------------------------------
  logic     [ErrBanks-1:0] bank_valid_d;
  emu_rec_t [ErrBanks-1:0] bank_sev_src_d;  // only the severity field is used
  logic     [ErrBanks-1:0] bank_uncorr_d;
  logic     [ErrBanks-1:0] bank_fatal_d;

  for (genvar b = 0; b < ErrBanks; b++) begin : gen_bank
    logic [CountW-1:0] ovf_next;

    assign bank_valid_d[b] = bank_write[b] || (bank_valid_q[b] && !clear_i[b]);
    assign bank_sev_src_d[b] = bank_write[b] ? win_q : bank_q[b];
    assign bank_uncorr_d[b] = bank_valid_d[b] && (bank_sev_src_d[b].sev == SevUncorrectable);
    assign bank_fatal_d[b] = bank_valid_d[b] && (bank_sev_src_d[b].sev == SevFatal);
    assign ovf_next = (bank_ovf_q[b] == CountMax) ? CountMax : bank_ovf_q[b] + 1'b1;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        bank_valid_q[b] <= 1'b0;
        bank_ovf_q[b]   <= '0;
      end else begin
        bank_valid_q[b] <= bank_valid_d[b];
        if (bank_write[b] || clear_i[b]) begin
          bank_ovf_q[b] <= '0;
        end else if (ovf_inc[b]) begin
          bank_ovf_q[b] <= ovf_next;
        end
      end
    end

    // Record data: loaded on allocation, qualified by the valid bit.
    always_ff @(posedge clk_i) begin
      if (bank_write[b]) begin
        bank_q[b] <= win_q;
      end
    end

    `IDSCP_ASSERT(BankWriteRule, bank_write[b] |-> !bank_valid_q[b] || (bank_q[b].sev < win_q.sev))
    `IDSCP_ASSERT(OvfOnlyWhenFull, ovf_inc[b] |-> (bank_write == '0) && (&bank_valid_q))
    `IDSCP_ASSERT(
        OvfNoWrap,
        (bank_ovf_q[b] == CountMax) && !bank_write[b] && !clear_i[b] |=> bank_ovf_q[b] == CountMax)
    `IDSCP_ASSERT_KNOWN_IF(RecKnown, bank_q[b], bank_valid_q[b])
  end

  logic uncorr_q;
  logic fatal_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      uncorr_q <= 1'b0;
      fatal_q  <= 1'b0;
    end else begin
      uncorr_q <= |bank_uncorr_d;
      fatal_q  <= |bank_fatal_d;
    end
  end

  assign rec_valid_o = bank_valid_q;
  assign rec_o       = bank_q;
  assign rec_ovf_o   = bank_ovf_q;
  assign uncorr_o    = uncorr_q;
  assign fatal_o     = fatal_q;

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
  logic [ErrBanks-1:0] bank_uncorr_q;
  logic [ErrBanks-1:0] bank_fatal_q;

  for (genvar b = 0; b < ErrBanks; b++) begin : gen_bank_sev
    assign bank_uncorr_q[b] = bank_valid_q[b] && (bank_q[b].sev == SevUncorrectable);
    assign bank_fatal_q[b]  = bank_valid_q[b] && (bank_q[b].sev == SevFatal);
  end

  `IDSCP_ASSERT(OneBankWrite, $onehot0(bank_write))
  `IDSCP_ASSERT(SevWinOneHot, $onehot0(sev_win))
  `IDSCP_ASSERT(GrantOneHot, $onehot0(grant))
  `IDSCP_ASSERT(GrantIfHeld, (|hold_valid_i) |-> (|grant))
  `IDSCP_ASSERT(GrantOnlyHeld, (grant & ~hold_valid_i) == '0)
  `IDSCP_ASSERT(WinnerUsed, win_valid_q |-> (|bank_write) || lost_o)
  `IDSCP_ASSERT(UncorrConsistent, uncorr_o == (|bank_uncorr_q))
  `IDSCP_ASSERT(FatalConsistent, fatal_o == (|bank_fatal_q))
  // An uncorrectable or fatal event is dropped only when every bank holds that or a higher
  // severity, so the SoC outputs are already high.
  logic drop_sev_held;  // the SoC output of the dropped winner's severity is high

  assign drop_sev_held = (win_q.sev == SevFatal) ? fatal_o : (uncorr_o || fatal_o);

  `IDSCP_ASSERT(DropOnlyUnderEqual, alloc_drop && (win_q.sev != SevCorrectable) |-> drop_sev_held)
  `IDSCP_ASSERT_KNOWN(HoldFreeKnown, hold_free_o)
  `IDSCP_ASSERT_KNOWN(RecValidKnown, rec_valid_o)
  `IDSCP_ASSERT_KNOWN(LostKnown, lost_o)
  `IDSCP_ASSERT_KNOWN(SocKnown, {uncorr_o, fatal_o})
  `IDSCP_ASSERT_KNOWN_IF(WinKnown, win_q, win_valid_q)

`ifndef SYNTHESIS
  // Fairness bound: count, per hold, the cycles in which its severity was served by another
  // input. The round robin visits the inputs in index order from its last grant, so a held
  // event is passed over at most NumErrIn - 1 times.
  logic [NumErrIn-1:0][7:0] passed_q;

  for (genvar i = 0; i < NumErrIn; i++) begin : gen_fair
    logic served;  // the hold's severity won this cycle

    always_comb begin
      served = 1'b0;
      for (int unsigned s = 0; s < NumSev; s++) begin
        served |= sev_win[s] && (hold_i[i].sev == idscp_err_sev_e'(s));
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        passed_q[i] <= '0;
      end else if (!hold_valid_i[i] || grant[i]) begin
        passed_q[i] <= '0;
      end else if (served && (passed_q[i] != '1)) begin
        passed_q[i] <= passed_q[i] + 1'b1;
      end
    end

    `IDSCP_ASSERT_EXPR(FairBound, 32'(passed_q[i]) < NumErrIn)
  end
`endif

endmodule
