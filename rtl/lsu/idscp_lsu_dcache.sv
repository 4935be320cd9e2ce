// Load-store unit data cache arrays.
//
// Per way (idscp_lsu_dcache_way): tag RAM, shadow tags, line-wide data RAM (eight SECDED codes,
// bit write mask). Cycle 0: rd_valid_i reads the tags and the whole line of every way. Cycle 1
// (lk_*): tag compare and parity, SECDED decode of both words of the addressed 8-byte block,
// forwarding from the write pipeline, way select. A store hit (st_en_i, end of cycle 1) or an
// AMO (amo_en_i, end of its cycle 2) loads the write register with the merged block; a store
// whose touched words have an ECC error is dropped there (registered), so st_en_i does not
// wait for the decode. The words are encoded and written in the next cycle through the mask
// (a lookup read before takes them from the write register); the row register holds the hit
// row as that write leaves it, which a read of the row in the write cycle decodes in place of
// the RAM's undefined output. A refill writes a line and its tag in one cycle (fill_req_i /
// fill_gnt_o): never with a write-register write or an invalidation of that way, a sweep, or
// an AMO not yet in the write register. Invalidations (inv_i, end of cycle 1) are written in
// the next cycle. A tag read beside a write of its entry (invalidation, refill, sweep) counts
// that way invalid, so one upset is reported once and no garbage hits. The sweep writes every
// set invalid, one per cycle, after reset and sweep_start_i. One LRU bit per set (flops). An
// injection inverts bits of the next refill's tag, or of the next data word written (word 0 of
// a refill, else the lowest word of a store or AMO). The scrubber (idscp_lsu_dcache_scrub)
// reads in idle lookup cycles, or after its wait bound in place of a request (lk_scr_slot_o).
module idscp_lsu_dcache
  import idscp_lsu_pkg::*;
