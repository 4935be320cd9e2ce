// Load-store unit data cache arrays.
//
// Tag RAM per way ({parity, valid, tag}) and one data RAM per way and per word of the line
// (39-bit SECDED codes), all idscp_ram_2p. Cycle 0: rd_valid_i reads the tags of every way and
// the addressed word of every way. Cycle 1 (lk_*): tag compare and parity, SECDED decode per
// way, forwarding from the cache write pipeline, way select. A store hit (st_en_i, end of cycle
// 1) or an AMO (amo_en_i, end of its cycle 2) loads the write register; the word is encoded and
// written in the next cycle. Loads of the two cycles in which the RAM does not yet return the
// new word take it from the write register or from the word written in the previous cycle.
// A refill writes the eight words and the tag of one way in one cycle when granted
// (fill_req_i / fill_gnt_o): never together with a write-register write to the same way, an
// invalidation of that way, a sweep or an AMO that has not yet loaded the write register.
// Invalidations (inv_i, end of cycle 1) are written in the next cycle; a lookup whose read could
// not see such a write (read in the cycle of inv_i or of the write) treats those ways as invalid,
// so one upset is found and reported once. The sweep writes every set invalid, one set per cycle,
// after reset and after sweep_start_i. An armed injection inverts bits of the tag word of the
// next refill, or of the next data word written (word 0 of a refill, or a store's word).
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
    output logic [Ways-1:0] lk_way_hit_o,  // valid, parity good, tag equal
    output logic [Ways-1:0] lk_way_valid_o,  // valid and parity good
    output logic [Ways-1:0] lk_tag_perr_o,  // tag parity error
    output logic lk_hit_o,
    output logic lk_hit_way_o,
    output logic [31:0] lk_rdata_o,  // hit way's word, corrected
    output logic lk_ecc_single_o,  // hit way's word: corrected error
    output logic lk_ecc_double_o,  // hit way's word: uncorrectable
    output logic [6:0] lk_syndrome_o,
    // Store hit write, end of cycle 1: merge into the hit way's word
    input logic st_en_i,
    input logic [3:0] st_be_i,
    input logic [31:0] st_wdata_i,  // replicated over the byte lanes
    // AMO write, end of the AMO's cycle 2
    input logic amo_pend_i,  // an AMO is in its cycle 2
    input logic amo_en_i,
    input logic [31:0] amo_addr_i,
    input logic amo_way_i,
    input logic [31:0] amo_data_i,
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
    output logic [Ways-1:0] pf_lk_way_valid_o,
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
    output logic inj_data_done_o
);

  `include "idscp_assert.svh"

  localparam int unsigned TagEntryW = TagW + 2;  // {parity, valid, tag}
  localparam int unsigned WordIdxW = 3;

  `IDSCP_PARAM_CHECK(gen_ways_check, (Ways == 1) || (Ways == 2),
                     "idscp_lsu_dcache: DcacheWays must be 1 or 2")
  `IDSCP_PARAM_CHECK(gen_sets_check, idscp_cfg_pkg::is_pow2(Sets) && (Sets >= 2),
                     "idscp_lsu_dcache: sets must be a power of two, at least 2")
  `IDSCP_PARAM_CHECK(gen_line_check, Cfg.LineBytes == 32,
                     "idscp_lsu_dcache: lines must be 32 bytes")

  typedef struct packed {
    logic [IdxW-1:0]     set;
    logic [WordIdxW-1:0] word;
    logic                way;
    logic [31:0]         data;
  } wr_entry_t;

  typedef enum logic {
    SweepIdle = 1'b0,
    SweepRun  = 1'b1
  } sweep_state_e;

  // ------------------------------------------------------------------------------------------
  // Address fields
  // ------------------------------------------------------------------------------------------
  logic [    IdxW-1:0] rd_set;
  logic [WordIdxW-1:0] rd_word;
  logic [    IdxW-1:0] lk_set;
  logic [WordIdxW-1:0] lk_word;
  logic [    TagW-1:0] lk_tag;

  assign rd_set  = rd_addr_i[LineOffW+:IdxW];
  assign rd_word = rd_addr_i[2+:WordIdxW];
  assign lk_set  = lk_addr_i[LineOffW+:IdxW];
  assign lk_word = lk_addr_i[2+:WordIdxW];
  assign lk_tag  = lk_addr_i[31-:TagW];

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
  logic             wr_prev_valid_q;
  wr_entry_t        wr_q;
  wr_entry_t        wr_d;
  wr_entry_t        wr_prev_q;
  logic      [31:0] st_merged;
  logic      [38:0] wr_code;

  always_comb begin
    for (int unsigned b = 0; b < 4; b++) begin
      st_merged[8*b+:8] = st_be_i[b] ? st_wdata_i[8*b+:8] : lk_rdata_o[8*b+:8];
    end
  end

  always_comb begin
    wr_d       = wr_q;
    wr_valid_d = st_en_i || amo_en_i;
    if (st_en_i) begin
      wr_d.set  = lk_set;
      wr_d.word = lk_word;
      wr_d.way  = lk_hit_way_o;
      wr_d.data = st_merged;
    end else if (amo_en_i) begin
      wr_d.set  = amo_addr_i[LineOffW+:IdxW];
      wr_d.word = amo_addr_i[2+:WordIdxW];
      wr_d.way  = amo_way_i;
      wr_d.data = amo_data_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_valid_q      <= 1'b0;
      wr_prev_valid_q <= 1'b0;
    end else begin
      wr_valid_q      <= wr_valid_d;
      wr_prev_valid_q <= wr_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_valid_d) begin
      wr_q <= wr_d;
    end
    if (wr_valid_q) begin
      wr_prev_q <= wr_q;
    end
  end

  idscp_secded_39_32_enc u_wr_enc (
      .data_i(wr_q.data),
      .code_o(wr_code)
  );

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

  // Invalidations a lookup's RAM read cannot see: the ways invalidated at the end of the current
  // cycle 1 (written in the next cycle, when this read returns the old word) and the ways being
  // written in this cycle. They count as invalid in the lookup's cycle 1: no hit, no parity
  // error, no second event. The set compares use registered sets and the read address; inv_i
  // (late in cycle 1) only enters an AND gate into the register.
  logic [Ways-1:0] rd_inv_ways;
  logic [Ways-1:0] lk_inv_ways_q;

  always_comb begin
    rd_inv_ways = '0;
    if (lk_set == rd_set) begin
      rd_inv_ways = rd_inv_ways | inv_i;
    end
    if (inv_set_q == rd_set) begin
      rd_inv_ways = rd_inv_ways | inv_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lk_inv_ways_q <= '0;
    end else begin
      lk_inv_ways_q <= rd_valid_i ? rd_inv_ways : '0;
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
  logic [     Ways-1:0]       pf_way_hit;
  logic [     Ways-1:0][31:0] way_word;
  logic [     Ways-1:0]       way_single;
  logic [     Ways-1:0]       way_double;
  logic [     Ways-1:0][ 6:0] way_syndrome;

  // ------------------------------------------------------------------------------------------
  // Error injection: performed once per arm; inj_*_done_o is a registered pulse and the array
  // ignores arm until it falls. A bit past the word inverts nothing.
  // ------------------------------------------------------------------------------------------
  logic                       inj_tag_fire;
  logic                       inj_data_fire;
  logic                       inj_tag_used_q;
  logic                       inj_data_used_q;
  logic                       inj_tag_done_q;
  logic                       inj_data_done_q;
  logic [TagEntryW-1:0]       inj_tag_flip;
  logic [    CodeW-1:0]       inj_data_flip;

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

  for (genvar w = 0; w < Ways; w++) begin : gen_way
    logic                            tag_wr_req;
    logic [     IdxW-1:0]            tag_wr_set;
    logic [TagEntryW-1:0]            tag_wr_data;
    logic [TagEntryW-1:0]            tag_rd_data;
    logic                            fill_this_way;
    logic [LineWords-1:0][CodeW-1:0] word_code;
    logic [    CodeW-1:0]            sel_code;
    logic [         31:0]            dec_data;
    logic [          6:0]            dec_syndrome;
    logic                            dec_single;
    logic                            dec_double;
    logic                            fwd_wr;
    logic                            fwd_prev;

    assign fill_this_way = fill_gnt_o && (fill_way_i == 1'(w));

    // Tag write: sweep, then invalidation, then refill.
    always_comb begin
      tag_wr_req  = 1'b0;
      tag_wr_set  = fill_set_i;
      tag_wr_data = {^{1'b1, fill_tag_i}, 1'b1, fill_tag_i};
      if (sweep_busy_o) begin
        tag_wr_req  = 1'b1;
        tag_wr_set  = sweep_set_q;
        tag_wr_data = '0;
      end else if (inv_q[w]) begin
        tag_wr_req  = 1'b1;
        tag_wr_set  = inv_set_q;
        tag_wr_data = '0;
      end else if (fill_this_way) begin
        tag_wr_req = 1'b1;
      end
    end

    assign tag_inv_o[w] = !sweep_busy_o && inv_q[w];

    idscp_ram_2p #(
        .Width(TagEntryW),
        .Depth(Sets)
    ) u_tag_ram (
        .clk_i    (clk_i),
        .rd_req_i (rd_valid_i),
        .rd_addr_i(rd_set),
        .rd_data_o(tag_rd_data),
        .wr_req_i (tag_wr_req),
        .wr_addr_i(tag_wr_set),
        .wr_data_i(tag_wr_data ^ (fill_this_way && !sweep_busy_o && !inv_q[w] ? inj_tag_flip : '0))
    );

    // Shadow copy of the tags, written with the tags, read by the prefetcher's probe.
    logic [TagEntryW-1:0] pf_tag_rd_data;

    idscp_ram_2p #(
        .Width(TagEntryW),
        .Depth(Sets)
    ) u_tag_shadow_ram (
        .clk_i    (clk_i),
        .rd_req_i (pf_rd_valid_i),
        .rd_addr_i(pf_rd_set_i),
        .rd_data_o(pf_tag_rd_data),
        .wr_req_i (tag_wr_req),
        .wr_addr_i(tag_wr_set),
        .wr_data_i(tag_wr_data)
    );

    // A parity error in the shadow copy counts as a valid line: the probe then drops the
    // prefetch, which is always safe.
    assign pf_lk_way_valid_o[w] = pf_tag_rd_data[TagW] || (^pf_tag_rd_data);
    assign pf_way_hit[w]        = (^pf_tag_rd_data) ||
                                  (pf_tag_rd_data[TagW] &&
                                   (pf_tag_rd_data[TagW-1:0] == pf_lk_line_i[LineAddrW-1-:TagW]));

    assign lk_tag_perr_o[w] = (^tag_rd_data) && !lk_inv_ways_q[w];
    assign lk_way_valid_o[w] = tag_rd_data[TagW] && !(^tag_rd_data) && !lk_inv_ways_q[w];
    assign lk_way_hit_o[w] = lk_way_valid_o[w] && (tag_rd_data[TagW-1:0] == lk_tag);

    for (genvar k = 0; k < LineWords; k++) begin : gen_word
      logic             wr_req;
      logic [ IdxW-1:0] wr_set;
      logic [CodeW-1:0] wr_data;
      logic             wr_this_word;

      assign wr_this_word = wr_valid_q && (wr_q.way == 1'(w)) && (wr_q.word == WordIdxW'(k));
      assign wr_req = fill_this_way || wr_this_word;
      assign wr_set = fill_this_way ? fill_set_i : wr_q.set;
      // Injection: word 0 of a refill, else the store's word (a refill has the port first).
      assign wr_data      = fill_this_way ?
                            (fill_data_i[k*CodeW+:CodeW] ^ ((k == 0) ? inj_data_flip : '0)) :
                            (wr_code ^ (fill_gnt_o ? '0 : inj_data_flip));

      idscp_ram_2p #(
          .Width(CodeW),
          .Depth(Sets)
      ) u_data_ram (
          .clk_i    (clk_i),
          .rd_req_i (rd_valid_i && (rd_word == WordIdxW'(k))),
          .rd_addr_i(rd_set),
          .rd_data_o(word_code[k]),
          .wr_req_i (wr_req),
          .wr_addr_i(wr_set),
          .wr_data_i(wr_data)
      );
    end

    assign sel_code = word_code[lk_word];

    idscp_secded_39_32_dec u_dec (
        .code_i      (sel_code),
        .data_o      (dec_data),
        .syndrome_o  (dec_syndrome),
        .err_single_o(dec_single),
        .err_double_o(dec_double)
    );

    // The write register is younger than the word written last cycle.
    assign fwd_wr   = wr_valid_q && (wr_q.way == 1'(w)) && (wr_q.set == lk_set) &&
                      (wr_q.word == lk_word);
    assign fwd_prev = wr_prev_valid_q && (wr_prev_q.way == 1'(w)) &&
                      (wr_prev_q.set == lk_set) && (wr_prev_q.word == lk_word);

    always_comb begin
      way_word[w]     = dec_data;
      way_single[w]   = dec_single;
      way_double[w]   = dec_double;
      way_syndrome[w] = dec_syndrome;
      if (fwd_wr) begin
        way_word[w]   = wr_q.data;
        way_single[w] = 1'b0;
        way_double[w] = 1'b0;
      end else if (fwd_prev) begin
        way_word[w]   = wr_prev_q.data;
        way_single[w] = 1'b0;
        way_double[w] = 1'b0;
      end
    end
  end

  assign tag_inv_set_o = inv_set_q;
  assign pf_lk_hit_o   = |pf_way_hit;

  // ------------------------------------------------------------------------------------------
  // Prefetched-line bits: set by a prefetch refill, cleared by the first demand hit (which
  // then requests the next prefetch) and by every other write of the tag
  // ------------------------------------------------------------------------------------------
  logic [Ways-1:0][Sets-1:0] pf_bit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pf_bit_q <= '0;
    end else begin
      for (int unsigned w = 0; w < Ways; w++) begin
        if (lk_pf_clear_i && (lk_hit_way_o == 1'(w))) begin
          pf_bit_q[w][lk_set] <= 1'b0;
        end
        if (sweep_busy_o) begin
          pf_bit_q[w][sweep_set_q] <= 1'b0;
        end else if (inv_q[w]) begin
          pf_bit_q[w][inv_set_q] <= 1'b0;
        end else if (fill_gnt_o && (fill_way_i == 1'(w))) begin
          pf_bit_q[w][fill_set_i] <= fill_pf_i;
        end
      end
    end
  end

  always_comb begin
    lk_pf_bit_o = 1'b0;
    for (int unsigned w = 0; w < Ways; w++) begin
      if (lk_way_hit_o[w] && pf_bit_q[w][lk_set]) begin
        lk_pf_bit_o = 1'b1;
      end
    end
  end

  // Byte offsets and the bits above the set index are not needed for the arrays.
  logic unused_addr;
  assign unused_addr = ^{rd_addr_i[31:LineOffW+IdxW], rd_addr_i[1:0], lk_addr_i[1:0],
                         amo_addr_i[31:LineOffW+IdxW], amo_addr_i[1:0], pf_lk_line_i[IdxW-1:0]};

  // ------------------------------------------------------------------------------------------
  // Way select
  // ------------------------------------------------------------------------------------------
  assign lk_hit_o = |lk_way_hit_o;
  assign lk_hit_way_o = (Ways == 2) ? lk_way_hit_o[Ways-1] : 1'b0;

  always_comb begin
    lk_rdata_o      = '0;
    lk_ecc_single_o = 1'b0;
    lk_ecc_double_o = 1'b0;
    lk_syndrome_o   = '0;
    for (int unsigned w = 0; w < Ways; w++) begin
      if (lk_way_hit_o[w]) begin
        lk_rdata_o      = lk_rdata_o | way_word[w];
        lk_ecc_single_o = lk_ecc_single_o | way_single[w];
        lk_ecc_double_o = lk_ecc_double_o | way_double[w];
        lk_syndrome_o   = lk_syndrome_o | way_syndrome[w];
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
  `IDSCP_ASSERT(StoreAmoExclusive, !(st_en_i && amo_en_i))
  `IDSCP_ASSERT(StoreNeedsHit, st_en_i |-> lk_hit_o)
  `IDSCP_ASSERT(FillNotWithWrite, !(fill_gnt_o && wr_valid_q && (wr_q.way == fill_way_i)))
  `IDSCP_ASSERT(FillGntNeedsReq, fill_gnt_o |-> fill_req_i)
  // A line is never in two ways: a refill is only allocated after a miss in every way.
  logic lk_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lk_valid_q <= 1'b0;
    end else begin
      lk_valid_q <= rd_valid_i && !sweep_busy_o;
    end
  end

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

endmodule
