// Instruction cache of the compute core.
//
// Caches the memory window in Cfg.IcacheWays ways of 32-byte lines with parity on tags and on
// each 32-bit half of the data; passes ITCM-region fetches to the TCM port uncached through
// per-hart entries (idscp_icache_itcm); answers fetches from any other region with err. C0: a
// request is accepted when valid and ready (low in the walk and the scrubber's urgent cycle).
// C1 (one cycle after acceptance): tag compare, parity check, way select and the response;
// hit = 0 when the fetch was not served (miss, line or engine busy, set's ways all refilling,
// ITCM word not served, walk), followed by one ic_wake_o pulse for the hart (idscp_icache_wake),
// never in the response cycle, once the hart may retry. A miss allocates the hart's refill
// engine (idscp_icache_refill) into the first invalid way, else the least recently used one
// (one bit per set), among the ways of the set no other refill fills; other harts keep hitting.
// A parity error invalidates the way, answers as a miss and raises a correctable event on err_o
// (registered); a lookup that read the set before that invalidation landed treats the way as
// invalid, so one upset gives one event per array (idscp_icache_wport, which also arbitrates
// each way's metadata write port). inv_req_i walks every set (inv_busy_o; also after reset).
// hart_cancel_i[h] (level) answers the hart hit = 0 without a wake or access and drops or
// orphans its refill; hart_idle_o[h]: nothing of the hart pending. inj_i inverts bits of the
// next tag validation or refill data word written. The background scrubber (idscp_icache_scrub)
// reads in idle lookup cycles, or after its wait bound in one cycle with ready low.
module idscp_icache
  import idscp_pkg::*;
  import idscp_cmp_pkg::*;
  import idscp_axi_pkg::*;
  import idscp_icache_pkg::*;
