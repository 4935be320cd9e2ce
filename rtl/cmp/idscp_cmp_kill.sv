// Compute pipeline per-hart flush and stage kills.
//
// Decodes the flushes of the cycle per hart and, from them, the kill of each stage's
// instruction: WB flushes the younger instructions of its hart in MEM, EX, RR and the issue
// entry (a redirect, a register parity stop or a debug halt), and so does a hart's retry
// register in the cycle after a commit that the load-store response withdrew; the EX mispredict
// flushes RR and the issue entry of its hart; a hart held in reset kills its instructions in
// every stage. The
// early kills (issue permission, EX redirect, load-store request) leave out the part of the WB
// flush that only the load-store response decides, so that no path runs from the response to
// those decisions. Also the per-hart views the issue select and the run state need (in
// flight, issued, WB holds a sent memory operation, issue permission). Combinational, no
// state; the clock and reset only time the assertions.
module idscp_cmp_kill
  import idscp_pkg::*;
#(
    parameter int unsigned NumHarts = 4
) (
    input  logic                clk_i,                  // assertions only
    input  logic                rst_ni,                 // assertions only
    // Hart state
    input  logic [NumHarts-1:0] hart_rst_i,             // held in reset (from a register)
    input  logic [NumHarts-1:0] hart_allow_i,           // run state allows issue
    input  logic [NumHarts-1:0] hart_retry_i,           // withdrawn commit (from a register)
    // Flush causes of the cycle
    input  logic [NumHarts-1:0] ex_flush_hart_i,        // EX mispredict (late)
    input  logic                wb_flush_i,             // WB redirect, stop or debug halt
    input  logic                wb_flush_early_i,       // the part known from registers
    // Stage occupancy
    input  logic                issue_valid_i,
    input  logic [ HartIdW-1:0] issue_hart_i,
    input  logic                rr_valid_i,
    input  logic [ HartIdW-1:0] rr_hart_i,
    input  logic                ex_valid_i,
    input  logic [ HartIdW-1:0] ex_hart_i,
    input  logic                mem_valid_i,
    input  logic [ HartIdW-1:0] mem_hart_i,
    input  logic                wb_valid_i,
    input  logic [ HartIdW-1:0] wb_hart_i,
    input  logic                wb_lsu_sent_i,          // WB's instruction sent a request
    input  logic                div_own_valid_i,        // the divider is owned
    input  logic [ HartIdW-1:0] div_own_hart_i,
    // Per-hart flushes
    output logic [NumHarts-1:0] wb_flush_early_hart_o,  // WB flush decided from registers
    // Stage kills
    output logic                issue_kill_o,
    output logic                rr_kill_o,
    output logic                ex_kill_o,
    output logic                ex_kill_early_o,
    output logic                mem_kill_o,
    output logic                mem_kill_early_o,
    // Per-hart views
    output logic [NumHarts-1:0] hart_inflight_o,        // an instruction in RR to WB or the divider
    output logic [NumHarts-1:0] hart_issued_o,          // the issue select picked the hart
    output logic [NumHarts-1:0] hart_lsu_wb_o,          // WB holds a sent memory operation
    output logic [NumHarts-1:0] hart_allow_issue_o      // may compete for the issue slot
);

  `include "idscp_assert.svh"

  `IDSCP_PARAM_CHECK(gen_harts_check, (NumHarts >= 1) && (NumHarts <= MaxHarts),
                     "idscp_cmp_kill: NumHarts must be 1 to 4")

  // Indexed by hart number; a hart index past NumHarts never occurs (HartIdW covers MaxHarts).
  function automatic logic hart_bit(logic [NumHarts-1:0] vec, logic [HartIdW-1:0] hart);
    logic result;
    result = 1'b0;
    for (int unsigned h = 0; h < NumHarts; h++) begin
      if (hart == HartIdW'(h)) begin
        result = vec[h];
      end
    end
    return result;
  endfunction

  // WB flushes: the hart's younger instructions in RR, EX, MEM and the issue entry are killed.
  logic [NumHarts-1:0] wb_flush_hart;

  for (genvar h = 0; h < NumHarts; h++) begin : gen_wb_flush
    logic wb_same;
    assign wb_same                  = (wb_hart_i == HartIdW'(h));
    // A retry flushes the hart from its register, so it is part of the early flush.
    assign wb_flush_hart[h]         = (wb_same && wb_flush_i) || hart_retry_i[h];
    assign wb_flush_early_hart_o[h] = (wb_same && wb_flush_early_i) || hart_retry_i[h];
  end

  // Kill of each stage's instruction: WB for every stage, the EX mispredict for RR and the
  // issue entry, the hart reset everywhere.
  logic [NumHarts-1:0] kill_older;  // flushed by WB or EX, or in reset: RR and issue
  logic [NumHarts-1:0] kill_wb;  // flushed by WB or in reset: EX and MEM
  logic [NumHarts-1:0] kill_early;  // the early WB flush or reset

  assign kill_older       = wb_flush_hart | ex_flush_hart_i | hart_rst_i;
  assign kill_wb          = wb_flush_hart | hart_rst_i;
  assign kill_early       = wb_flush_early_hart_o | hart_rst_i;

  assign issue_kill_o     = hart_bit(kill_older, issue_hart_i);
  assign rr_kill_o        = hart_bit(kill_older, rr_hart_i);
  assign ex_kill_o        = hart_bit(kill_wb, ex_hart_i);
  assign ex_kill_early_o  = hart_bit(kill_early, ex_hart_i);
  assign mem_kill_o       = hart_bit(kill_wb, mem_hart_i);
  assign mem_kill_early_o = hart_bit(kill_early, mem_hart_i);

  // A hart that waits for its own division issues nothing else until the result is written.
  // A hart flushed in this cycle by a WB decision known from registers does not compete; the
  // EX mispredict enters the issue select separately (it is late), and a hart whose WB
  // instruction sent a memory request yields the slot to any other ready hart, since the
  // response may flush it (that response stays off the arbiter's path).
  for (genvar h = 0; h < NumHarts; h++) begin : gen_hart
    assign hart_allow_issue_o[h] = hart_allow_i[h] &&
                                   !(div_own_valid_i && (div_own_hart_i == HartIdW'(h))) &&
                                   !wb_flush_early_hart_o[h];
    assign hart_lsu_wb_o[h] = wb_valid_i && wb_lsu_sent_i && (wb_hart_i == HartIdW'(h));
    assign hart_issued_o[h] = issue_valid_i && (issue_hart_i == HartIdW'(h));
    assign hart_inflight_o[h] = (rr_valid_i && (rr_hart_i == HartIdW'(h))) ||
                                (ex_valid_i && (ex_hart_i == HartIdW'(h))) ||
                                (mem_valid_i && (mem_hart_i == HartIdW'(h))) ||
                                (wb_valid_i && (wb_hart_i == HartIdW'(h))) ||
                                (div_own_valid_i && (div_own_hart_i == HartIdW'(h)));
  end

  `IDSCP_ASSERT(ExKillEarlyInKill, ex_kill_early_o |-> ex_kill_o)
  `IDSCP_ASSERT(MemKillEarlyInKill, mem_kill_early_o |-> mem_kill_o)
  `IDSCP_ASSERT(IssuedOneHot, $onehot0(hart_issued_o))

endmodule
