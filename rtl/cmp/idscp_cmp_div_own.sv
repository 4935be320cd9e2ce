// Compute pipeline divider ownership: the shared divider (idscp_cmp_div) and the hart that owns
// it.
//
// A division claims the divider when it issues (claim_i, its issue not killed); the owner is
// held until the result is written or the division is killed. The division starts when it is
// in EX (not killed, no exception, no parity error), passes WB as a commit without a register
// write (its pc, instruction and destination are kept here), and its result is written in a
// cycle when WB holds no instruction (div_wb_o), the slot the divider reserves through
// hold_o. A kill of any stage that holds the division (only one is in flight), a WB that does
// not commit it, or a reset of the owning hart kills it and frees the divider at once.
module idscp_cmp_div_own
  import idscp_pkg::*;
  import idscp_cmp_pipe_pkg::*;
#(
    parameter int unsigned NumHarts  = 4,
    parameter int unsigned IssueToWb = 4   // cycles from issue select to WB
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic    [NumHarts-1:0] hart_rst_i,
    // IS: claim
    input  logic                   claim_i,
    input  logic    [ HartIdW-1:0] claim_hart_i,
    // Stages holding a division, and their kills
    input  logic                   rr_div_i,      // valid division in RR
    input  logic                   rr_kill_i,
    input  logic                   ex_div_i,
    input  logic                   ex_kill_i,
    input  logic                   ex_ok_i,       // no exception, no parity error
    input  div_op_e                ex_op_i,
    input  logic    [        31:0] ex_a_i,
    input  logic    [        31:0] ex_b_i,
    input  logic                   mem_div_i,
    input  logic                   mem_kill_i,
    input  logic                   wb_div_i,
    input  logic                   wb_commit_i,   // WB commits (its instruction)
    input  logic    [        31:0] wb_pc_i,
    input  logic    [        31:0] wb_insn_i,
    input  logic                   wb_rd_we_i,
    input  logic    [RegAddrW-1:0] wb_rd_i,
    input  logic                   wb_valid_i,    // WB holds an instruction
    // Ownership and the result write
    output logic                   own_valid_o,
    output logic    [ HartIdW-1:0] own_hart_o,
    output logic                   start_o,
    output logic                   busy_o,
    output logic                   hold_o,        // reserve a writeback slot
    output logic                   div_wb_o,      // the result is written now
    output logic    [        31:0] result_o,
    output logic    [        31:0] pc_o,
    output logic    [        31:0] insn_o,
    output logic                   rd_we_o,
    output logic    [RegAddrW-1:0] rd_o
);

  `include "idscp_assert.svh"

  logic                own_valid_q;
  logic [ HartIdW-1:0] own_hart_q;
  logic                committed_q;
  logic [        31:0] pc_q;
  logic [        31:0] insn_q;
  logic                rd_we_q;
  logic [RegAddrW-1:0] rd_q;
  logic                own_rst;  // the owning hart is held in reset
  logic                kill;
  logic                commit;  // the division passes WB in this cycle
  logic                done;

  always_comb begin
    own_rst = 1'b0;
    for (int unsigned h = 0; h < NumHarts; h++) begin
      if (own_hart_q == HartIdW'(h)) begin
        own_rst = hart_rst_i[h];
      end
    end
  end

  assign start_o = ex_div_i && !ex_kill_i && ex_ok_i;
  assign commit = wb_div_i && wb_commit_i;
  // Only one division is in flight, so a kill of any stage holding a division is its kill.
  assign kill     = (rr_div_i && rr_kill_i) || (ex_div_i && ex_kill_i) ||
                    (mem_div_i && mem_kill_i) || (wb_div_i && !wb_commit_i) ||
                    (own_valid_q && own_rst);
  assign div_wb_o = own_valid_q && committed_q && done && !wb_valid_i && !own_rst;

  idscp_cmp_div #(
      .IssueToWb(IssueToWb)
  ) u_div (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .start_i (start_o),
      .op_i    (ex_op_i),
      .a_i     (ex_a_i),
      .b_i     (ex_b_i),
      .kill_i  (kill),
      .busy_o  (busy_o),
      .done_o  (done),
      .result_o(result_o),
      .ack_i   (div_wb_o),
      .hold_o  (hold_o)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      own_valid_q <= 1'b0;
      own_hart_q  <= '0;
      committed_q <= 1'b0;
    end else begin
      if (kill || div_wb_o) begin
        own_valid_q <= 1'b0;
        committed_q <= 1'b0;
      end else if (claim_i) begin
        own_valid_q <= 1'b1;
        own_hart_q  <= claim_hart_i;
        committed_q <= 1'b0;
      end else if (commit) begin
        committed_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (commit) begin
      pc_q    <= wb_pc_i;
      insn_q  <= wb_insn_i;
      rd_we_q <= wb_rd_we_i;
      rd_q    <= wb_rd_i;
    end
  end

  assign own_valid_o = own_valid_q;
  assign own_hart_o  = own_hart_q;
  assign pc_o        = pc_q;
  assign insn_o      = insn_q;
  assign rd_we_o     = rd_we_q;
  assign rd_o        = rd_q;

  // One division at a time, started only by its owner, into an idle divider, written into an
  // empty WB slot.
  `IDSCP_ASSERT(DivClaimFree, claim_i |-> !own_valid_q)
  `IDSCP_ASSERT(DivStartOwner, start_o |-> own_valid_q)
  `IDSCP_ASSERT(DivStartIdle, start_o |-> !busy_o)
  `IDSCP_ASSERT(DivWbSlotFree, div_wb_o |-> !wb_valid_i)
  `IDSCP_ASSERT_KNOWN(OwnValidKnown, own_valid_o)
  `IDSCP_ASSERT_KNOWN(DivWbKnown, div_wb_o)

endmodule
