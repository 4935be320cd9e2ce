// Instruction cache background scrubber.
//
// Walks the cache in 4 * Sets reads: read k checks the metadata word of set k / 4 in every way
// and the 8-byte data word k % 4 of every valid way. rd_req_o comes from a register; the read
// is taken (rd_gnt_i) in a cycle without a lookup read, or when rd_urgent_o (a flop: MaxWait
// denied cycles) holds the lookup port. The next request comes at least max(interval_i, 2)
// cycles after a taken read. Check stage, the
// cycle after the read: a tag parity error of a way, or a data parity error of a valid way
// with a good tag, gives one registered event per port through the cache (ev_tag_o, ev_data_o,
// SevCorrectable, requester SrcScrub) and an invalidation of the failing ways; the position then
// stays, so the next read repeats it after the invalidation. Ways a refill engine fills and
// ways whose lookup invalidation the read could not see (rd_skip_ways_i) are not checked. The
// invalidation waits in inv_pend_q at the lowest priority of each way's metadata write port
// (inv_we_o when inv_free_i) and is dropped for a way that a refill engine writes at that set
// (inv_drop_i) or by the invalidation walk. No read is requested while an invalidation waits.
// lk_skip_ways_o: ways of lk_set_i that a lookup read in this cycle must treat as invalid
// (failing ways of this cycle's check, waiting invalidations). Position, gap timer, request and
// the waiting invalidation: idscp_cache_scrub_seq, shared with the data-cache scrubber.
module idscp_icache_scrub
  import idscp_pkg::*;
  import idscp_icache_pkg::*;
