// Compute pipeline register parity error event.
//
// When WB stops a hart for a register parity error (stop_i), err_o carries ErrSrcRegfile,
// SevUncorrectable, the instruction's pc, syndrome {0, hart, register} and requester
// {SrcHart, hart} one cycle later, from a register. When a second, different source of that
// instruction failed as well (two_i), the first event names the first failing source and a
// second event naming the other (reg2_i) is held per hart (the hart is stopped, so it has one
// at most) and sent in a later cycle without a new event from WB, the lowest hart first.
module idscp_cmp_perr_event
  import idscp_pkg::*;
  import idscp_cmp_pipe_pkg::*;
#(
    parameter int unsigned NumHarts = 4
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    // WB stop
    input  logic                            stop_i,
    input  logic             [ HartIdW-1:0] hart_i,
    input  logic             [        31:0] pc_i,
    input  logic             [RegAddrW-1:0] reg_i,
    input  logic                            two_i,
    input  logic             [RegAddrW-1:0] reg2_i,
    // Event to the error management unit
    output idscp_err_event_t                err_o
);

  `include "idscp_assert.svh"

  idscp_err_event_t                              err_d;
  idscp_err_event_t                              err_q;
  logic             [NumHarts-1:0]               pend_q;
  logic             [NumHarts-1:0]               pend_d;
  logic             [NumHarts-1:0][RegAddrW-1:0] reg_q;
  logic             [NumHarts-1:0][        31:0] pc_q;
  logic             [NumHarts-1:0]               pend_set;

  for (genvar h = 0; h < NumHarts; h++) begin : gen_set
    assign pend_set[h] = stop_i && two_i && (hart_i == HartIdW'(h));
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

  `IDSCP_ASSERT_KNOWN(ErrKnown, err_o)
  `IDSCP_ASSERT_KNOWN(PendKnown, pend_q)

endmodule