#(
    parameter idscp_cfg_pkg::idscp_cfg_t Cfg = idscp_cfg_pkg::ServerMain,
    // Derived, do not override
    parameter int unsigned Ways = Cfg.DcacheWays,
    parameter int unsigned Sets = idscp_cfg_pkg::cache_sets(
        Cfg.DcacheBytes, Cfg.DcacheWays, Cfg.LineBytes
    ),
    parameter int unsigned IdxW = $clog2(Sets),
    parameter int unsigned TagW = 32 - IdxW - LineOffW
) (
    input logic clk_i,
    input logic rst_ni,
    // Read, cycle 0
    input logic rd_valid_i,  // read tags and the addressed word
    input logic [31:0] rd_addr_i,
    // Lookup, cycle 1: address of the request stage
    input logic [31:0] lk_addr_i,
    input logic lk_double_i,  // 8-byte access: both words of the block
    output logic [Ways-1:0] lk_way_hit_o,  // valid, parity good, tag equal
    output logic [Ways-1:0] lk_way_valid_o,  // valid and parity good
    output logic [Ways-1:0] lk_tag_perr_o,  // tag parity error
    output logic lk_hit_o,
    output logic lk_hit_way_o,
    output logic [31:0] lk_rdata_o,  // hit way's addressed word, corrected
    output logic [31:0] lk_rdata_hi_o,  // hit way's upper word of the block, corrected
    output logic lk_ecc_single_o,  // accessed word(s): corrected error
    output logic lk_ecc_double_o,  // accessed word(s): uncorrectable
    output logic [6:0] lk_syndrome_o,
    output logic lk_lru_way_o,  // least recently used way of the lookup set
    output logic lk_scr_slot_o,  // register: the scrubber took this request's read (replay)
    // Store hit write, end of cycle 1: merge into the hit way's block
    input logic st_en_i,
    input logic [7:0] st_be_i,  // byte enables within the 8-byte block
    input logic [63:0] st_wdata_i,  // lane-aligned in the block
    // AMO write, end of the AMO's cycle 2
    input logic amo_pend_i,  // an AMO is in its cycle 2
    input logic amo_en_i,
    input logic [31:0] amo_addr_i,
    input logic amo_way_i,
    input logic [31:0] amo_data_i,
    input logic amo_lk_i,  // an AMO hit in its cycle 1: its row is registered
    // Invalidation of ways of the lookup set, end of cycle 1
    input logic [Ways-1:0] inv_i,
    // Refill line write
    input logic fill_req_i,
    input logic [IdxW-1:0] fill_set_i,
    input logic fill_way_i,
    input logic [TagW-1:0] fill_tag_i,
    input logic [LineWords*CodeW-1:0] fill_data_i,  // word k in bits k*39 +: 39
    output logic fill_gnt_o,  // the line is written in this cycle
    input logic fill_pf_i,  // the line was prefetched
    // Prefetch probe of the shadow tags: read in cycle A, compare in cycle B
    input logic pf_rd_valid_i,
    input logic [IdxW-1:0] pf_rd_set_i,
    input logic [LineAddrW-1:0] pf_lk_line_i,  // the probed line, cycle B
    output logic pf_lk_hit_o,
    output logic pf_lk_void_o,  // a tag of the probed set was written in cycle A
    output logic [Ways-1:0] pf_lk_way_valid_o,
    output logic pf_lk_lru_way_o,  // LRU way of the probed set
    // Prefetched-line bits of the lookup
    output logic lk_pf_bit_o,  // the hit line was prefetched and
                               // not yet used
    input logic lk_pf_clear_i,  // clear it, end of cycle 1
    // Tag write events
    output logic [Ways-1:0] tag_inv_o,  // way invalidated in this cycle
    output logic [IdxW-1:0] tag_inv_set_o,  // set of those invalidations
    output logic fill_prev_valid_o,  // a line was written last cycle
    output logic [IdxW-1:0] fill_prev_set_o,
    // Invalidation sweep
    input logic sweep_start_i,
    output logic sweep_busy_o,
    // Error injection (InjDcacheTag, InjDcacheData)
    input idscp_pkg::idscp_err_inj_t inj_tag_i,
    input idscp_pkg::idscp_err_inj_t inj_data_i,
    output logic inj_tag_done_o,
    output logic inj_data_done_o,
    // Background scrubber (system control CACHE_SCRUB_CTRL, registers) and its events
    input logic scrub_en_i,
    input logic [15:0] scrub_interval_i,
    output idscp_pkg::idscp_err_event_t scr_ev_tag_o,
    output idscp_pkg::idscp_err_event_t scr_ev_data_o
);

  `include "idscp_assert.svh"

  localparam int unsigned TagEntryW = TagW + 2;  // {parity, valid, tag}
  localparam int unsigned BlkIdxW = 2;  // 8-byte block within the line
  localparam int unsigned LineCodeW = LineWords * CodeW;

  `IDSCP_PARAM_CHECK(gen_ways_check, (Ways == 1) || (Ways == 2),
                     "idscp_lsu_dcache: DcacheWays must be 1 or 2")
  `IDSCP_PARAM_CHECK(gen_sets_check, idscp_cfg_pkg::is_pow2(Sets) && (Sets >= 2),
                     "idscp_lsu_dcache: sets must be a power of two, at least 2")
  `IDSCP_PARAM_CHECK(gen_line_check, Cfg.LineBytes == 32,
                     "idscp_lsu_dcache: lines must be 32 bytes")

  typedef struct packed {
    logic [IdxW-1:0]    set;
    logic [BlkIdxW-1:0] blk;
    logic               way;
    logic [1:0]         words;  // words of the block written: bit 0 lower, bit 1 upper
    logic [63:0]        data;
  } wr_entry_t;

  typedef enum logic {
    SweepIdle = 1'b0,
    SweepRun  = 1'b1
  } sweep_state_e;

  // ------------------------------------------------------------------------------------------
  // Address fields
  // ------------------------------------------------------------------------------------------
  logic [   IdxW-1:0] rd_set;
  logic [   IdxW-1:0] way_rd_set;  // the lookup's set, else the scrubber's
  logic               way_rd;
  logic               scr_rd_req;
  logic               scr_urgent;  // flop: the scrubber's wait ran out
  logic               scr_slot;  // the scrubber takes the read in this cycle, whatever comes
  logic               lk_rd;  // the request reads the arrays in this cycle
  logic               scr_gnt;  // the scrubber reads the arrays in this cycle
  logic [   IdxW-1:0] scr_rd_set;
  logic [        1:0] scr_rd_blk;
  logic               scr_chk;  // the scrubber checks the read of the last cycle
  logic [   IdxW-1:0] scr_chk_set;
  logic [        1:0] scr_chk_blk;
  logic [   IdxW-1:0] lk_set;
  logic [BlkIdxW-1:0] lk_blk;
  logic [   TagW-1:0] lk_tag;

  assign rd_set     = rd_addr_i[LineOffW+:IdxW];

  // The scrubber takes the read port in a cycle without a lookup read, and in its urgent cycle
  // whatever the request does: scr_slot is an AND of registers, so the request's valid meets
  // it in one gate before the set select. A displaced request replays in its cycle 1.
  assign scr_slot   = scr_rd_req && scr_urgent;
  assign lk_rd      = rd_valid_i && !scr_slot;
  assign scr_gnt    = scr_rd_req && !lk_rd;
  assign way_rd     = lk_rd || scr_gnt;
  assign way_rd_set = lk_rd ? rd_set : scr_rd_set;
  assign lk_set     = lk_addr_i[LineOffW+:IdxW];
  assign lk_blk     = lk_addr_i[BlockOffW+:BlkIdxW];
  assign lk_tag     = lk_addr_i[31-:TagW];

  // ------------------------------------------------------------------------------------------
  // Sweep
  // ------------------------------------------------------------------------------------------
  sweep_state_e            sweep_state_q;
  sweep_state_e            sweep_state_d;
  logic         [IdxW-1:0] sweep_set_q;
  logic         [IdxW-1:0] sweep_set_d;

  always_comb begin
    sweep_state_d = sweep_state_q;
    sweep_set_d   = sweep_set_q;
    unique case (sweep_state_q)
      // SweepIdle: tags are written by refills and invalidations only.
      SweepIdle: begin
        if (sweep_start_i) begin
          sweep_state_d = SweepRun;
          sweep_set_d   = '0;
        end
      end
      // SweepRun: one set of every way written invalid per cycle.
      SweepRun: begin
        if (sweep_start_i) begin
          sweep_set_d = '0;
        end else if (sweep_set_q == IdxW'(Sets - 1)) begin
          sweep_state_d = SweepIdle;
        end else begin
          sweep_set_d = sweep_set_q + 1'b1;
        end
      end
      default: sweep_state_d = SweepRun;
    endcase
  end

  // Reset starts a sweep: the tag RAMs hold no defined value after power-up.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_state_q <= SweepRun;
      sweep_set_q   <= '0;
    end else begin
      sweep_state_q <= sweep_state_d;
      sweep_set_q   <= sweep_set_d;
    end
  end

  assign sweep_busy_o = (sweep_state_q == SweepRun);

  // ------------------------------------------------------------------------------------------
  // Write register (store hits and AMOs) and the word written last cycle
  // ------------------------------------------------------------------------------------------
  logic             wr_valid_q;
  logic             wr_valid_d;
  wr_entry_t        wr_q;
  wr_entry_t        wr_d;
  logic      [63:0] st_merged;
  logic      [38:0] wr_code_lo;
  logic      [38:0] wr_code_hi;
  logic      [63:0] lk_block;  // hit way's block, corrected and forwarded

  always_comb begin
    for (int unsigned b = 0; b < 8; b++) begin
      st_merged[8*b+:8] = st_be_i[b] ? st_wdata_i[8*b+:8] : lk_block[8*b+:8];
    end
  end

  // A store hit whose touched words have an ECC error does not write the cache (the line is
  // invalidated and the store goes to memory through the store buffer); the error flags are
  // late in cycle 1 and only gate the register's valid.
  always_comb begin
    wr_d       = wr_q;
    wr_valid_d = (st_en_i && !lk_ecc_single_o && !lk_ecc_double_o) || amo_en_i;
    if (st_en_i) begin
      wr_d.set   = lk_set;
      wr_d.blk   = lk_blk;
      wr_d.way   = lk_hit_way_o;
      wr_d.words = {|st_be_i[7:4], |st_be_i[3:0]};
      wr_d.data  = st_merged;
    end else if (amo_en_i) begin
      wr_d.set   = amo_addr_i[LineOffW+:IdxW];
      wr_d.blk   = amo_addr_i[BlockOffW+:BlkIdxW];
      wr_d.way   = amo_way_i;
      wr_d.words = amo_addr_i[2] ? 2'b10 : 2'b01;
      wr_d.data  = {2{amo_data_i}};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_valid_q <= 1'b0;
    end else begin
      wr_valid_q <= wr_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (st_en_i || amo_en_i) begin
      wr_q <= wr_d;
    end
  end

  idscp_secded_39_32_enc u_wr_enc_lo (
      .data_i(wr_q.data[31:0]),
      .code_o(wr_code_lo)
  );

  idscp_secded_39_32_enc u_wr_enc_hi (
      .data_i(wr_q.data[63:32]),
      .code_o(wr_code_hi)
  );

  // The codes of the write register and their bit mask in the line (the same for every way).
  logic [LineCodeW-1:0] wr_line_data;
  logic [LineCodeW-1:0] wr_line_mask;
  logic [LineCodeW-1:0] wr_code_flip;  // the write register's lowest written word

  always_comb begin
    wr_line_data = {(LineWords / 2) {wr_code_hi, wr_code_lo}} ^ wr_code_flip;
    wr_line_mask = '0;
    wr_line_mask[{wr_q.blk, 1'b0}*CodeW+:CodeW] = {CodeW{wr_q.words[0]}};
    wr_line_mask[{wr_q.blk, 1'b1}*CodeW+:CodeW] = {CodeW{wr_q.words[1]}};
  end

  // ------------------------------------------------------------------------------------------
  // Row registers: a read of the data row that the write register writes in the same cycle
  // ------------------------------------------------------------------------------------------
  // The RAM output of such a read is undefined, and the read's block need not be the block
  // written. row_base_q holds the hit row of a store hit (end of cycle 1) or an AMO hit (end of
  // its cycle 1; no write of that row comes in its cycle 2) as the RAM holds it before the
  // write; row_wr is that row after the write (the same masked merge the RAM makes, injected
  // bits included), and row_prev_q holds row_wr of the cycle before. coll_q marks, per way, a
  // read that met the write of its row: its cycle 1 decodes row_prev_q. A store hit's own row
  // is the current write's row_wr (the same row written in its cycle 1), else row_prev_q
  // (its read met a write), else the RAM's line. The set compares run on registers and the
  // cycle-0 read set; only the final way select waits for the tag compare, into registers.
  logic [LineCodeW-1:0]                row_base_q;
  logic [LineCodeW-1:0]                row_base_d;
  logic [LineCodeW-1:0]                row_wr;
  logic [LineCodeW-1:0]                row_prev_q;
  logic [     Ways-1:0]                coll_d;
  logic [     Ways-1:0]                coll_q;
  logic [     Ways-1:0][LineCodeW-1:0] way_line;  // per way: the RAM's line
  logic [     Ways-1:0][LineCodeW-1:0] way_row;  // per way: the lookup row as the RAM holds it

  assign row_wr = (row_base_q & ~wr_line_mask) | (wr_line_data & wr_line_mask);

  always_comb begin
    for (int unsigned w = 0; w < Ways; w++) begin
      coll_d[w] = way_rd && wr_valid_q && (wr_q.way == 1'(w)) && (wr_q.set == way_rd_set);
      if (wr_valid_q && (wr_q.way == 1'(w)) && (wr_q.set == lk_set)) begin
        way_row[w] = row_wr;
      end else if (coll_q[w]) begin
        way_row[w] = row_prev_q;
      end else begin
        way_row[w] = way_line[w];
      end
    end
  end

  always_comb begin
    row_base_d = '0;
    for (int unsigned w = 0; w < Ways; w++) begin
      if (lk_way_hit_o[w]) begin
        row_base_d = row_base_d | way_row[w];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      coll_q <= '0;
    end else begin
      coll_q <= coll_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (st_en_i || amo_lk_i) begin
      row_base_q <= row_base_d;
    end
    if (wr_valid_q) begin
      row_prev_q <= row_wr;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Invalidation registers (one per way, written in the cycle after the request)
  // ------------------------------------------------------------------------------------------
  logic [Ways-1:0] inv_q;
  logic [IdxW-1:0] inv_set_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inv_q <= '0;
    end else begin
      inv_q <= inv_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (|inv_i) begin
      inv_set_q <= lk_set;
    end
  end

  // Tag writes a lookup's RAM read cannot see: the ways invalidated at the end of the current
  // cycle 1 (written in the next cycle), and the ways whose entry of the read set is written in
  // this cycle (an invalidation, a refill, the sweep), whose read is undefined. They count as
  // invalid in the lookup's cycle 1: no hit, no parity error, no second event (what is written
  // is an invalid way, or a refilled line whose set write replays the request). The set
  // compares use registers, the refill grant and the read address; inv_i (late in cycle 1)
  // only enters an AND gate into the register.
  logic [Ways-1:0] rd_inv_ways;
  logic [Ways-1:0] lk_inv_ways_q;

  logic [Ways-1:0] scr_lk_skip;  // the scrubber's invalidations of the read set
  logic [IdxW-1:0] fwd_set;  // set and block compared by the write-pipeline forwarding
  logic [BlkIdxW-1:0] fwd_blk;

  // In a scrubber check no lookup is in cycle 1: the check's set and block (registers).
  assign fwd_set = scr_chk ? scr_chk_set : lk_set;
  assign fwd_blk = scr_chk ? scr_chk_blk : lk_blk;

  always_comb begin
    rd_inv_ways = scr_lk_skip;
    if (lk_set == rd_set) begin
      rd_inv_ways = rd_inv_ways | inv_i;
    end
    if (inv_set_q == rd_set) begin
      rd_inv_ways = rd_inv_ways | inv_q;
    end
    for (int unsigned w = 0; w < Ways; w++) begin
      if (fill_gnt_o && (fill_way_i == 1'(w)) && (fill_set_i == rd_set)) begin
        rd_inv_ways[w] = 1'b1;
      end
    end
    if (sweep_busy_o && (sweep_set_q == rd_set)) begin
      rd_inv_ways = '1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lk_inv_ways_q <= '0;
    end else begin
      lk_inv_ways_q <= lk_rd ? rd_inv_ways : '0;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Refill write grant
  // ------------------------------------------------------------------------------------------
  logic fill_way_inv;
  logic fill_way_wr;

  assign fill_way_inv = (Ways == 1) ? inv_q[0] : inv_q[fill_way_i];
  assign fill_way_wr  = wr_valid_q && (wr_q.way == fill_way_i);
  assign fill_gnt_o   = fill_req_i && !sweep_busy_o && !fill_way_inv && !fill_way_wr && !amo_pend_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_prev_valid_o <= 1'b0;
    end else begin
      fill_prev_valid_o <= fill_gnt_o;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fill_gnt_o) begin
      fill_prev_set_o <= fill_set_i;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Arrays and per-way lookup
  // ------------------------------------------------------------------------------------------
  logic [     Ways-1:0]                 pf_way_hit;
  logic [     Ways-1:0][     1:0][31:0] way_word;  // per way: lower and upper word of the block
  logic [     Ways-1:0][     1:0]       way_single;
  logic [     Ways-1:0][     1:0]       way_double;
  logic [     Ways-1:0][     1:0][ 6:0] way_syndrome;
  logic [     Ways-1:0][TagW-1:0]       way_tag;
  logic [     Ways-1:0]                 scr_inv_free;
  logic [     Ways-1:0]                 scr_inv_drop;
  logic [     Ways-1:0]                 scr_inv_we;
  logic [     IdxW-1:0]                 scr_inv_set;

  // ------------------------------------------------------------------------------------------
  // Error injection: performed once per arm; inj_*_done_o is a registered pulse and the array
  // ignores arm until it falls. A bit past the word inverts nothing.
  // ------------------------------------------------------------------------------------------
  logic                                 inj_tag_fire;
  logic                                 inj_data_fire;
  logic                                 inj_tag_used_q;
  logic                                 inj_data_used_q;
  logic                                 inj_tag_done_q;
  logic                                 inj_data_done_q;
  logic [TagEntryW-1:0]                 inj_tag_flip;
  logic [    CodeW-1:0]                 inj_data_flip;
  logic [LineCodeW-1:0]                 fill_code_flip;  // a refill's line: word 0

  assign inj_tag_fire  = inj_tag_i.arm && !inj_tag_used_q && fill_gnt_o;
  assign inj_data_fire = inj_data_i.arm && !inj_data_used_q && (fill_gnt_o || wr_valid_q);

  always_comb begin
    inj_tag_flip  = '0;
    inj_data_flip = '0;
    for (int unsigned i = 0; i < TagEntryW; i++) begin
      if (inj_tag_fire && ((32'(inj_tag_i.bit_a) == i) ||
                           (inj_tag_i.double_err && (32'(inj_tag_i.bit_b) == i)))) begin
        inj_tag_flip[i] = 1'b1;
      end
    end
    for (int unsigned i = 0; i < CodeW; i++) begin
      if (inj_data_fire && ((32'(inj_data_i.bit_a) == i) ||
                            (inj_data_i.double_err && (32'(inj_data_i.bit_b) == i)))) begin
        inj_data_flip[i] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inj_tag_used_q  <= 1'b0;
      inj_data_used_q <= 1'b0;
      inj_tag_done_q  <= 1'b0;
      inj_data_done_q <= 1'b0;
    end else begin
      inj_tag_done_q  <= inj_tag_fire;
      inj_data_done_q <= inj_data_fire;
      inj_tag_used_q  <= inj_tag_i.arm && (inj_tag_used_q || inj_tag_fire);
      inj_data_used_q <= inj_data_i.arm && (inj_data_used_q || inj_data_fire);
    end
  end

  assign inj_tag_done_o  = inj_tag_done_q;
  assign inj_data_done_o = inj_data_done_q;

  // A refill has the port first: the store's word is flipped only when no refill writes.
  always_comb begin
    fill_code_flip = '0;
    wr_code_flip = '0;
    fill_code_flip[CodeW-1:0] = inj_data_flip;
    if (!fill_gnt_o) begin
      wr_code_flip[{wr_q.blk, !wr_q.words[0]}*CodeW+:CodeW] = inj_data_flip;
    end
  end

  logic [Ways-1:0] pf_bit;  // prefetched bit of the lookup set, per way
  logic [Ways-1:0] pf_tag_coll;  // the probe's shadow read meets a tag write of its set

  for (genvar w = 0; w < Ways; w++) begin : gen_way
    logic                 tag_wr_req;
    logic [     IdxW-1:0] tag_wr_set;
    logic [TagEntryW-1:0] tag_wr_data;
    logic                 tag_wr_pf;
    logic                 fill_this_way;
    logic                 wr_this_way;
    logic [LineCodeW-1:0] data_wr_data;
    logic [LineCodeW-1:0] data_wr_mask;
    logic                 fwd_wr_blk;
    logic                 scr_inv_this_way;

    assign fill_this_way = fill_gnt_o && (fill_way_i == 1'(w));
    assign wr_this_way   = wr_valid_q && (wr_q.way == 1'(w));

    // Tag write: sweep, then invalidation, then refill.
    always_comb begin
      tag_wr_req  = 1'b0;
      tag_wr_set  = fill_set_i;
      tag_wr_data = {^{1'b1, fill_tag_i}, 1'b1, fill_tag_i};
      tag_wr_pf   = fill_pf_i;
      if (sweep_busy_o) begin
        tag_wr_req  = 1'b1;
        tag_wr_set  = sweep_set_q;
        tag_wr_data = '0;
        tag_wr_pf   = 1'b0;
      end else if (inv_q[w]) begin
        tag_wr_req  = 1'b1;
        tag_wr_set  = inv_set_q;
        tag_wr_data = '0;
        tag_wr_pf   = 1'b0;
      end else if (fill_this_way) begin
        tag_wr_req = 1'b1;
      end else if (scr_inv_this_way) begin
        tag_wr_req  = 1'b1;
        tag_wr_set  = scr_inv_set;
        tag_wr_data = '0;
        tag_wr_pf   = 1'b0;
      end
    end

    // The scrubber's invalidation has the lowest priority; it is written only in a cycle
    // without a lookup invalidation, so the cycle's invalidations share one set.
    assign scr_inv_free[w] = !sweep_busy_o && (inv_q == '0) && !fill_this_way;
    assign scr_inv_drop[w] = fill_this_way && (fill_set_i == scr_inv_set);
    assign scr_inv_this_way = scr_inv_we[w];

    assign tag_inv_o[w] = !sweep_busy_o && (inv_q[w] || scr_inv_we[w]);

    // The shadow copy is written with the tags: a probe read of a set written in cycle A is
    // undefined, and the probe is void (the prefetch is dropped, which is always safe).
    assign pf_tag_coll[w] = tag_wr_req && (tag_wr_set == pf_rd_set_i);

    // Data write: a refill writes all eight codes, the write register the codes of the words it
    // holds (bit mask).
    always_comb begin
      if (fill_this_way) begin
        data_wr_data = fill_data_i ^ fill_code_flip;
        data_wr_mask = '1;
      end else begin
        data_wr_data = wr_line_data;
        data_wr_mask = wr_line_mask;
      end
    end

    // Forwarding of the write register, same way, set and block, for a lookup and for a
    // scrubber check alike (a check takes the set and block of its read): the words a store or
    // AMO writes are fresh codes, so a check is never dropped for them. A read of the row in
    // its write cycle decodes the row register (coll_q), so no store or AMO write drops it.
    assign fwd_wr_blk = wr_valid_q && (wr_q.way == 1'(w)) && (wr_q.set == fwd_set) &&
                        (wr_q.blk == fwd_blk);

    idscp_lsu_dcache_way #(
        .Sets(Sets)
    ) u_way (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .rd_valid_i    (way_rd),
        .rd_set_i      (way_rd_set),
        .tag_wr_req_i  (tag_wr_req),
        .tag_wr_set_i  (tag_wr_set),
        .tag_wr_data_i (tag_wr_data),
        .tag_inj_flip_i((fill_this_way && !sweep_busy_o && !inv_q[w]) ? inj_tag_flip : '0),
        .tag_wr_pf_i   (tag_wr_pf),
        .data_wr_req_i (fill_this_way || wr_this_way),
        .data_wr_set_i (fill_this_way ? fill_set_i : wr_q.set),
        .data_wr_data_i(data_wr_data),
        .data_wr_mask_i(data_wr_mask),
        .pf_rd_valid_i (pf_rd_valid_i),
        .pf_rd_set_i   (pf_rd_set_i),
        .pf_lk_tag_i   (pf_lk_line_i[LineAddrW-1-:TagW]),
        .pf_way_valid_o(pf_lk_way_valid_o[w]),
        .pf_way_hit_o  (pf_way_hit[w]),
        .lk_set_i      (lk_set),
        .lk_tag_i      (lk_tag),
        .lk_blk_i      (scr_chk ? scr_chk_blk : lk_blk),
        .lk_inv_i      (lk_inv_ways_q[w]),
        .lk_tag_perr_o (lk_tag_perr_o[w]),
        .lk_tag_o      (way_tag[w]),
        .lk_way_valid_o(lk_way_valid_o[w]),
        .lk_way_hit_o  (lk_way_hit_o[w]),
        .lk_pf_bit_o   (pf_bit[w]),
        .pf_clear_i    (lk_pf_clear_i && (lk_hit_way_o == 1'(w))),
        .fwd_wr_i      ({2{fwd_wr_blk}} & wr_q.words),
        .fwd_wr_data_i (wr_q.data),
        .lk_row_fwd_i  (coll_q[w]),
        .lk_row_i      (row_prev_q),
        .line_o        (way_line[w]),
        .word_o        (way_word[w]),
        .single_o      (way_single[w]),
        .double_o      (way_double[w]),
        .syndrome_o    (way_syndrome[w])
    );
  end

  assign tag_inv_set_o = (inv_q != '0) ? inv_set_q : scr_inv_set;
  assign pf_lk_hit_o   = |pf_way_hit;

  logic pf_void_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pf_void_q <= 1'b0;
    end else begin
      pf_void_q <= pf_rd_valid_i && (pf_tag_coll != '0);
    end
  end

  assign pf_lk_void_o = pf_void_q;

  // The hit line was prefetched and not yet used.
  assign lk_pf_bit_o  = |(lk_way_hit_o & pf_bit);

  // Byte offsets and the bits above the set index are not needed for the arrays.
  logic unused_addr;
  assign unused_addr = ^{rd_addr_i[31:LineOffW+IdxW], rd_addr_i[LineOffW-1:0], lk_addr_i[1:0],
                         amo_addr_i[31:LineOffW+IdxW], amo_addr_i[1:0]};

  // ------------------------------------------------------------------------------------------
  // Background scrubber
  // ------------------------------------------------------------------------------------------
  // A way of the scrubber's set whose tag entry or line is written in the read or the check
  // cycle (a refill's line write, a lookup's invalidation) is not checked in that read: its RAM
  // words are undefined or older than the array, and what is written is new (a refilled line,
  // an invalid way), so the read counts for it. The other ways are checked, and the read is
  // not repeated. Store and AMO writes reach the check through the write register's forwarding
  // and the row register. Only the sweep and the scrubber's own invalidation drop a read. All
  // are registers or the refill grant, so the compares run early; they only enter the
  // scrubber's registers.
  function automatic logic [Ways-1:0] ways_written(logic [IdxW-1:0] set);
    logic [Ways-1:0] ways;
    ways = '0;
    for (int unsigned w = 0; w < Ways; w++) begin
      ways[w] = (fill_gnt_o && (fill_way_i == 1'(w)) && (fill_set_i == set)) ||
                (inv_q[w] && (inv_set_q == set));
    end
    return ways;
  endfunction

  logic read_dropped;

  assign read_dropped = (scr_inv_we != '0) || sweep_busy_o;

  idscp_lsu_dcache_scrub #(
      .Ways(Ways),
      .Sets(Sets)
  ) u_scrub (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .scrub_en_i     (scrub_en_i),
      .interval_i     (scrub_interval_i),
      .sweep_i        (sweep_busy_o),
      .rd_req_o       (scr_rd_req),
      .rd_set_o       (scr_rd_set),
      .rd_blk_o       (scr_rd_blk),
      .rd_urgent_o    (scr_urgent),
      .rd_gnt_i       (scr_gnt),
      .rd_conflict_i  (read_dropped),
      .rd_skip_ways_i (ways_written(scr_rd_set)),
      .chk_valid_o    (scr_chk),
      .chk_set_o      (scr_chk_set),
      .chk_blk_o      (scr_chk_blk),
      .chk_conflict_i (read_dropped),
      .chk_skip_ways_i(ways_written(scr_chk_set)),
      .tag_perr_i     (lk_tag_perr_o),
      .way_valid_i    (lk_way_valid_o),
      .tag_i          (way_tag),
      .single_i       (way_single),
      .double_i       (way_double),
      .syndrome_i     (way_syndrome),
      .ev_tag_o       (scr_ev_tag_o),
      .ev_data_o      (scr_ev_data_o),
      .inv_free_i     (scr_inv_free),
      .inv_drop_i     (scr_inv_drop),
      .inv_we_o       (scr_inv_we),
      .inv_set_o      (scr_inv_set),
      .lk_set_i       (rd_set),
      .lk_skip_ways_o (scr_lk_skip)
  );

  // The block index of the scrubber's read is used in its check cycle only.
  logic unused_scr_blk;
  assign unused_scr_blk = ^scr_rd_blk;

  // ------------------------------------------------------------------------------------------
  // Way select
  // ------------------------------------------------------------------------------------------
  // A lookup of this cycle (read in cycle 0 outside a sweep), and a request whose read the
  // scrubber's urgent slot took (no lookup: it replays).
  logic lk_valid_q;
  logic lk_scr_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lk_valid_q    <= 1'b0;
      lk_scr_slot_q <= 1'b0;
    end else begin
      lk_valid_q    <= lk_rd && !sweep_busy_o;
      lk_scr_slot_q <= rd_valid_i && scr_slot;
    end
  end

  assign lk_scr_slot_o = lk_scr_slot_q;

  assign lk_hit_o = |lk_way_hit_o;
  assign lk_hit_way_o = (Ways == 2) ? lk_way_hit_o[Ways-1] : 1'b0;

  // The accessed words: both for an 8-byte access, else the word of address bit 2.
  logic [1:0] acc_words;

  assign acc_words = lk_double_i ? 2'b11 : (lk_addr_i[2] ? 2'b10 : 2'b01);

  always_comb begin
    lk_block        = '0;
    lk_ecc_single_o = 1'b0;
    lk_ecc_double_o = 1'b0;
    lk_syndrome_o   = '0;
    for (int unsigned w = 0; w < Ways; w++) begin
      if (lk_way_hit_o[w]) begin
        lk_block = lk_block | {way_word[w][1], way_word[w][0]};
        for (int unsigned k = 0; k < 2; k++) begin
          if (acc_words[k]) begin
            lk_ecc_single_o = lk_ecc_single_o | way_single[w][k];
            lk_ecc_double_o = lk_ecc_double_o | way_double[w][k];
          end
        end
        // The syndrome of the lower accessed word with an error, else of the upper.
        if (acc_words[0] && (way_single[w][0] || way_double[w][0])) begin
          lk_syndrome_o = lk_syndrome_o | way_syndrome[w][0];
        end else if (acc_words[1]) begin
          lk_syndrome_o = lk_syndrome_o | way_syndrome[w][1];
        end
      end
    end
  end

  assign lk_rdata_o    = lk_addr_i[2] ? lk_block[63:32] : lk_block[31:0];
  assign lk_rdata_hi_o = lk_block[63:32];

  // LRU bits, one per set (two ways), pointing at the way to replace next: a lookup hit or a
  // refill of a way makes the other way LRU (the refill's update wins on one set).
  if (Ways == 2) begin : gen_lru
    logic [Sets-1:0] lru_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        lru_q <= '0;
      end else begin
        if (lk_valid_q && lk_hit_o) begin
          lru_q[lk_set] <= !lk_hit_way_o;
        end
        if (fill_gnt_o) begin
          lru_q[fill_set_i] <= !fill_way_i;
        end
      end
    end
    assign lk_lru_way_o    = lru_q[lk_set];
    assign pf_lk_lru_way_o = lru_q[pf_lk_line_i[IdxW-1:0]];
  end else begin : gen_no_lru
    assign lk_lru_way_o    = 1'b0;
    assign pf_lk_lru_way_o = 1'b0;
    logic unused_lru;
    assign unused_lru = ^pf_lk_line_i[IdxW-1:0];
  end

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
  `IDSCP_ASSERT(StoreAmoExclusive, !(st_en_i && amo_en_i))
  `IDSCP_ASSERT(StoreNeedsHit, st_en_i |-> lk_hit_o)
  `IDSCP_ASSERT(FillNotWithWrite, !(fill_gnt_o && wr_valid_q && (wr_q.way == fill_way_i)))
  `IDSCP_ASSERT(FillGntNeedsReq, fill_gnt_o |-> fill_req_i)
  // The row register of an AMO is taken in its cycle 1 and written in its cycle 3: no write
  // comes between, and no store hit or other AMO takes the register meanwhile.
  `IDSCP_ASSERT(AmoRowNoWriteBetween, amo_lk_i |=> !wr_valid_q)
  `IDSCP_ASSERT(AmoRowKept, amo_pend_i |-> !(st_en_i || amo_lk_i))
  `IDSCP_ASSERT(AmoRowNeedsHit, amo_lk_i |-> lk_hit_o)
  `IDSCP_ASSERT(AmoWriteHasRow, amo_en_i |-> $past(amo_lk_i))
  // A line is never in two ways: a refill is only allocated after a miss in every way.
  `IDSCP_ASSERT(OneWayHits, lk_valid_q |-> $onehot0(lk_way_hit_o))
  `IDSCP_ASSERT_KNOWN(SweepBusyKnown, sweep_busy_o)
  `IDSCP_ASSERT_KNOWN(FillGntKnown, fill_gnt_o)
  `IDSCP_ASSERT_KNOWN(TagInvKnown, tag_inv_o)
  `IDSCP_ASSERT_KNOWN(InjDoneKnown, {inj_tag_done_o, inj_data_done_o})
  // One upset, one event: no parity error is found in a way whose invalidation the lookup's read
  // could not see.
  for (genvar gw = 0; gw < Ways; gw++) begin : gen_inv_assert
    `IDSCP_ASSERT(NoPerrOnPendingInv, lk_inv_ways_q[gw] |-> !lk_tag_perr_o[gw])
  end
  `IDSCP_ASSERT_KNOWN(FillPrevKnown, fill_prev_valid_o)
  // The scrubber never shares the read port or the check cycle with a lookup, and never takes
  // a tag write port from the sweep, an invalidation of a lookup or a refill.
  `IDSCP_ASSERT(ScrubNotWithLookup, scr_gnt |-> !lk_rd)
  // The urgent cycle outside a sweep is a scrubber read, whatever the request does.
  `IDSCP_ASSERT(ScrubUrgentReads, (scr_urgent && !sweep_busy_o) |-> scr_gnt)
  `IDSCP_ASSERT(ScrubSlotNoLookup, lk_scr_slot_q |-> !lk_valid_q)
  `IDSCP_ASSERT_KNOWN(ScrubSlotKnown, lk_scr_slot_o)
  `IDSCP_ASSERT(ScrubCheckNotWithLookup, scr_chk |-> !lk_valid_q)
  `IDSCP_ASSERT(ScrubInvLowest, (scr_inv_we & ~scr_inv_free) == '0)

endmodule