#(
    parameter int unsigned Ways = 2,
    parameter int unsigned Sets = 256,
    parameter int unsigned TagW = 18,
    // Derived, do not override
    parameter int unsigned IdxW = $clog2(Sets),
    parameter int unsigned WayW = (Ways > 1) ? $clog2(Ways) : 1
) (
    input logic clk_i,
    input logic rst_ni,
    // Configuration (system control registers)
    input logic scrub_en_i,
    input logic [15:0] interval_i,
    input logic walk_i,  // invalidation walk runs
    // Read port: lowest priority
    output logic rd_req_o,  // from a register
    output logic [IdxW-1:0] rd_set_o,
    output logic [WordSelW-1:0] rd_word_o,
    output logic rd_urgent_o,  // from a flop: hold the lookup port, take the read
    input logic rd_gnt_i,  // the read is taken in this cycle
    input logic [Ways-1:0] rd_skip_ways_i,  // lookup invalidations unseen
    // Check stage: the RAM outputs of the read of the last cycle
    input logic [Ways-1:0] tag_valid_i,
    input logic [Ways-1:0][TagW-1:0] tag_i,
    input logic [Ways-1:0] tag_perr_i,
    input logic [Ways-1:0][DataParW-1:0] data_perr_i,
    output logic chk_valid_o,  // a check in this cycle
    output logic [IdxW-1:0] chk_set_o,
    input logic [Ways-1:0] chk_filling_i,  // ways refill engines fill
    output idscp_err_event_t ev_tag_o,  // to the event registers
    output idscp_err_event_t ev_data_o,
    // Invalidation of the failing ways
    input logic [Ways-1:0] inv_free_i,  // way's write port is free
    input logic [Ways-1:0] inv_drop_i,  // an engine writes the set
    output logic [Ways-1:0] inv_we_o,
    output logic [IdxW-1:0] inv_set_o,
    // Lookup side: ways of a lookup's set that count as invalid
    input logic [IdxW-1:0] lk_set_i,
    output logic [Ways-1:0] lk_skip_ways_o
);

  `include "idscp_assert.svh"

  localparam int unsigned TagLsb = LineOffW + IdxW;

  `IDSCP_PARAM_CHECK(gen_ways_check, (Ways == 1) || (Ways == 2),
                     "idscp_icache_scrub: Ways must be 1 or 2")
  `IDSCP_PARAM_CHECK(gen_tag_check, TagW == 31 - TagLsb,
                     "idscp_icache_scrub: TagW does not match the set count")

  // ------------------------------------------------------------------------------------------
  // Position, gap timer, request and the waiting invalidation (idscp_cache_scrub_seq)
  // ------------------------------------------------------------------------------------------
  logic                chk_q;  // the read of the last cycle is checked now
  logic [    IdxW-1:0] chk_set;
  logic [WordSelW-1:0] chk_word;
  logic [    Ways-1:0] chk_skip_q;  // lookup invalidations the read could not see
  logic [    Ways-1:0] fail_ways;
  logic                chk_live;

  idscp_cache_scrub_seq #(
      .Ways(Ways),
      .IdxW(IdxW),
      .SubW(WordSelW)
  ) u_seq (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .scrub_en_i    (scrub_en_i),
      .interval_i    (interval_i),
      .stop_i        (walk_i),
      .rd_req_o      (rd_req_o),
      .rd_set_o      (rd_set_o),
      .rd_sub_o      (rd_word_o),
      .rd_urgent_o   (rd_urgent_o),
      .rd_gnt_i      (rd_gnt_i),
      .chk_q_o       (chk_q),
      .chk_set_o     (chk_set),
      .chk_sub_o     (chk_word),
      .chk_live_i    (chk_live),
      .fail_ways_i   (fail_ways),
      .inv_free_i    (inv_free_i),
      .inv_drop_i    (inv_drop_i),
      .inv_we_o      (inv_we_o),
      .inv_set_o     (inv_set_o),
      .lk_set_i      (lk_set_i),
      .lk_skip_ways_o(lk_skip_ways_o)
  );

  always_ff @(posedge clk_i) begin
    if (rd_gnt_i) begin
      chk_skip_q <= rd_skip_ways_i;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Check stage
  // ------------------------------------------------------------------------------------------
  logic [Ways-1:0] tag_fail;
  logic [Ways-1:0] data_fail;
  logic [Ways-1:0] data_first;  // the lowest way with a data error
  logic [WayW-1:0] data_way;
  logic [WayW-1:0] tag_way;  // the lowest way with a tag error

  assign chk_live = chk_q && !walk_i;

  always_comb begin
    tag_fail   = '0;
    data_fail  = '0;
    data_first = '0;
    data_way   = '0;
    tag_way    = '0;
    for (int unsigned w = 0; w < Ways; w++) begin
      if (chk_live && !chk_skip_q[w] && !chk_filling_i[w]) begin
        tag_fail[w]  = tag_perr_i[w];
        data_fail[w] = tag_valid_i[w] && !tag_perr_i[w] && (|data_perr_i[w]);
      end
    end
    for (int w = Ways - 1; w >= 0; w--) begin
      if (tag_fail[w]) begin
        tag_way = WayW'(w);
      end
      if (data_fail[w]) begin
        data_way = WayW'(w);
      end
    end
    if (|data_fail) begin
      data_first[data_way] = 1'b1;
    end
  end

  // A second failing way of a data check is found by the repeated read.
  assign fail_ways   = tag_fail | data_first;

  assign chk_valid_o = chk_q;
  assign chk_set_o   = chk_set;

  always_comb begin
    ev_tag_o                 = ErrEventNone;
    ev_tag_o.valid           = |tag_fail;
    ev_tag_o.src             = ErrSrcIcacheTag;
    ev_tag_o.sev             = SevCorrectable;
    ev_tag_o.addr            = PhysAddrW'({1'b1, tag_i[tag_way], chk_set, LineOffW'(0)});
    ev_tag_o.syndrome        = 8'(tag_fail);
    ev_tag_o.requester.kind  = SrcScrub;
    ev_tag_o.requester.hart  = '0;
    ev_data_o                = ErrEventNone;
    ev_data_o.valid          = |data_fail;
    ev_data_o.src            = ErrSrcIcacheData;
    ev_data_o.sev            = SevCorrectable;
    ev_data_o.addr           = PhysAddrW'({1'b1, tag_i[data_way], chk_set, chk_word, 3'b000});
    ev_data_o.syndrome       = {3'b000, 1'(data_way), 2'b00, data_perr_i[data_way]};
    ev_data_o.requester.kind = SrcScrub;
    ev_data_o.requester.hart = '0;
  end

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
  `IDSCP_ASSERT_KNOWN(EvValidKnown, {ev_tag_o.valid, ev_data_o.valid})
  `IDSCP_ASSERT_KNOWN_IF(EvTagKnown, ev_tag_o, ev_tag_o.valid)
  `IDSCP_ASSERT_KNOWN_IF(EvDataKnown, ev_data_o, ev_data_o.valid)

endmodule
