// Sequencer of a cache background scrubber: read position, gap timer, bounded wait, read
// request and the invalidation that a failing check leaves waiting. Shared by the instruction-
// and data-cache scrubbers, which add the check of their own arrays and their error events.
//
// The position {set, sub} counts through Sets * 2^SubW reads. rd_req_o comes from a register
// and is taken by rd_gnt_i; the next request comes at least max(interval_i, 2) cycles after a
// taken read, so each check (chk_q_o, the cycle after the read) comes before the next read. A
// cycle with rd_req_o and no grant is denied; after MaxWait denied cycles of one request the
// flop rd_urgent_o is high in the next cycle, in which the cache must grant (it holds its
// lookup), so a read is taken at most max(interval_i, 2) + MaxWait cycles after the last one.
// A live check (chk_live_i) with no failing way advances the position; failing ways
// (fail_ways_i) keep it (the next read repeats it) and wait in inv_pend at the lowest priority
// of each way's tag write port (inv_we_o when inv_free_i), dropped for a way a refill writes at
// that set (inv_drop_i) or by stop_i (the cache's invalidation walk or sweep, which also stops
// reads and clears the wait). No read is requested while an invalidation waits. lk_skip_ways_o:
// the ways of lk_set_i that a lookup read in this cycle must treat as invalid (the failing ways
// of this cycle's check, the waiting ones).
module idscp_cache_scrub_seq #(
    parameter int unsigned Ways = 2,
    parameter int unsigned IdxW = 8,
    parameter int unsigned SubW = 2,  // reads per set: 2^SubW
    parameter int unsigned MaxWait = idscp_pkg::CacheScrubMaxWait
) (
    input  logic            clk_i,
    input  logic            rst_ni,
    // Configuration
    input  logic            scrub_en_i,
    input  logic [    15:0] interval_i,
    input  logic            stop_i,         // invalidation walk or sweep runs
    // Read port (lowest priority)
    output logic            rd_req_o,       // from a register
    output logic [IdxW-1:0] rd_set_o,
    output logic [SubW-1:0] rd_sub_o,
    output logic            rd_urgent_o,    // from a flop: the read must be taken now
    input  logic            rd_gnt_i,       // the read is taken in this cycle
    // Check stage
    output logic            chk_q_o,        // the read of the last cycle is checked now
    output logic [IdxW-1:0] chk_set_o,
    output logic [SubW-1:0] chk_sub_o,
    input  logic            chk_live_i,     // the check is taken (not dropped)
    input  logic [Ways-1:0] fail_ways_i,    // ways the check found failing
    // Invalidation through each way's tag write port
    input  logic [Ways-1:0] inv_free_i,     // the way's write port is free
    input  logic [Ways-1:0] inv_drop_i,     // a refill writes the set
    output logic [Ways-1:0] inv_we_o,
    output logic [IdxW-1:0] inv_set_o,
    // Lookup side
    input  logic [IdxW-1:0] lk_set_i,
    output logic [Ways-1:0] lk_skip_ways_o
);

  `include "idscp_assert.svh"

  localparam int unsigned PosW = IdxW + SubW;
  localparam int unsigned WaitW = $clog2(MaxWait + 1);
  localparam logic [WaitW-1:0] WaitMax = WaitW'(MaxWait);

  `IDSCP_PARAM_CHECK(gen_ways_check, (Ways == 1) || (Ways == 2),
                     "idscp_cache_scrub_seq: Ways must be 1 or 2")
  `IDSCP_PARAM_CHECK(gen_idx_check, IdxW >= 1, "idscp_cache_scrub_seq: IdxW must be at least 1")
  `IDSCP_PARAM_CHECK(gen_wait_check, (MaxWait >= 1) && (MaxWait <= 1023),
                     "idscp_cache_scrub_seq: MaxWait must be 1 to 1023")

  // ------------------------------------------------------------------------------------------
  // Position, gap timer and request
  // ------------------------------------------------------------------------------------------
  logic [ PosW-1:0] pos_q;  // {set, sub} of the next read
  logic [     15:0] gap_q;  // cycles left before the next request
  logic [     15:0] gap_d;
  logic [     15:0] gap_len;
  logic             req_q;
  logic             req_d;
  logic             chk_q;
  logic [ PosW-1:0] chk_pos_q;
  logic             advance;
  logic             inv_pend_q;
  logic             inv_pend_d;
  logic [ Ways-1:0] inv_ways_q;
  logic [ Ways-1:0] inv_ways_d;
  logic [ IdxW-1:0] inv_set_q;
  logic [WaitW-1:0] wait_q;  // denied cycles of the current request
  logic [WaitW-1:0] wait_d;
  logic             urgent_q;  // the current request waited MaxWait denied cycles
  logic             urgent_d;

  assign gap_len = (interval_i < 16'd2) ? 16'd2 : interval_i;

  always_comb begin
    gap_d = gap_q;
    if (rd_gnt_i) begin
      gap_d = gap_len - 16'd1;
    end else if (gap_q != '0) begin
      gap_d = gap_q - 16'd1;
    end
  end

  // The gap of at least two cycles keeps the check before the next read (in a cycle with a
  // taken read gap_d is not zero).
  assign req_d   = scrub_en_i && !stop_i && (gap_d == '0) && !inv_pend_d;
  assign advance = chk_live_i && (fail_ways_i == '0);

  // Bounded wait: denied cycles of the request, from zero after a grant or a withdrawn request.
  // The urgent flag is registered, so the cache's read select and lookup hold see no request
  // signal of the cycle; a withdrawn request (enable, stop, waiting invalidation) clears it.
  always_comb begin
    wait_d = '0;
    if (rd_req_o && !rd_gnt_i) begin
      wait_d = (wait_q == WaitMax) ? WaitMax : (wait_q + WaitW'(1));
    end
  end

  assign urgent_d = req_d && (wait_d == WaitMax);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gap_q    <= '0;
      req_q    <= 1'b0;
      chk_q    <= 1'b0;
      pos_q    <= '0;
      wait_q   <= '0;
      urgent_q <= 1'b0;
    end else begin
      gap_q    <= gap_d;
      req_q    <= req_d;
      chk_q    <= rd_gnt_i;
      wait_q   <= wait_d;
      urgent_q <= urgent_d;
      if (advance) begin
        pos_q <= pos_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_gnt_i) begin
      chk_pos_q <= pos_q;
    end
  end

  assign rd_req_o    = req_q && !stop_i;
  assign rd_urgent_o = urgent_q;
  assign rd_set_o  = pos_q[SubW+:IdxW];
  assign rd_sub_o  = pos_q[SubW-1:0];
  assign chk_q_o   = chk_q;
  assign chk_set_o = chk_pos_q[SubW+:IdxW];
  assign chk_sub_o = chk_pos_q[SubW-1:0];

  // ------------------------------------------------------------------------------------------
  // Waiting invalidation
  // ------------------------------------------------------------------------------------------
  assign inv_we_o  = (inv_pend_q && !stop_i) ? (inv_ways_q & inv_free_i & ~inv_drop_i) : '0;
  assign inv_set_o = inv_set_q;

  always_comb begin
    inv_ways_d = inv_ways_q & ~inv_we_o & ~inv_drop_i;
    if (stop_i) begin
      inv_ways_d = '0;
    end
    if (fail_ways_i != '0) begin
      inv_ways_d = fail_ways_i;
    end
    inv_pend_d = (inv_ways_d != '0);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inv_pend_q <= 1'b0;
      inv_ways_q <= '0;
    end else begin
      inv_pend_q <= inv_pend_d;
      inv_ways_q <= inv_ways_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fail_ways_i != '0) begin
      inv_set_q <= chk_set_o;
    end
  end

  // Lookup side: the failing ways of this check (written later) and the waiting ones (not
  // yet written, or written in this cycle, which a read of this cycle cannot see).
  always_comb begin
    lk_skip_ways_o = '0;
    if (chk_set_o == lk_set_i) begin
      lk_skip_ways_o = lk_skip_ways_o | fail_ways_i;
    end
    if (inv_pend_q && (inv_set_q == lk_set_i)) begin
      lk_skip_ways_o = lk_skip_ways_o | inv_ways_q;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
  `IDSCP_ASSERT(GntNeedsReq, rd_gnt_i |-> rd_req_o)
  `IDSCP_ASSERT(NoReadWhileInvPending, rd_gnt_i |-> !inv_pend_q)
  `IDSCP_ASSERT(NoCheckWithFailPending, (fail_ways_i != '0) |-> !inv_pend_q)
  `IDSCP_ASSERT(FailOnlyInLiveCheck, (fail_ways_i != '0) |-> (chk_live_i && chk_q))
  `IDSCP_ASSERT(InvOnlyPendingWays, (inv_we_o & ~inv_ways_q) == '0)
  `IDSCP_ASSERT(GapAtLeastTwo, rd_gnt_i |=> !rd_gnt_i)
  `IDSCP_ASSERT(UrgentNeedsReq, urgent_q |-> req_q)
  `IDSCP_ASSERT(UrgentGranted, (urgent_q && !stop_i) |-> rd_gnt_i)
  `IDSCP_ASSERT(WaitBounded, (rd_req_o && !rd_gnt_i) |-> (wait_q < WaitMax))
  `IDSCP_ASSERT_KNOWN(RdUrgentKnown, rd_urgent_o)
  `IDSCP_ASSERT_KNOWN(RdReqKnown, rd_req_o)
  `IDSCP_ASSERT_KNOWN_IF(RdAddrKnown, {rd_set_o, rd_sub_o}, rd_req_o)
  `IDSCP_ASSERT_KNOWN(InvWeKnown, inv_we_o)

endmodule
