// Round-robin arbiter.
//
// gnt_o is one-hot among the requesting inputs (zero when none requests) and combinational from
// req_i and the priority mask. The mask holds the indices above the last advanced grant: a
// request in the mask wins first (lowest index), otherwise the lowest requesting index wins.
// When advance_i is high with a grant, the mask moves past the granted requester on the edge,
// so the granted requester has the lowest priority in the next round. Without advance_i the
// grant is stable while the requests are stable. gnt_idx_o is the index of the grant (zero
// when none). Two priority encoders deep: about 2 log2(N) gate levels.
module idscp_arb_rr #(
    parameter int unsigned N    = 2,
    // Derived, do not override
    parameter int unsigned IdxW = (N > 1) ? $clog2(N) : 1
) (
    input  logic            clk_i,
    // verilator lint_off SYNCASYNCNET
    input  logic            rst_ni,     // also sampled by the assertions' disable iff
    // verilator lint_on SYNCASYNCNET
    input  logic [   N-1:0] req_i,      // requests
    input  logic            advance_i,  // the grant was used: move the priority past it
    output logic [   N-1:0] gnt_o,      // one-hot grant
    output logic [IdxW-1:0] gnt_idx_o   // index of the grant
);

  `include "idscp_assert.svh"

  `IDSCP_PARAM_CHECK(gen_n_check, N >= 1, "idscp_arb_rr: N must be at least 1")
  `IDSCP_PARAM_CHECK(gen_idxw_check, IdxW == ((N > 1) ? $clog2(N) : 1),
                     "idscp_arb_rr: IdxW is derived and must not be overridden")

  logic [N-1:0]    mask_q;
  logic [N-1:0]    mask_d;
  logic [N-1:0]    req_masked;
  logic [N-1:0]    gnt_masked;
  logic [N-1:0]    gnt_unmasked;
  logic [IdxW-1:0] idx;

  assign req_masked = req_i & mask_q;

  // Lowest-index request inside the mask, and lowest-index request overall.
  always_comb begin
    gnt_masked   = '0;
    gnt_unmasked = '0;
    for (int i = N - 1; i >= 0; i--) begin
      if (req_masked[i]) begin
        gnt_masked = '0;
        gnt_masked[i] = 1'b1;
      end
      if (req_i[i]) begin
        gnt_unmasked = '0;
        gnt_unmasked[i] = 1'b1;
      end
    end
  end

  assign gnt_o = (|req_masked) ? gnt_masked : gnt_unmasked;

  // Index of the one-hot grant.
  always_comb begin
    idx = '0;
    for (int unsigned i = 0; i < N; i++) begin
      if (gnt_o[i]) begin
        idx = idx | IdxW'(i);
      end
    end
  end

  assign gnt_idx_o = idx;

  // New mask: every index above the grant.
  always_comb begin
    mask_d = mask_q;
    if (advance_i && (|req_i)) begin
      for (int unsigned i = 0; i < N; i++) begin
        mask_d[i] = (IdxW'(i) > idx);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '0;
    end else begin
      mask_q <= mask_d;
    end
  end

  `IDSCP_ASSERT(GntOneHot, $onehot0(gnt_o))
  `IDSCP_ASSERT(GntOnlyIfReq, (gnt_o & ~req_i) == '0)
  `IDSCP_ASSERT(GntIfReq, (|req_i) |-> (|gnt_o))
  `IDSCP_ASSERT_KNOWN(ReqKnown, req_i)
  `IDSCP_ASSERT_KNOWN(AdvanceKnown, advance_i)
  `IDSCP_ASSERT_KNOWN(GntKnown, gnt_o)
  `IDSCP_ASSERT_KNOWN(GntIdxKnown, gnt_idx_o)

endmodule
