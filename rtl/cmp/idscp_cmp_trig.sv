// Compute pipeline trigger matching (debug module triggers, four per hart).
//
// Execute triggers are matched against the RR instruction's pc, load and store triggers
// against the EX access address (within the bytes of a naturally aligned access; AMOs and SC
// count as both). Both matches are combinational from the stage registers and the trigger
// configuration (levels from the debug module's registers); the pipeline turns a match into
// the instruction's exception record. A match with the enter-debug action wins over one with
// the breakpoint action, and the hits returned are those of the winning action. A stage whose
// instruction carries the trigger skip (the first after a resume or step) matches nothing.
// The hits of the action WB takes come back on fire_i and leave on trig_hit_o one cycle later,
// from a flop (one-cycle pulse). Longest path: the EX address add into the word compare and
// the lane check, about 0.5 ns after the add.
module idscp_cmp_trig
  import idscp_pkg::*;
  import idscp_cmp_pkg::*;
  import idscp_cmp_pipe_pkg::*;
#(
    parameter int unsigned NumHarts = 4
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    // Configuration per hart
    input  idscp_dbg_trig_t [NumHarts-1:0]              trig_i,
    // RR: execute triggers
    input  logic            [ HartIdW-1:0]              rr_hart_i,
    input  logic            [        31:0]              rr_pc_i,
    input  logic                                        rr_skip_i,
    output logic            [ NumTrig-1:0]              rr_hit_o,     // hits of the action taken
    output logic                                        rr_dbg_o,     // the action enters debug
    // EX: load and store triggers
    input  logic            [ HartIdW-1:0]              ex_hart_i,
    input  logic                                        ex_check_i,   // an access to match
    input  logic            [        31:0]              ex_addr_i,
    input  lsu_size_e                                   ex_size_i,
    input  lsu_op_e                                     ex_op_i,
    output logic            [ NumTrig-1:0]              ex_hit_o,
    output logic                                        ex_dbg_o,
    // WB: the action taken, reported to the debug module
    input  logic                                        fire_i,
    input  logic            [ HartIdW-1:0]              fire_hart_i,
    input  logic            [ NumTrig-1:0]              fire_hits_i,
    output logic            [NumHarts-1:0][NumTrig-1:0] trig_hit_o
);

  `include "idscp_assert.svh"

  `IDSCP_PARAM_CHECK(gen_harts_check, (NumHarts >= 1) && (NumHarts <= MaxHarts),
                     "idscp_cmp_trig: NumHarts must be 1 to 4")

  idscp_dbg_trig_t               rr_cfg;
  idscp_dbg_trig_t               ex_cfg;
  logic            [NumTrig-1:0] rr_all;
  logic            [NumTrig-1:0] rr_dbg_hits;
  logic            [NumTrig-1:0] ex_all;
  logic            [NumTrig-1:0] ex_dbg_hits;

  // Configuration of the stage's hart (a hart index past NumHarts never occurs).
  always_comb begin
    rr_cfg = trig_i[0];
    ex_cfg = trig_i[0];
    for (int unsigned h = 0; h < NumHarts; h++) begin
      if (rr_hart_i == HartIdW'(h)) begin
        rr_cfg = trig_i[h];
      end
      if (ex_hart_i == HartIdW'(h)) begin
        ex_cfg = trig_i[h];
      end
    end
  end

  assign rr_all = rr_skip_i ? '0 : trig_exec_hits(rr_cfg.exec_en, rr_cfg.addr, rr_pc_i);
  assign rr_dbg_hits = rr_all & ~rr_cfg.action_exc;
  assign rr_dbg_o = (rr_dbg_hits != '0);
  assign rr_hit_o = rr_dbg_o ? rr_dbg_hits : rr_all;

  assign ex_all = ex_check_i ? trig_data_hits(
      ex_cfg.load_en, ex_cfg.store_en, ex_cfg.addr, ex_addr_i, ex_size_i, ex_op_i
  ) : '0;
  assign ex_dbg_hits = ex_all & ~ex_cfg.action_exc;
  assign ex_dbg_o = (ex_dbg_hits != '0);
  assign ex_hit_o = ex_dbg_o ? ex_dbg_hits : ex_all;

  for (genvar h = 0; h < NumHarts; h++) begin : gen_hit
    logic [NumTrig-1:0] hit_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        hit_q <= '0;
      end else begin
        hit_q <= (fire_i && (fire_hart_i == HartIdW'(h))) ? fire_hits_i : '0;
      end
    end

    assign trig_hit_o[h] = hit_q;
  end

  // Each stage uses only its own kind of enable.
  logic unused_enables;
  assign unused_enables = ^{rr_cfg.load_en, rr_cfg.store_en, ex_cfg.exec_en};

  `IDSCP_ASSERT(FireHasHits, fire_i |-> (fire_hits_i != '0))
  `IDSCP_ASSERT_KNOWN(TrigHitKnown, trig_hit_o)
  `IDSCP_ASSERT_KNOWN_IF(RrHitKnown, rr_hit_o, !rr_skip_i)

endmodule
