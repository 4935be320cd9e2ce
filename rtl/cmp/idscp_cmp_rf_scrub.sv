// Background scrubber of one compute hart's register file.
//
// Sweep: rd_idx_o steps through the 16 word indices, one a cycle, and both banks check their
// word at that index through their scrub read port (rd_perr_i bit b: bank b, register
// {idx, b}), so every word with storage and both copies of its valid bit are checked once in
// 16 cycles. The check is registered (chk_q, chk_idx_q). It leaves out x0 (no storage), a
// register written in the cycle of its read (its new word is checked at the next sweep), a
// register already reported (reported_q), and every word during a hart reset (clear_i rewrites
// the valid bits). A registered failure requests an event (req_o, req_reg_o; the even register
// first when both failed) and holds the sweep until gnt_i takes it; req_o and req_reg_o stay
// stable until the grant. A register is reported once: its reported bit is set when its failure
// is registered, or by mark_i (the registers a read's stop event named), and cleared by a write
// of the register or a hart reset. Latency: an upset is in chk_q at most 16 cycles after it
// happens (the sweep not held), and requested from the next cycle on.
module idscp_cmp_rf_scrub
  import idscp_cmp_pipe_pkg::*;
(
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                clear_i,    // hart reset: every word reads as zero again
    // Scrub read port of both banks
    output logic [RegAddrW-2:0] rd_idx_o,
    input  logic [         1:0] rd_perr_i,  // bit b: the word of bank b at rd_idx_o fails
    // Register-file writes, as the write port takes them
    input  logic                wr_en_i,
    input  logic [RegAddrW-1:0] wr_addr_i,
    input  logic                wr_pair_i,  // wr_addr_i and wr_addr_i + 1
    // Registers whose error a read's stop event reported in this cycle
    input  logic [        31:0] mark_i,
    // Event request, held until granted
    output logic                req_o,
    output logic [RegAddrW-1:0] req_reg_o,
    input  logic                gnt_i
);

  `include "idscp_assert.svh"

  localparam int unsigned IdxW = RegAddrW - 1;
  localparam int unsigned NumRegs = 1 << RegAddrW;

  `IDSCP_PARAM_CHECK(gen_regs_check, NumRegs == 32, "idscp_cmp_rf_scrub: 32 registers expected")

  logic [   IdxW-1:0] idx_q;
  logic [   IdxW-1:0] idx_d;
  logic [        1:0] chk_q;
  logic [        1:0] chk_d;
  logic [   IdxW-1:0] chk_idx_q;
  logic [NumRegs-1:0] reported_q;
  logic [NumRegs-1:0] reported_d;
  logic [NumRegs-1:0] written;  // registers written in this cycle
  logic [NumRegs-1:0] found;  // registers whose failure is registered in this cycle
  logic [        1:0] fail;
  logic               advance;  // the check register takes this cycle's check

  // Registers written in this cycle: wr_addr_i, or both registers of the pair (wr_addr_i even).
  always_comb begin
    for (int unsigned r = 0; r < NumRegs; r++) begin
      written[r] = wr_en_i && (wr_pair_i ? (wr_addr_i[RegAddrW-1:1] == IdxW'(r >> 1)) :
                                           (wr_addr_i == RegAddrW'(r)));
    end
  end

  // The check of this cycle: a failure of a register with storage, not written in this cycle,
  // not reported yet, outside a hart reset. The check register is free only when it holds no
  // failure, so a held failure stops the sweep and the read of this cycle is made again.
  always_comb begin
    for (int unsigned b = 0; b < 2; b++) begin
      fail[b] = rd_perr_i[b] && !written[{idx_q, 1'(b)}] && !reported_q[{idx_q, 1'(b)}] && !clear_i;
    end
    if (idx_q == '0) begin
      fail[0] = 1'b0;  // x0
    end
  end

  assign advance = (chk_q == '0);
  assign idx_d   = advance ? idx_q + IdxW'(1) : idx_q;

  // A grant takes the even register's failure first, then the odd one's.
  always_comb begin
    chk_d = chk_q;
    if (advance) begin
      chk_d = fail;
    end else if (gnt_i) begin
      chk_d = chk_q[0] ? {chk_q[1], 1'b0} : 2'b00;
    end
  end

  always_comb begin
    for (int unsigned r = 0; r < NumRegs; r++) begin
      found[r] = advance && (IdxW'(r >> 1) == idx_q) && fail[r&1];
    end
  end

  // A write of the register wins over a mark of it in the same cycle (the new word is clean).
  assign reported_d = clear_i ? '0 : ((reported_q | found | mark_i) & ~written);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idx_q      <= '0;
      chk_q      <= '0;
      reported_q <= '0;
    end else begin
      idx_q      <= idx_d;
      chk_q      <= chk_d;
      reported_q <= reported_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      chk_idx_q <= idx_q;
    end
  end

  assign rd_idx_o  = idx_q;
  assign req_o     = chk_q != '0;
  assign req_reg_o = {chk_idx_q, !chk_q[0]};

  // Hand-over: the request stays, unchanged, until it is granted; a grant answers a request.
  `IDSCP_ASSERT(ReqHeld, req_o && !gnt_i |=> req_o && $stable(req_reg_o))
  `IDSCP_ASSERT(GntOnlyReq, gnt_i |-> req_o)
  `IDSCP_ASSERT(ReqNotX0, req_o |-> req_reg_o != '0)
  // A failure is registered once: never for a reported or a written register.
  `IDSCP_ASSERT(FoundOnce, (found & (reported_q | written)) == '0)
  `IDSCP_ASSERT(FoundOnlyOnSweep, (found != '0) |-> advance)
  `IDSCP_ASSERT_KNOWN(ReqKnown, req_o)
  `IDSCP_ASSERT_KNOWN_IF(ReqRegKnown, req_reg_o, req_o)
  `IDSCP_ASSERT_KNOWN(RdPerrKnown, rd_perr_i)
  `IDSCP_ASSERT_KNOWN(ReportedKnown, reported_q)
  `IDSCP_ASSERT_KNOWN_IF(WrAddrKnown, {wr_addr_i, wr_pair_i}, wr_en_i)

endmodule
