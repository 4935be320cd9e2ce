// Compute pipeline register parity error event.
//
// When WB stops a hart for a register parity error (stop_i), err_o carries ErrSrcRegfile,
// SevUncorrectable, the instruction's pc, syndrome {0, hart, register} and requester
// {SrcHart, hart} one cycle later, from a register. When a second, different source of that
// instruction failed as well (two_i), the first event names the first failing source and a
// second event naming the other (reg2_i) is held per hart (the hart is stopped, so it has one
// at most) and sent in a later cycle without a new event from WB, the lowest hart first.
// Scrubber events (scrub_req_i[h], the register in scrub_reg_i[h], held until scrub_gnt_o[h])
// take the cycles that neither WB nor a held second event uses, one hart at a time in round
// robin: ErrSrcRegfile, SevUncorrectable, address zero (no instruction), the same syndrome,
// requester {SrcScrub, hart}, one cycle after the grant. So no event is ever dropped: a WB
// event always has the output, and a scrubber's request waits.
module idscp_cmp_perr_event
  import idscp_pkg::*;
  import idscp_cmp_pipe_pkg::*;
#(
    parameter int unsigned NumHarts = 4
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    // WB stop
    input  logic                                          stop_i,
    input  logic             [ HartIdW-1:0]               hart_i,
    input  logic             [        31:0]               pc_i,
    input  logic             [RegAddrW-1:0]               reg_i,
    input  logic                                          two_i,
    input  logic             [RegAddrW-1:0]               reg2_i,
    // Scrubbers of the register files
    input  logic             [NumHarts-1:0]               scrub_req_i,
    input  logic             [NumHarts-1:0][RegAddrW-1:0] scrub_reg_i,
    output logic             [NumHarts-1:0]               scrub_gnt_o,
    // Event to the error management unit
    output idscp_err_event_t                              err_o
);

  `include "idscp_assert.svh"

  localparam int unsigned ArbIdxW = (NumHarts > 1) ? $clog2(NumHarts) : 1;

  idscp_err_event_t                              err_d;
  idscp_err_event_t                              err_q;
  logic             [NumHarts-1:0]               pend_q;
  logic             [NumHarts-1:0]               pend_d;
  logic             [NumHarts-1:0][RegAddrW-1:0] reg_q;
  logic             [NumHarts-1:0][        31:0] pc_q;
  logic             [NumHarts-1:0]               pend_set;
  logic                                          scrub_free;  // no WB or held second event
  logic             [NumHarts-1:0]               scrub_arb_gnt;
  logic             [ ArbIdxW-1:0]               scrub_arb_idx;
  logic             [ HartIdW-1:0]               scrub_hart;
  logic             [RegAddrW-1:0]               scrub_reg;

  for (genvar h = 0; h < NumHarts; h++) begin : gen_set
    assign pend_set[h] = stop_i && two_i && (hart_i == HartIdW'(h));
  end

  // Scrubber requests: round robin over the harts, served only in a free cycle.
  assign scrub_free = !stop_i && (pend_q == '0);

  idscp_arb_rr #(
      .N(NumHarts)
  ) u_scrub_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (scrub_req_i),
      .advance_i(scrub_free),
      .gnt_o    (scrub_arb_gnt),
      .gnt_idx_o(scrub_arb_idx)
  );

  assign scrub_gnt_o = scrub_free ? scrub_arb_gnt : '0;
  assign scrub_hart  = HartIdW'(scrub_arb_idx);

  always_comb begin
    scrub_reg = scrub_reg_i[0];
    for (int unsigned h = 0; h < NumHarts; h++) begin
      if (scrub_arb_gnt[h]) begin
        scrub_reg = scrub_reg_i[h];
      end
    end
  end

  always_comb begin
    err_d                = ErrEventNone;
    pend_d               = pend_q;
    err_d.src            = ErrSrcRegfile;
    err_d.sev            = SevUncorrectable;
    err_d.requester.kind = SrcHart;
    if (stop_i) begin
      err_d.valid          = 1'b1;
      err_d.addr           = PhysAddrW'(pc_i);
      err_d.syndrome       = {1'b0, hart_i, reg_i};
      err_d.requester.hart = hart_i;
    end else begin
      for (int h = NumHarts - 1; h >= 0; h--) begin
        if (pend_q[h]) begin
          err_d.valid          = 1'b1;
          err_d.addr           = PhysAddrW'(pc_q[h]);
          err_d.syndrome       = {1'b0, HartIdW'(h), reg_q[h]};
          err_d.requester.hart = HartIdW'(h);
        end
      end
      for (int unsigned h = 0; h < NumHarts; h++) begin
        if (pend_q[h] && (err_d.requester.hart == HartIdW'(h))) begin
          pend_d[h] = 1'b0;
        end
      end
    end
    if (scrub_gnt_o != '0) begin
      err_d.valid          = 1'b1;
      err_d.addr           = '0;
      err_d.syndrome       = {1'b0, scrub_hart, scrub_reg};
      err_d.requester.kind = SrcScrub;
      err_d.requester.hart = scrub_hart;
    end
    pend_d = pend_d | pend_set;
    if (!err_d.valid) begin
      err_d = ErrEventNone;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q  <= ErrEventNone;
      pend_q <= '0;
    end else begin
      err_q  <= err_d;
      pend_q <= pend_d;
    end
  end

  for (genvar h = 0; h < NumHarts; h++) begin : gen_data
    always_ff @(posedge clk_i) begin
      if (pend_set[h]) begin
        reg_q[h] <= reg2_i;
        pc_q[h]  <= pc_i;
      end
    end
  end

  assign err_o = err_q;

  // Hand-over: a WB event always gets the output in the next cycle; a scrubber is granted only
  // in a free cycle, one at a time, only while it requests, and its event follows; a request
  // stays, unchanged, until its grant.
  `IDSCP_ASSERT(WbEventFirst, stop_i |=> err_o.valid && (err_o.requester.kind == SrcHart))
  `IDSCP_ASSERT(ScrubGntFree, (scrub_gnt_o != '0) |-> scrub_free)
  `IDSCP_ASSERT(ScrubGntOneHot, $onehot0(scrub_gnt_o))
  `IDSCP_ASSERT(ScrubGntReq, (scrub_gnt_o & ~scrub_req_i) == '0)
  `IDSCP_ASSERT(ScrubEvent,
                (scrub_gnt_o != '0) |=> err_o.valid && (err_o.requester.kind == SrcScrub))
  `IDSCP_ASSERT(ScrubFreeServed, scrub_free && (scrub_req_i != '0) |-> (scrub_gnt_o != '0))
  for (genvar h = 0; h < NumHarts; h++) begin : gen_scrub_check
    `IDSCP_ASSERT(ScrubReqHeld,
                  scrub_req_i[h] && !scrub_gnt_o[h] |=> scrub_req_i[h] && $stable(scrub_reg_i[h]))
  end
  `IDSCP_ASSERT_KNOWN(ErrKnown, err_o)
  `IDSCP_ASSERT_KNOWN(PendKnown, pend_q)
  `IDSCP_ASSERT_KNOWN(ScrubReqKnown, scrub_req_i)

endmodule
