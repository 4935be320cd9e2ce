// Instruction cache metadata write ports and the parity invalidations a lookup cannot yet see.
//
// One metadata write port per way, combinational select in priority order: the invalidation
// walk (walk_i, set walk_idx_i), then a parity invalidation, then the scrubber's waiting
// invalidation (scr_inv_we_i, only where scr_inv_free_o), then the refill engines that write
// this way, in hart order (eng_tag_req_i held until eng_tag_gnt_o). An engine waiting for its
// way's port does not hold up the writes of the other ways. A lookup's failing ways of C1
// (lk_tag_err_ways_i, lk_data_err_ways_i) are registered and written invalid in the next cycle.
// A write reaches the RAM a cycle later (the way's write register), so a lookup reading in the
// cycle of C1 or of that write gets the word before it and would see the failing word again:
// in C0 its set (lk_set_i) is compared with C1's set and with the set written in this cycle,
// and the matching ways, with the scrubber's (scr_lk_skip_ways_i), are registered with the
// lookup (lk_mem_accept_i) and given in its C1 as lk_inv_ways_o, from a register. scr_rd_skip_o
// is the same compare for the scrubber's read set. Latency: engine and scrubber writes are on
// the way's write port in the cycle of their grant; a parity invalidation a cycle after C1.
module idscp_icache_wport
  import idscp_icache_pkg::*;