#(
    parameter idscp_cfg_pkg::idscp_cfg_t Cfg = idscp_cfg_pkg::ServerMain,
    // Derived, do not override
    parameter int unsigned NumHarts = Cfg.NumHarts
) (
    input logic clk_i,
    input logic rst_ni,
    // Front end
    input logic ic_req_valid_i,
    output logic ic_req_ready_o,
    input ic_req_t ic_req_i,
    output logic ic_rsp_valid_o,  // one cycle after acceptance
    output ic_rsp_t ic_rsp_o,
    output logic [NumHarts-1:0] ic_wake_o,  // the hart may retry after hit = 0
    // Hart control (hart run controller)
    input logic [NumHarts-1:0] hart_cancel_i,  // level: drop the hart's state
    output logic [NumHarts-1:0] hart_idle_o,  // nothing of the hart pending
    // Invalidation (FENCE.I, system control)
    input logic inv_req_i,  // pulse: invalidate every line
    output logic inv_busy_o,
    // TCM requester (ITCM fetches)
    output logic tcm_req_valid_o,
    input logic tcm_req_ready_i,
    output idscp_tcm_req_t tcm_req_o,
    input logic tcm_rsp_valid_i,
    input idscp_tcm_rsp_t tcm_rsp_i,
    // AXI4 client (refills)
    output axi_mgr_req_t axi_req_o,
    input axi_mgr_rsp_t axi_rsp_i,
    // Background scrubber (system control CACHE_SCRUB_CTRL, registers)
    input logic scrub_en_i,
    input logic [15:0] scrub_interval_i,
    // Error injection (InjIcacheTag, InjIcacheData) and errors (IcacheErr* indices)
    input idscp_err_inj_t inj_i[IcacheNumInj],
    output logic inj_done_o[IcacheNumInj],
    output idscp_err_event_t err_o[IcacheNumErr]
);

  `include "idscp_assert.svh"

  localparam int unsigned Ways = Cfg.IcacheWays;
  localparam int unsigned Sets = idscp_cfg_pkg::cache_sets(
      Cfg.IcacheBytes, Cfg.IcacheWays, Cfg.LineBytes
  );
  localparam int unsigned IdxW = $clog2(Sets);
  localparam int unsigned TagLsb = LineOffW + IdxW;
  localparam int unsigned TagW = 31 - TagLsb;  // bit 31 is 1 for every cached line
  localparam int unsigned WayW = (Ways > 1) ? $clog2(Ways) : 1;
  localparam int unsigned HartSelW = (NumHarts > 1) ? $clog2(NumHarts) : 1;
  localparam logic [IdxW-1:0] LastSet = IdxW'(Sets - 1);

  `IDSCP_PARAM_CHECK(gen_cfg_check, idscp_cfg_pkg::cfg_is_legal(Cfg),
                     "idscp_icache: illegal configuration")
  `IDSCP_PARAM_CHECK(gen_harts_check, NumHarts == Cfg.NumHarts,
                     "idscp_icache: NumHarts is derived and must not be overridden")
  `IDSCP_PARAM_CHECK(gen_geom_check, (Cfg.LineBytes == 32) && (Sets >= 2) && idscp_cfg_pkg::is_pow2(
                     Sets), "idscp_icache: 32-byte lines and a power-of-two set count of 2 or more")

  // ------------------------------------------------------------------------------------------
  // Invalidation walk (also after reset)
  // ------------------------------------------------------------------------------------------
  logic            walk_active_q;
  logic            walk_active_d;
  logic [IdxW-1:0] walk_idx_q;
  logic [IdxW-1:0] walk_idx_d;

  always_comb begin
    walk_active_d = walk_active_q;
    walk_idx_d    = walk_idx_q;
    if (walk_active_q) begin
      walk_idx_d = walk_idx_q + 1'b1;
      if (walk_idx_q == LastSet) begin
        walk_active_d = 1'b0;
      end
    end else if (inv_req_i) begin
      walk_active_d = 1'b1;
      walk_idx_d    = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_active_q <= 1'b1;
      walk_idx_q    <= '0;
    end else begin
      walk_active_q <= walk_active_d;
      walk_idx_q    <= walk_idx_d;
    end
  end

  assign inv_busy_o = inv_req_i || walk_active_q;

  // ------------------------------------------------------------------------------------------
  // C0: accept, region decode, RAM read or TCM request
  // ------------------------------------------------------------------------------------------
  idscp_region_e            c0_region;
  logic                     req_accept;
  logic                     c0_mem;
  logic                     c0_itcm;
  logic          [IdxW-1:0] c0_set;
  logic                     c0_cancel;  // the requesting hart is cancelled
  logic                     scr_urgent;  // flop: the scrubber's wait ran out, it reads now

  // Not ready during the walk and in the scrubber's urgent cycle, whose read the RAMs give to
  // the scrubber (a NOR of two registers: no request signal reaches the ready).
  assign ic_req_ready_o = !walk_active_q && !scr_urgent;
  assign req_accept = ic_req_valid_i && ic_req_ready_o;
  assign c0_region = decode_region(ic_req_i.addr, Cfg.ItcmBytes, Cfg.DtcmBytes);
  assign c0_mem = (c0_region == RegionMem);
  assign c0_itcm = (c0_region == RegionItcm);
  assign c0_set = ic_req_i.addr[LineOffW+:IdxW];
  assign c0_cancel = (32'(ic_req_i.hart) >= NumHarts) || hart_cancel_i[HartSelW'(ic_req_i.hart)];

  logic                        c1_valid_q;
  logic          [HartIdW-1:0] c1_hart_q;
  logic          [       31:3] c1_addr_q;
  idscp_region_e               c1_region_q;
  logic                        c1_cancel_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c1_valid_q  <= 1'b0;
      c1_hart_q   <= '0;
      c1_region_q <= RegionNone;
      c1_cancel_q <= 1'b0;
    end else begin
      c1_valid_q <= req_accept;
      if (req_accept) begin
        c1_hart_q   <= ic_req_i.hart;
        c1_region_q <= c0_region;
        c1_cancel_q <= c0_cancel;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_accept) begin
      c1_addr_q <= ic_req_i.addr[31:3];
    end
  end

  // ------------------------------------------------------------------------------------------
  // ITCM bypass (idscp_icache_itcm): per-hart entries and the TCM request
  // ------------------------------------------------------------------------------------------
  logic                c1_itcm_hit;
  logic [        63:0] c1_itcm_rdata;
  logic                c1_itcm_err;
  logic [NumHarts-1:0] itcm_wait;
  logic [NumHarts-1:0] itcm_busy;

  idscp_icache_itcm #(
      .NumHarts(NumHarts)
  ) u_itcm (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .fe_valid_i     (req_accept && c0_itcm && !c0_cancel),
      .fe_hart_i      (ic_req_i.hart),
      .fe_addr_i      (ic_req_i.addr[31:3]),
      .c1_valid_i     (c1_valid_q && (c1_region_q == RegionItcm) && !c1_cancel_q),
      .c1_hart_i      (c1_hart_q),
      .c1_addr_i      (c1_addr_q),
      .c1_hit_o       (c1_itcm_hit),
      .c1_rdata_o     (c1_itcm_rdata),
      .c1_err_o       (c1_itcm_err),
      .hart_cancel_i  (hart_cancel_i),
      .inv_i          (inv_req_i),
      .wait_o         (itcm_wait),
      .busy_o         (itcm_busy),
      .tcm_req_valid_o(tcm_req_valid_o),
      .tcm_req_ready_i(tcm_req_ready_i),
      .tcm_req_o      (tcm_req_o),
      .tcm_rsp_valid_i(tcm_rsp_valid_i),
      .tcm_rsp_i      (tcm_rsp_i)
  );

  // ------------------------------------------------------------------------------------------
  // Ways
  // ------------------------------------------------------------------------------------------
  logic [         Ways-1:0]               rd_tag_valid;
  logic [         Ways-1:0][    TagW-1:0] rd_tag;
  logic [         Ways-1:0]               rd_tag_perr;
  logic [         Ways-1:0][        63:0] rd_data;
  logic [         Ways-1:0][DataParW-1:0] rd_data_perr;
  logic [         Ways-1:0]               tag_we;  // metadata write of each way
  logic [         Ways-1:0][    IdxW-1:0] tag_wr_set;
  logic [         Ways-1:0]               tag_wr_valid;
  logic [         Ways-1:0][    TagW-1:0] tag_wr_tag;
  logic [         Ways-1:0][LineParW-1:0] tag_wr_dpar;
  logic [         Ways-1:0][    TagW+1:0] tag_wr_flip;
  logic                                   rf_data_we;
  logic [         WayW-1:0]               rf_data_way;
  logic [IdxW+WordSelW-1:0]               rf_data_addr;
  logic [             63:0]               rf_data;
  logic [             63:0]               rf_data_wr;  // the beat with injected bits inverted
  logic [     DataParW-1:0]               rf_beat_par;
  logic [     DataRamW-1:0]               data_flip;
  logic                                   lk_rd;  // a lookup reads the RAMs in C0
  logic                                   way_rd;
  logic [         IdxW-1:0]               way_rd_set;
  logic [     WordSelW-1:0]               way_rd_word;
  logic                                   scr_rd_req;
  logic                                   scr_gnt;  // the scrubber reads the RAMs in C0
  logic [         IdxW-1:0]               scr_rd_set;
  logic [     WordSelW-1:0]               scr_rd_word;

  // The scrubber takes the read ports in a cycle without a lookup read; in its urgent cycle
  // the port is not ready, so no lookup reads. Its request is a register, so the select is the
  // lookup's read enable, which the RAMs need anyway.
  assign lk_rd       = req_accept && c0_mem && !c0_cancel;
  assign scr_gnt     = scr_rd_req && !lk_rd;
  assign way_rd      = lk_rd || scr_gnt;
  assign way_rd_set  = lk_rd ? c0_set : scr_rd_set;
  assign way_rd_word = lk_rd ? ic_req_i.addr[3+:WordSelW] : scr_rd_word;

  // A refill beat and its parity as stored, with the injection's bits inverted (bits 63:0 data,
  // 64 parity of 31:0, 65 parity of 63:32).
  assign rf_data_wr  = rf_data ^ data_flip[63:0];
  assign rf_beat_par = {^rf_data[63:32], ^rf_data[31:0]} ^ data_flip[DataRamW-1:64];

  for (genvar gw = 0; gw < Ways; gw++) begin : gen_way
    idscp_icache_way #(
        .Sets(Sets),
        .TagW(TagW)
    ) u_way (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .rd_req_i       (way_rd),
        .rd_set_i       (way_rd_set),
        .rd_word_i      (way_rd_word),
        .tag_valid_o    (rd_tag_valid[gw]),
        .tag_o          (rd_tag[gw]),
        .tag_perr_o     (rd_tag_perr[gw]),
        .data_o         (rd_data[gw]),
        .data_perr_o    (rd_data_perr[gw]),
        .meta_we_i      (tag_we[gw]),
        .meta_wr_set_i  (tag_wr_set[gw]),
        .meta_wr_valid_i(tag_wr_valid[gw]),
        .meta_wr_tag_i  (tag_wr_tag[gw]),
        .meta_wr_dpar_i (tag_wr_dpar[gw]),
        .meta_wr_flip_i (tag_wr_flip[gw]),
        .data_we_i      (rf_data_we && (32'(rf_data_way) == gw)),
        .data_wr_addr_i (rf_data_addr),
        .data_wr_i      (rf_data_wr)
    );
  end

  // ------------------------------------------------------------------------------------------
  // C1: lookup
  // ------------------------------------------------------------------------------------------
  // c1_inv_ways: ways of the looked-up set whose parity invalidation the RAM read missed (from a
  // register of idscp_icache_wport); they count as invalid.
  logic [    Ways-1:0] c1_inv_ways;

  logic                c1_mem;
  logic [    TagW-1:0] c1_tag;
  logic [    IdxW-1:0] c1_set;
  logic [ 31:LineOffW] c1_line;
  logic [    Ways-1:0] way_ok;  // valid, good tag parity, no parity invalidation pending
  logic [    Ways-1:0] way_hit;
  logic [    Ways-1:0] way_data_err;
  logic [    Ways-1:0] tag_err_ways;
  logic                hit_any;
  logic                data_err;
  logic [        63:0] hit_data;
  logic [DataParW-1:0] hit_perr;
  logic [    WayW-1:0] hit_way;

  assign c1_mem  = c1_valid_q && (c1_region_q == RegionMem) && !c1_cancel_q;
  assign c1_tag  = c1_addr_q[30:TagLsb];
  assign c1_set  = c1_addr_q[LineOffW+:IdxW];
  assign c1_line = c1_addr_q[31:LineOffW];

  always_comb begin
    hit_data = '0;
    hit_perr = '0;
    hit_way  = '0;
    for (int unsigned w = 0; w < Ways; w++) begin
      way_ok[w]       = rd_tag_valid[w] && !rd_tag_perr[w] && !c1_inv_ways[w];
      way_hit[w]      = c1_mem && way_ok[w] && (rd_tag[w] == c1_tag);
      way_data_err[w] = way_hit[w] && (|rd_data_perr[w]);
      tag_err_ways[w] = c1_mem && rd_tag_perr[w] && !c1_inv_ways[w];
      if (way_hit[w]) begin
        hit_data = hit_data | rd_data[w];
        hit_perr = hit_perr | rd_data_perr[w];
        hit_way  = hit_way | WayW'(w);
      end
    end
  end

  assign hit_any  = |way_hit;
  assign data_err = |way_data_err;

  // ------------------------------------------------------------------------------------------
  // Refill engines and the state that blocks a miss
  // ------------------------------------------------------------------------------------------
  logic [NumHarts-1:0]               eng_busy;
  logic [NumHarts-1:0][ 31:LineOffW] eng_line;
  logic [NumHarts-1:0][    WayW-1:0] eng_way;
  logic [NumHarts-1:0][LineParW-1:0] eng_dpar;
  logic [NumHarts-1:0]               eng_fail;
  logic [NumHarts-1:0]               eng_orphan;
  logic [NumHarts-1:0]               eng_tag_req;
  logic [NumHarts-1:0]               eng_tag_wr_valid;
  logic [NumHarts-1:0]               eng_tag_gnt;
  logic [NumHarts-1:0]               alloc;
  logic [NumHarts-1:0]               c1_hart_dec;
  logic                              c1_line_busy;  // a refill of the looked-up line runs
  logic [    Ways-1:0]               c1_way_filling;  // ways of the set a refill fills
  logic                              c1_eng_busy;
  logic                              c1_fail_rec;  // the hart's failed refill of this line
  logic [NumHarts-1:0]               fail_rec_valid_q;
  logic [NumHarts-1:0][ 31:LineOffW] fail_rec_line_q;
  logic [    WayW-1:0]               victim_way;
  logic                              victim_ok;  // the victim is not being refilled
  logic                              miss;
  logic                              miss_alloc;
  logic                              c1_lru_way;  // least recently used way of the set

  // The engine compares use registered engine state and the registered lookup address only,
  // so they run in parallel with the RAM access and the tag compare.
  always_comb begin
    c1_line_busy   = 1'b0;
    c1_way_filling = '0;
    c1_eng_busy    = 1'b0;
    c1_fail_rec    = 1'b0;
    for (int unsigned h = 0; h < NumHarts; h++) begin
      c1_hart_dec[h] = (32'(c1_hart_q) == h);
      if (eng_busy[h] && (eng_line[h] == c1_line)) begin
        c1_line_busy = 1'b1;
      end
      if (eng_busy[h] && (eng_line[h][LineOffW+:IdxW] == c1_set)) begin
        c1_way_filling = c1_way_filling | (Ways'(1) << eng_way[h]);
      end
      if (c1_hart_dec[h]) begin
        c1_eng_busy = eng_busy[h];
        c1_fail_rec = fail_rec_valid_q[h] && (fail_rec_line_q[h] == c1_line);
      end
    end
  end

  // A memory-window fetch not served from the cache and not answered by a failed-refill record.
  assign miss       = c1_mem && (!hit_any || data_err) && !c1_fail_rec;
  assign miss_alloc = miss && !c1_eng_busy && !c1_line_busy && victim_ok && !walk_active_q;
  // A hart cancelled after its lookup was accepted allocates nothing either.
  assign alloc      = miss_alloc ? (c1_hart_dec & ~hart_cancel_i) : '0;

  // Victim among the ways no refill fills: the failing way after a data error (a way being
  // refilled cannot be the victim, so the miss then waits), else the first invalid way, else the
  // least recently used way, else the other one.
  always_comb begin
    victim_way = '0;
    victim_ok  = |(~c1_way_filling);
    for (int w = Ways - 1; w >= 0; w--) begin
      if (!c1_way_filling[w]) begin
        victim_way = WayW'(w);
      end
    end
    if ((Ways > 1) && !c1_way_filling[WayW'(c1_lru_way)]) begin
      victim_way = WayW'(c1_lru_way);
    end
    for (int w = Ways - 1; w >= 0; w--) begin
      if (!way_ok[w] && !c1_way_filling[w]) begin
        victim_way = WayW'(w);
      end
    end
    if (data_err) begin
      victim_way = hit_way;
      victim_ok  = !c1_way_filling[hit_way];
    end
  end

  // Replacement state: with two ways, one bit per set naming the way not used last. A hit makes
  // its way the most recently used, and so does an allocation for the victim it fills.
  if (Ways > 1) begin : gen_lru
    logic [Sets-1:0] lru_q;

    assign c1_lru_way = lru_q[c1_set];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        lru_q <= '0;
      end else if (|alloc) begin
        lru_q[c1_set] <= !victim_way[0];
      end else if (hit_any && !data_err) begin
        lru_q[c1_set] <= !hit_way[0];
      end
    end
  end else begin : gen_no_lru
    assign c1_lru_way = 1'b0;
  end

  idscp_icache_refill #(
      .NumHarts(NumHarts),
      .Ways    (Ways),
      .Sets    (Sets)
  ) u_refill (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .alloc_i       (alloc),
      .alloc_line_i  (c1_line),
      .alloc_way_i   (victim_way),
      .inv_i         (inv_req_i),
      .cancel_i      (hart_cancel_i),
      .eng_busy_o    (eng_busy),
      .eng_line_o    (eng_line),
      .eng_way_o     (eng_way),
      .eng_orphan_o  (eng_orphan),
      .fail_o        (eng_fail),
      .tag_req_o     (eng_tag_req),
      .tag_wr_valid_o(eng_tag_wr_valid),
      .tag_gnt_i     (eng_tag_gnt),
      .data_we_o     (rf_data_we),
      .data_way_o    (rf_data_way),
      .data_addr_o   (rf_data_addr),
      .data_o        (rf_data),
      .beat_par_i    (rf_beat_par),
      .eng_dpar_o    (eng_dpar),
      .err_o         (err_o[IcacheErrRefill]),
      .axi_req_o     (axi_req_o),
      .axi_rsp_i     (axi_rsp_i)
  );

  // Failed-refill records: set by a bus error, used once by the hart's next miss on the line.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fail_rec_valid_q <= '0;
    end else begin
      for (int unsigned h = 0; h < NumHarts; h++) begin
        if (inv_req_i || alloc[h] || hart_cancel_i[h]) begin
          fail_rec_valid_q[h] <= 1'b0;
        end else if (eng_fail[h]) begin
          fail_rec_valid_q[h] <= 1'b1;
        end else if (c1_mem && c1_fail_rec && c1_hart_dec[h] && !hit_any) begin
          fail_rec_valid_q[h] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned h = 0; h < NumHarts; h++) begin
      if (eng_fail[h]) begin
        fail_rec_line_q[h] <= eng_line[h];
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Metadata write ports, one per way (idscp_icache_wport): walk, then parity invalidation, then
  // the scrubber, then the engines that write this way in hart order; and the parity
  // invalidations a lookup's or the scrubber's RAM read cannot yet see.
  // ------------------------------------------------------------------------------------------
  logic [Ways-1:0] scr_rd_skip;
  logic [Ways-1:0] scr_lk_skip_ways;  // the scrubber's invalidations of the request's set
  logic [Ways-1:0] scr_inv_free;  // no walk, parity invalidation or engine write
  logic [Ways-1:0] scr_inv_drop;  // an engine writes the scrubber's set
  logic [Ways-1:0] scr_inv_we;
  logic [IdxW-1:0] scr_inv_set;
  logic            c0_mem_accept;  // a memory-window lookup reads the RAMs in C0

  assign c0_mem_accept = req_accept && c0_mem;

  idscp_icache_wport #(
      .NumHarts(NumHarts),
      .Ways    (Ways),
      .Sets    (Sets),
      .TagW    (TagW)
  ) u_wport (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .walk_i            (walk_active_q),
      .walk_idx_i        (walk_idx_q),
      .lk_mem_accept_i   (c0_mem_accept),
      .lk_set_i          (c0_set),
      .c1_set_i          (c1_set),
      .lk_tag_err_ways_i (tag_err_ways),
      .lk_data_err_ways_i(way_data_err),
      .lk_inv_ways_o     (c1_inv_ways),
      .scr_rd_set_i      (scr_rd_set),
      .scr_rd_skip_o     (scr_rd_skip),
      .scr_lk_skip_ways_i(scr_lk_skip_ways),
      .scr_inv_we_i      (scr_inv_we),
      .scr_inv_set_i     (scr_inv_set),
      .scr_inv_free_o    (scr_inv_free),
      .scr_inv_drop_o    (scr_inv_drop),
      .eng_tag_req_i     (eng_tag_req),
      .eng_way_i         (eng_way),
      .eng_line_i        (eng_line),
      .eng_tag_wr_valid_i(eng_tag_wr_valid),
      .eng_dpar_i        (eng_dpar),
      .eng_tag_gnt_o     (eng_tag_gnt),
      .tag_we_o          (tag_we),
      .tag_wr_set_o      (tag_wr_set),
      .tag_wr_valid_o    (tag_wr_valid),
      .tag_wr_tag_o      (tag_wr_tag),
      .tag_wr_dpar_o     (tag_wr_dpar)
  );

  // ------------------------------------------------------------------------------------------
  // Background scrubber
  // ------------------------------------------------------------------------------------------
  // Its check cycle never has a lookup in C1, since both use the one read port.
  logic             [Ways-1:0] scr_chk_filling;
  logic                        scr_chk_valid;
  logic             [IdxW-1:0] scr_chk_set;
  idscp_err_event_t            scr_ev_tag;
  idscp_err_event_t            scr_ev_data;

  // Ways of the checked set that a refill engine fills (their tag is rewritten anyway).
  always_comb begin
    scr_chk_filling = '0;
    for (int unsigned h = 0; h < NumHarts; h++) begin
      if (eng_busy[h] && (eng_line[h][LineOffW+:IdxW] == scr_chk_set)) begin
        scr_chk_filling = scr_chk_filling | (Ways'(1) << eng_way[h]);
      end
    end
  end

  idscp_icache_scrub #(
      .Ways(Ways),
      .Sets(Sets),
      .TagW(TagW)
  ) u_scrub (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .scrub_en_i    (scrub_en_i),
      .interval_i    (scrub_interval_i),
      .walk_i        (walk_active_q),
      .rd_req_o      (scr_rd_req),
      .rd_set_o      (scr_rd_set),
      .rd_word_o     (scr_rd_word),
      .rd_urgent_o   (scr_urgent),
      .rd_gnt_i      (scr_gnt),
      .rd_skip_ways_i(scr_rd_skip),
      .tag_valid_i   (rd_tag_valid),
      .tag_i         (rd_tag),
      .tag_perr_i    (rd_tag_perr),
      .data_perr_i   (rd_data_perr),
      .chk_valid_o   (scr_chk_valid),
      .chk_set_o     (scr_chk_set),
      .chk_filling_i (scr_chk_filling),
      .ev_tag_o      (scr_ev_tag),
      .ev_data_o     (scr_ev_data),
      .inv_free_i    (scr_inv_free),
      .inv_drop_i    (scr_inv_drop),
      .inv_we_o      (scr_inv_we),
      .inv_set_o     (scr_inv_set),
      .lk_set_i      (c0_set),
      .lk_skip_ways_o(scr_lk_skip_ways)
  );

  // ------------------------------------------------------------------------------------------
  // Response
  // ------------------------------------------------------------------------------------------
  logic rsp_not_served;

  always_comb begin
    ic_rsp_o       = '0;
    ic_rsp_o.hart  = c1_hart_q;
    rsp_not_served = 1'b0;
    unique case (c1_cancel_q ? RegionNone : c1_region_q)
      RegionMem: begin
        ic_rsp_o.rdata = hit_data;
        if (hit_any && !data_err) begin
          ic_rsp_o.hit = 1'b1;
        end else if (c1_fail_rec) begin
          ic_rsp_o.hit = 1'b1;
          ic_rsp_o.err = 1'b1;
        end else begin
          rsp_not_served = 1'b1;
        end
      end
      RegionItcm: begin
        ic_rsp_o.rdata = c1_itcm_rdata;
        ic_rsp_o.hit   = c1_itcm_hit;
        ic_rsp_o.err   = c1_itcm_hit && c1_itcm_err;
        rsp_not_served = !c1_itcm_hit;
      end
      default: begin  // device window, DTCM, peripherals, unmapped: access fault
        ic_rsp_o.hit = !c1_cancel_q;
        ic_rsp_o.err = !c1_cancel_q;
      end
    endcase
  end

  assign ic_rsp_valid_o = c1_valid_q;

  // ------------------------------------------------------------------------------------------
  // Wake (idscp_icache_wake): one pulse per not-served response, after its blocking condition
  // is gone.
  // ------------------------------------------------------------------------------------------
  logic [NumHarts-1:0] not_served;
  logic [NumHarts-1:0] wake_pend;
  logic                c1_region_mem;  // C1's fetch is of the memory window (cancelled or not)

  // A cancelled hart's fetch is answered hit = 0 without a wake: the hart is held in reset.
  assign not_served = (c1_valid_q && rsp_not_served) ? c1_hart_dec : '0;
  assign c1_region_mem = (c1_region_q == RegionMem);

  idscp_icache_wake #(
      .NumHarts(NumHarts),
      .Ways    (Ways),
      .Sets    (Sets)
  ) u_wake (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .not_served_i    (not_served),
      .not_served_mem_i(c1_region_mem),
      .c1_line_i       (c1_line),
      .walk_i          (walk_active_q),
      .eng_busy_i      (eng_busy),
      .eng_line_i      (eng_line),
      .eng_way_i       (eng_way),
      .hart_cancel_i   (hart_cancel_i),
      .itcm_wait_i     (itcm_wait),
      .wake_o          (ic_wake_o),
      .wake_pend_o     (wake_pend)
  );

  // ------------------------------------------------------------------------------------------
  // Error events (registered): tag and data parity on their own ports, so a lookup with both
  // reports both.
  // ------------------------------------------------------------------------------------------
  idscp_err_event_t err_base;
  idscp_err_event_t err_tag_d;
  idscp_err_event_t err_data_d;
  idscp_err_event_t err_tag_q;
  idscp_err_event_t err_data_q;

  always_comb begin
    err_base                = ErrEventNone;
    err_base.sev            = SevCorrectable;
    err_base.addr           = PhysAddrW'({c1_line, {LineOffW{1'b0}}});
    err_base.requester.kind = SrcHart;
    err_base.requester.hart = c1_hart_q;
    err_data_d              = err_base;
    err_data_d.valid        = data_err;
    err_data_d.src          = ErrSrcIcacheData;
    err_data_d.syndrome     = {3'b000, 1'(hit_way), 2'b00, hit_perr};
    err_tag_d               = err_base;
    err_tag_d.valid         = |tag_err_ways;
    err_tag_d.src           = ErrSrcIcacheTag;
    err_tag_d.syndrome      = 8'(tag_err_ways);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_tag_q  <= ErrEventNone;
      err_data_q <= ErrEventNone;
    end else begin
      // A lookup's C1 and the scrubber's check never share a cycle (one read port).
      err_tag_q  <= err_tag_d.valid ? err_tag_d : scr_ev_tag.valid ? scr_ev_tag : ErrEventNone;
      err_data_q <= err_data_d.valid ? err_data_d : scr_ev_data.valid ? scr_ev_data : ErrEventNone;
    end
  end

  assign err_o[IcacheErrTag]  = err_tag_q;
  assign err_o[IcacheErrData] = err_data_q;

  // ------------------------------------------------------------------------------------------
  // Error injection (idscp_icache_inj): bits of the next tag validation or refill beat written.
  // ------------------------------------------------------------------------------------------
  idscp_icache_inj #(
      .Ways(Ways),
      .TagW(TagW)
  ) u_inj (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .inj_i         (inj_i),
      .inj_done_o    (inj_done_o),
      .tag_we_i      (tag_we),
      .tag_wr_valid_i(tag_wr_valid),
      .data_we_i     (rf_data_we),
      .tag_wr_flip_o (tag_wr_flip),
      .data_flip_o   (data_flip)
  );

  // ------------------------------------------------------------------------------------------
  // Idle: no refill (an orphaned one excepted), no wake, no record, no fetch in C1.
  // ------------------------------------------------------------------------------------------
  always_comb begin
    for (int unsigned h = 0; h < NumHarts; h++) begin
      hart_idle_o[h] = !(eng_busy[h] && !eng_orphan[h]) && !wake_pend[h] && !itcm_busy[h] &&
                       !fail_rec_valid_q[h] && !(c1_valid_q && !c1_cancel_q && c1_hart_dec[h]);
    end
  end

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
  logic unused_signals;

  assign unused_signals = ^c1_addr_q[4:3];

  `IDSCP_ASSERT(WayHitOneHot, $onehot0(way_hit))
  `IDSCP_ASSERT(AllocOneHot, $onehot0(alloc))
  `IDSCP_ASSERT(ReqHartInRange, ic_req_valid_i |-> (32'(ic_req_i.hart) < NumHarts))
  `IDSCP_ASSERT(ReqAligned, ic_req_valid_i |-> (ic_req_i.addr[2:0] == 3'b000))
  // Not ready in the walk, or for single cycles when the scrubber's wait ran out.
  `IDSCP_ASSERT(NotReadyOnlyInWalkOrUrgent, !ic_req_ready_o |-> (walk_active_q || scr_urgent))
  `IDSCP_ASSERT(UrgentOneCycle, scr_urgent |=> !scr_urgent)
  `IDSCP_ASSERT_KNOWN(ReqReadyKnown, ic_req_ready_o)
  `IDSCP_ASSERT_KNOWN(RspValidKnown, ic_rsp_valid_o)
  `IDSCP_ASSERT_KNOWN_IF(RspCtrlKnown, {ic_rsp_o.hart, ic_rsp_o.hit, ic_rsp_o.err}, ic_rsp_valid_o)
  `IDSCP_ASSERT_KNOWN_IF(RspDataKnown, ic_rsp_o.rdata,
                         ic_rsp_valid_o && ic_rsp_o.hit && !ic_rsp_o.err)
  `IDSCP_ASSERT_KNOWN(WakeKnown, ic_wake_o)
  `IDSCP_ASSERT_KNOWN(InvBusyKnown, inv_busy_o)
  `IDSCP_ASSERT_KNOWN(TcmReqValidKnown, tcm_req_valid_o)
  `IDSCP_ASSERT_KNOWN_IF(TcmReqKnown, tcm_req_o, tcm_req_valid_o)
  `IDSCP_ASSERT_KNOWN(ErrTagValidKnown, err_o[IcacheErrTag].valid)
  `IDSCP_ASSERT_KNOWN_IF(ErrTagKnown, err_o[IcacheErrTag], err_o[IcacheErrTag].valid)
  `IDSCP_ASSERT_KNOWN(ErrDataValidKnown, err_o[IcacheErrData].valid)
  `IDSCP_ASSERT_KNOWN_IF(ErrDataKnown, err_o[IcacheErrData], err_o[IcacheErrData].valid)
  `IDSCP_ASSERT_KNOWN(IdleKnown, hart_idle_o)
  `IDSCP_ASSERT_KNOWN(InjDoneKnown, {inj_done_o[IcacheInjTag], inj_done_o[IcacheInjData]})
  // Two refills never fill one line, nor one way of a set.
  `IDSCP_ASSERT(AllocLineFree, (|alloc) |-> !c1_line_busy)
  `IDSCP_ASSERT(AllocWayFree, (|alloc) |-> !c1_way_filling[victim_way])
  // The scrubber never shares the read port or the check cycle with a lookup.
  `IDSCP_ASSERT(ScrubNotWithLookup, scr_gnt |-> !lk_rd)
  `IDSCP_ASSERT(ScrubCheckNotWithLookup, scr_chk_valid |-> !c1_mem)
  // The urgent cycle outside the walk is a scrubber read with the port not ready.
  `IDSCP_ASSERT(ScrubUrgentReads, (scr_urgent && !walk_active_q) |-> (scr_gnt && !ic_req_ready_o))

  for (genvar gh = 0; gh < NumHarts; gh++) begin : gen_alloc_assert
    `IDSCP_ASSERT(NoAllocWhileCancelled, alloc[gh] |-> !hart_cancel_i[gh])
  end

endmodule