#(
    parameter int unsigned NumHarts = 4,
    parameter int unsigned Ways = 2,
    parameter int unsigned Sets = 256,
    parameter int unsigned TagW = 18,
    // Derived, do not override
    parameter int unsigned IdxW = $clog2(Sets),
    parameter int unsigned WayW = (Ways > 1) ? $clog2(Ways) : 1
) (
    input logic clk_i,
    input logic rst_ni,
    // Invalidation walk (highest priority)
    input logic walk_i,  // the walk writes every way this cycle
    input logic [IdxW-1:0] walk_idx_i,
    // Lookup, C0: the request reads the RAMs of the memory window
    input logic lk_mem_accept_i,
    input logic [IdxW-1:0] lk_set_i,
    // Lookup, C1: failing ways of the looked-up set, and those it must treat as invalid
    input logic [IdxW-1:0] c1_set_i,
    input logic [Ways-1:0] lk_tag_err_ways_i,  // tag parity error
    input logic [Ways-1:0] lk_data_err_ways_i,  // data parity error of the hit way
    output logic [Ways-1:0] lk_inv_ways_o,  // from a register
    // Background scrubber (lowest priority)
    input logic [IdxW-1:0] scr_rd_set_i,
    output logic [Ways-1:0] scr_rd_skip_o,  // invalidations its read cannot see
    input logic [Ways-1:0] scr_lk_skip_ways_i,  // its invalidations of lk_set_i
    input logic [Ways-1:0] scr_inv_we_i,
    input logic [IdxW-1:0] scr_inv_set_i,
    output logic [Ways-1:0] scr_inv_free_o,  // no walk, parity invalidation or engine write
    output logic [Ways-1:0] scr_inv_drop_o,  // an engine writes the scrubber's set
    // Refill engines (one per hart)
    input logic [NumHarts-1:0] eng_tag_req_i,
    input logic [NumHarts-1:0][WayW-1:0] eng_way_i,
    input logic [NumHarts-1:0][31:LineOffW] eng_line_i,
    input logic [NumHarts-1:0] eng_tag_wr_valid_i,  // write the tag valid, else invalid
    input logic [NumHarts-1:0][LineParW-1:0] eng_dpar_i,
    output logic [NumHarts-1:0] eng_tag_gnt_o,
    // Metadata write port of each way (idscp_icache_way)
    output logic [Ways-1:0] tag_we_o,
    output logic [Ways-1:0][IdxW-1:0] tag_wr_set_o,
    output logic [Ways-1:0] tag_wr_valid_o,
    output logic [Ways-1:0][TagW-1:0] tag_wr_tag_o,
    output logic [Ways-1:0][LineParW-1:0] tag_wr_dpar_o
);

  `include "idscp_assert.svh"

  localparam int unsigned TagLsb = LineOffW + IdxW;
  localparam int unsigned HartSelW = (NumHarts > 1) ? $clog2(NumHarts) : 1;

  `IDSCP_PARAM_CHECK(gen_ways_check, (Ways == 1) || (Ways == 2),
                     "idscp_icache_wport: Ways must be 1 or 2")
  `IDSCP_PARAM_CHECK(gen_harts_check, (NumHarts >= 1) && (NumHarts <= 4),
                     "idscp_icache_wport: NumHarts must be 1 to 4")
  `IDSCP_PARAM_CHECK(gen_tag_check, TagW == 31 - TagLsb,
                     "idscp_icache_wport: TagW does not match the set count")

  // ------------------------------------------------------------------------------------------
  // Arbitration of each way's port
  // ------------------------------------------------------------------------------------------
  logic                          perr_inv_valid_q;
  logic [IdxW-1:0]               perr_inv_set_q;
  logic [Ways-1:0]               perr_inv_ways_q;
  logic [Ways-1:0]               perr_ways;
  logic [Ways-1:0]               way_port_free;  // no walk or parity invalidation writes the way
  logic [Ways-1:0][NumHarts-1:0] way_eng_req;
  logic [Ways-1:0][NumHarts-1:0] way_eng_gnt;
  logic [Ways-1:0][HartSelW-1:0] way_eng_gnt_idx;

  assign perr_ways = lk_tag_err_ways_i | lk_data_err_ways_i;

  always_comb begin
    eng_tag_gnt_o = '0;
    for (int unsigned w = 0; w < Ways; w++) begin
      way_port_free[w] = !walk_i && !(perr_inv_valid_q && perr_inv_ways_q[w]);
      for (int unsigned h = 0; h < NumHarts; h++) begin
        way_eng_req[w][h] = way_port_free[w] && eng_tag_req_i[h] && (32'(eng_way_i[h]) == w);
      end
      eng_tag_gnt_o = eng_tag_gnt_o | way_eng_gnt[w];
      scr_inv_free_o[w] = way_port_free[w] && !(|way_eng_req[w]);
      scr_inv_drop_o[w] = 1'b0;
      for (int unsigned h = 0; h < NumHarts; h++) begin
        if (way_eng_gnt[w][h] && (eng_line_i[h][LineOffW+:IdxW] == scr_inv_set_i)) begin
          scr_inv_drop_o[w] = 1'b1;
        end
      end
    end
  end

  for (genvar gw = 0; gw < Ways; gw++) begin : gen_tag_arb
    idscp_arb_fixed #(
        .N(NumHarts)
    ) u_tag_arb (
        .req_i    (way_eng_req[gw]),
        .gnt_o    (way_eng_gnt[gw]),
        .gnt_idx_o(way_eng_gnt_idx[gw])
    );
  end

  // ------------------------------------------------------------------------------------------
  // Parity invalidation register
  // ------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      perr_inv_valid_q <= 1'b0;
    end else begin
      perr_inv_valid_q <= |perr_ways;
    end
  end

  always_ff @(posedge clk_i) begin
    if (|perr_ways) begin
      perr_inv_set_q  <= c1_set_i;
      perr_inv_ways_q <= perr_ways;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Write select
  // ------------------------------------------------------------------------------------------
  always_comb begin
    for (int unsigned w = 0; w < Ways; w++) begin
      tag_we_o[w]       = 1'b0;
      tag_wr_set_o[w]   = '0;
      tag_wr_valid_o[w] = 1'b0;
      tag_wr_tag_o[w]   = '0;
      tag_wr_dpar_o[w]  = '0;
      if (walk_i) begin
        tag_we_o[w]     = 1'b1;
        tag_wr_set_o[w] = walk_idx_i;
      end else if (perr_inv_valid_q && perr_inv_ways_q[w]) begin
        tag_we_o[w]     = 1'b1;
        tag_wr_set_o[w] = perr_inv_set_q;
      end else if (scr_inv_we_i[w]) begin
        tag_we_o[w]     = 1'b1;
        tag_wr_set_o[w] = scr_inv_set_i;
      end else begin
        for (int unsigned h = 0; h < NumHarts; h++) begin
          if (way_eng_gnt[w][h]) begin
            tag_we_o[w]       = 1'b1;
            tag_wr_set_o[w]   = eng_line_i[h][LineOffW+:IdxW];
            tag_wr_valid_o[w] = eng_tag_wr_valid_i[h];
            tag_wr_tag_o[w]   = eng_line_i[h][30:TagLsb];
            tag_wr_dpar_o[w]  = eng_dpar_i[h];
          end
        end
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Parity invalidations not yet visible to a lookup
  // ------------------------------------------------------------------------------------------
  // A failing way found in C1 of cycle t is written invalid in t + 1 (perr_inv_valid_q; the RAM
  // in t + 2). A lookup whose RAM read is in t or t + 1 gets the word before the invalidation
  // and would report the same upset again. In C0 the request's set is compared with the set of
  // the current C1 (its failing ways are written in the next cycle) and with the set written in
  // this cycle; the matching ways are registered with the lookup and count as invalid in its C1,
  // without an event and without a second invalidation. The compares use registered sets and
  // the request address and end in c1_inv_ways_q, so C1 only gains one AND input per way.
  logic [Ways-1:0] c0_inv_ways;
  logic [Ways-1:0] c1_inv_ways_q;

  always_comb begin
    c0_inv_ways = scr_lk_skip_ways_i;
    if (c1_set_i == lk_set_i) begin
      c0_inv_ways = c0_inv_ways | perr_ways;
    end
    if (perr_inv_valid_q && (perr_inv_set_q == lk_set_i)) begin
      c0_inv_ways = c0_inv_ways | perr_inv_ways_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c1_inv_ways_q <= '0;
    end else begin
      c1_inv_ways_q <= lk_mem_accept_i ? c0_inv_ways : '0;
    end
  end

  assign lk_inv_ways_o = c1_inv_ways_q;

  // The scrubber's read sees neither the lookup invalidations decided in this cycle's C1 nor the
  // one written in this cycle (the same window as a lookup's): those ways are skipped.
  always_comb begin
    scr_rd_skip_o = '0;
    if (c1_set_i == scr_rd_set_i) begin
      scr_rd_skip_o = scr_rd_skip_o | perr_ways;
    end
    if (perr_inv_valid_q && (perr_inv_set_q == scr_rd_set_i)) begin
      scr_rd_skip_o = scr_rd_skip_o | perr_inv_ways_q;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
  logic unused_signals;

  assign unused_signals = ^way_eng_gnt_idx;

  `IDSCP_ASSERT(TagGntOnlyReq, (eng_tag_gnt_o & ~eng_tag_req_i) == '0)
  // The scrubber never takes a metadata write port from the walk, a parity invalidation or a
  // refill engine.
  `IDSCP_ASSERT(ScrubInvLowest, (scr_inv_we_i & ~scr_inv_free_o) == '0)
  `IDSCP_ASSERT_KNOWN(TagWeKnown, tag_we_o)
  `IDSCP_ASSERT_KNOWN(EngTagGntKnown, eng_tag_gnt_o)
  `IDSCP_ASSERT_KNOWN(LkInvWaysKnown, lk_inv_ways_o)

  // One upset gives one event: a lookup finds no failing way (event or invalidation) in a set
  // and way whose parity invalidation is written in its C1 cycle or was written in its C0 cycle
  // (its RAM read could see neither write).
  for (genvar gw = 0; gw < Ways; gw++) begin : gen_perr_assert
    `IDSCP_ASSERT(TagGntOneHotPerWay, $onehot0(way_eng_gnt[gw]))
    logic inv_at_c1_set;  // the way's parity invalidation is written at C1's set

    assign inv_at_c1_set = perr_inv_valid_q && perr_inv_ways_q[gw] && (perr_inv_set_q == c1_set_i);

    `IDSCP_ASSERT(NoRepeatPerrInvInC1, inv_at_c1_set |-> !perr_ways[gw])
    `IDSCP_ASSERT(NoRepeatPerrInvInC0,
                  $past(
                      perr_inv_valid_q && perr_inv_ways_q[gw] && (perr_inv_set_q == lk_set_i)
                  ) |-> !perr_ways[gw])
  end

endmodule
