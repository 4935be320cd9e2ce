// Load-store unit memory-window path: data cache arrays, MSHRs with the prefetcher, and the
// merging store buffer.
//
// Connects idscp_lsu_dcache (lookup in cycle 1 of a read started in cycle 0, write register,
// invalidations, sweep, LRU bits), idscp_lsu_mshr (refills into the cache's write port,
// prefetch probes of the shadow tags) and idscp_lsu_stbuf (write-through of stores and AMO
// results). Between them: the refill line write (fill_req / fill_gnt), the prefetch probe and
// its exclusions (a line of the set written during the probe, a buffered store or the store of
// this cycle to the probed line), the store-buffer entries an MSHR's AR waits for, and the
// invalidation sweep, started by dc_inv_req_i or by a store-buffer parity error (the lost store
// may be in a cache line). Latency and handshakes are those of the three submodules; the AXI4
// channels (refill AR and R, store-buffer AW/W and B) go to idscp_lsu_bus.
module idscp_lsu_mem
  import idscp_pkg::*;
  import idscp_axi_pkg::*;
  import idscp_cmp_pkg::*;
  import idscp_lsu_pkg::*;
#(
    parameter idscp_cfg_pkg::idscp_cfg_t Cfg = idscp_cfg_pkg::ServerMain,
    // Derived, do not override
    parameter int unsigned NumHarts = Cfg.NumHarts,
    parameter int unsigned Ways = Cfg.DcacheWays,
    parameter int unsigned Sets = idscp_cfg_pkg::cache_sets(
        Cfg.DcacheBytes, Cfg.DcacheWays, Cfg.LineBytes
    ),
    parameter int unsigned IdxW = $clog2(Sets),
    parameter int unsigned NumMshr = Cfg.NumMshr,
    parameter int unsigned MshrIdxW = (NumMshr > 1) ? $clog2(NumMshr) : 1
) (
    input logic clk_i,
    input logic rst_ni,
    // Cache read (cycle 0)
    input logic rd_valid_i,
    input logic [31:0] rd_addr_i,
    // Lookup of the request stage (cycle 1)
    input lsu_req_t rq_i,
    output logic [Ways-1:0] lk_way_valid_o,
    output logic [Ways-1:0] lk_tag_perr_o,
    output logic lk_hit_o,
    output logic lk_hit_way_o,
    output logic [31:0] lk_rdata_o,
    output logic [31:0] lk_rdata_hi_o,
    output logic lk_ecc_single_o,
    output logic lk_ecc_double_o,
    output logic [6:0] lk_syndrome_o,
    output logic lk_lru_way_o,
    output logic lk_scr_slot_o,  // register: the scrubber took the read (no lookup, replay)
    output logic lk_pf_bit_o,
    output logic lk_ms_match_o,  // an MSHR holds the line
    output logic [MshrIdxW-1:0] lk_ms_idx_o,
    output logic [Ways-1:0] lk_ms_excl_way_o,
    output logic ms_avail_o,
    output logic ms_write_pend_o,
    output logic [MshrIdxW-1:0] ms_alloc_idx_o,
    // Decisions of cycle 1
    input logic st_en_i,  // store hit: cache write register
    input logic [7:0] st_be_i,
    input logic [63:0] st_wdata_i,
    input logic [Ways-1:0] inv_i,
    input logic pf_clear_i,
    input logic ms_alloc_i,
    input logic ms_way_i,
    input logic ms_pf_req_i,
    // AMO write (cycle 2)
    input logic amo_lk_i,  // an AMO hit in its cycle 1 (its row is registered)
    input logic amo_pend_i,
    input logic amo_en_i,
    input logic [31:0] amo_addr_i,
    input logic amo_way_i,
    input logic [31:0] amo_data_i,
    // Store-buffer write
    input logic sb_st_valid_i,
    input logic [HartIdW-1:0] sb_st_hart_i,
    input logic [31:0] sb_st_addr_i,
    input logic [7:0] sb_st_strb_i,
    input logic [63:0] sb_st_data_i,
    input logic sb_st_nomerge_i,
    output logic sb_can_accept_o,
    output logic sb_free_o,
    output logic [NumHarts-1:0] sb_pending_o,
    output logic sb_retire_o,
    // Events and state for the harts
    output logic [NumMshr-1:0] ms_done_o,
    output logic [NumMshr-1:0] ms_done_err_o,
    output logic [NumMshr-1:0] ms_done_poison_o,
    output logic ms_avail_evt_o,
    output logic [NumMshr-1:0][LineAddrW-1:0] ms_line_o,
    output logic [NumMshr-1:0] ms_way_o,
    output logic [IdxW-1:0] pf_set_o,  // set of the prefetch in its cycle B
    input logic [Ways-1:0] pf_excl_way_i,  // protected ways of that set
    output logic [Ways-1:0] tag_inv_o,
    output logic [IdxW-1:0] tag_inv_set_o,
    output logic fill_prev_valid_o,
    output logic [IdxW-1:0] fill_prev_set_o,
    output logic sweep_busy_o,
    // Control
    input logic dc_inv_req_i,
    input logic scrub_en_i,  // data-cache scrubber (system control)
    input logic [15:0] scrub_interval_i,
    input logic [NumHarts-1:0] cancel_i,
    // AXI4 channels
    output logic ar_valid_o,
    output axi_mgr_ax_t ar_o,
    input logic ar_ready_i,
    input logic r_valid_i,  // R beat of a refill
    input axi_mgr_r_t r_i,
    output logic wr_valid_o,
    output axi_mgr_ax_t wr_aw_o,
    output axi_mgr_w_t wr_w_o,
    input logic wr_ready_i,
    input logic b_valid_i,  // B of a store-buffer write
    input axi_mgr_b_t b_i,
    // Error injection (indices LsuInjTag, LsuInjData, LsuInjStoreBuf)
    input idscp_err_inj_t inj_i[LsuNumInj],
    output logic inj_done_o[LsuNumInj],
    // Error events
    output idscp_err_event_t err_bus_o,
    output idscp_err_event_t err_sb_o,
    output idscp_err_event_t err_refill_o,
    output idscp_err_event_t scr_ev_tag_o,  // scrubber, combinational: to the event registers
    output idscp_err_event_t scr_ev_data_o
);

  localparam int unsigned TagW = 32 - IdxW - LineOffW;
  localparam int unsigned SbEntries = Cfg.StoreBufEntries;

  `include "idscp_assert.svh"

  logic [LineAddrW-1:0] rq_line;

  assign rq_line = rq_i.addr[31:LineOffW];

  logic                       fill_gnt;
  logic                       pf_hit;
  logic [           Ways-1:0] pf_way_valid;
  logic                       pf_lru_way;
  logic                       ms_pf_probe;
  logic [           IdxW-1:0] ms_pf_probe_set;
  logic [      LineAddrW-1:0] ms_pf_line;
  logic                       ms_fill_pf;
  logic                       ms_fill_req;
  logic [           IdxW-1:0] ms_fill_set;
  logic                       ms_fill_way;
  logic [           TagW-1:0] ms_fill_tag;
  logic [LineWords*CodeW-1:0] ms_fill_data;
  logic                       ms_busy;
  logic [           Ways-1:0] lk_way_hit;
  logic [      SbEntries-1:0] sb_lk_line_entries;
  logic [      SbEntries-1:0] sb_valid;
  logic                       sb_pf_line_hit;
  logic                       pf_stbuf_hit;
  logic                       sweep_start;
  logic                       pf_void;  // a tag of the probed set was written in cycle A

  // A prefetch must not read memory older than a buffered store, nor one written in this cycle.
  assign pf_stbuf_hit = sb_pf_line_hit ||
                        (sb_st_valid_i && (sb_st_addr_i[31:LineOffW] == ms_pf_line));
  // A store lost to a store-buffer parity error may already be in a cache line that memory will
  // never match: the whole cache is invalidated (the event pulse starts the sweep).
  assign sweep_start = dc_inv_req_i || err_sb_o.valid;
  assign pf_set_o = ms_pf_line[IdxW-1:0];

  // Only the hit vector's OR and the MSHR busy flag are used by the unit; of the request, the
  // address, size and hart.
  logic unused_signals;
  assign unused_signals = ^{lk_way_hit, ms_busy, rq_i.op, rq_i.reissue, rq_i.amo, rq_i.sign_ext,
                            rq_i.wdata, rq_i.wdata_hi, rq_i.priv_m, b_i.id.class_};

  idscp_lsu_dcache #(
      .Cfg(Cfg)
  ) u_dcache (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .rd_valid_i       (rd_valid_i),
      .rd_addr_i        (rd_addr_i),
      .lk_addr_i        (rq_i.addr),
      .lk_double_i      (rq_i.size == LsuSizeDouble),
      .lk_way_hit_o     (lk_way_hit),
      .lk_way_valid_o   (lk_way_valid_o),
      .lk_tag_perr_o    (lk_tag_perr_o),
      .lk_hit_o         (lk_hit_o),
      .lk_hit_way_o     (lk_hit_way_o),
      .lk_rdata_o       (lk_rdata_o),
      .lk_rdata_hi_o    (lk_rdata_hi_o),
      .lk_ecc_single_o  (lk_ecc_single_o),
      .lk_ecc_double_o  (lk_ecc_double_o),
      .lk_syndrome_o    (lk_syndrome_o),
      .lk_lru_way_o     (lk_lru_way_o),
      .lk_scr_slot_o    (lk_scr_slot_o),
      .st_en_i          (st_en_i),
      .st_be_i          (st_be_i),
      .st_wdata_i       (st_wdata_i),
      .amo_lk_i         (amo_lk_i),
      .amo_pend_i       (amo_pend_i),
      .amo_en_i         (amo_en_i),
      .amo_addr_i       (amo_addr_i),
      .amo_way_i        (amo_way_i),
      .amo_data_i       (amo_data_i),
      .inv_i            (inv_i),
      .fill_req_i       (ms_fill_req),
      .fill_set_i       (ms_fill_set),
      .fill_way_i       (ms_fill_way),
      .fill_tag_i       (ms_fill_tag),
      .fill_data_i      (ms_fill_data),
      .fill_gnt_o       (fill_gnt),
      .fill_pf_i        (ms_fill_pf),
      .pf_rd_valid_i    (ms_pf_probe),
      .pf_rd_set_i      (ms_pf_probe_set),
      .pf_lk_line_i     (ms_pf_line),
      .pf_lk_hit_o      (pf_hit),
      .pf_lk_void_o     (pf_void),
      .pf_lk_way_valid_o(pf_way_valid),
      .pf_lk_lru_way_o  (pf_lru_way),
      .lk_pf_bit_o      (lk_pf_bit_o),
      .lk_pf_clear_i    (pf_clear_i),
      .tag_inv_o        (tag_inv_o),
      .tag_inv_set_o    (tag_inv_set_o),
      .fill_prev_valid_o(fill_prev_valid_o),
      .fill_prev_set_o  (fill_prev_set_o),
      .sweep_start_i    (sweep_start),
      .sweep_busy_o     (sweep_busy_o),
      .inj_tag_i        (inj_i[LsuInjTag]),
      .inj_data_i       (inj_i[LsuInjData]),
      .inj_tag_done_o   (inj_done_o[LsuInjTag]),
      .inj_data_done_o  (inj_done_o[LsuInjData]),
      .scrub_en_i       (scrub_en_i),
      .scrub_interval_i (scrub_interval_i),
      .scr_ev_tag_o     (scr_ev_tag_o),
      .scr_ev_data_o    (scr_ev_data_o)
  );

  idscp_lsu_mshr #(
      .Cfg(Cfg)
  ) u_mshr (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .lk_line_i           (rq_line),
      .lk_match_o          (lk_ms_match_o),
      .lk_idx_o            (lk_ms_idx_o),
      .lk_excl_way_o       (lk_ms_excl_way_o),
      .avail_o             (ms_avail_o),
      .write_pend_o        (ms_write_pend_o),
      .alloc_i             (ms_alloc_i),
      .alloc_way_i         (ms_way_i),
      .alloc_sb_wait_i     (sb_lk_line_entries),
      .sb_valid_i          (sb_valid),
      .alloc_idx_o         (ms_alloc_idx_o),
      .pf_req_i            (ms_pf_req_i),
      .pf_hart_i           (rq_i.hart),
      .pf_line_i           (rq_line + 1'b1),
      .pf_probe_o          (ms_pf_probe),
      .pf_probe_set_o      (ms_pf_probe_set),
      .pf_line_o           (ms_pf_line),
      .pf_probe_hit_i      (pf_hit),
      .pf_probe_way_valid_i(pf_way_valid),
      .pf_probe_lru_way_i  (pf_lru_way),
      .pf_set_written_i    (pf_void),
      .pf_prot_excl_i      (pf_excl_way_i),
      .pf_stbuf_hit_i      (pf_stbuf_hit),
      .sweep_start_i       (sweep_start),
      .cancel_i            (cancel_i),
      .ar_valid_o          (ar_valid_o),
      .ar_o                (ar_o),
      .ar_ready_i          (ar_ready_i),
      .r_valid_i           (r_valid_i),
      .r_i                 (r_i),
      .fill_req_o          (ms_fill_req),
      .fill_set_o          (ms_fill_set),
      .fill_way_o          (ms_fill_way),
      .fill_tag_o          (ms_fill_tag),
      .fill_data_o         (ms_fill_data),
      .fill_pf_o           (ms_fill_pf),
      .fill_gnt_i          (fill_gnt),
      .done_o              (ms_done_o),
      .done_err_o          (ms_done_err_o),
      .done_poison_o       (ms_done_poison_o),
      .burst_err_o         (err_refill_o),
      .avail_evt_o         (ms_avail_evt_o),
      .line_o              (ms_line_o),
      .way_o               (ms_way_o),
      .busy_o              (ms_busy)
  );

  idscp_lsu_stbuf #(
      .Cfg(Cfg)
  ) u_stbuf (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .st_valid_i       (sb_st_valid_i),
      .st_hart_i        (sb_st_hart_i),
      .st_addr_i        (sb_st_addr_i),
      .st_strb_i        (sb_st_strb_i),
      .st_data_i        (sb_st_data_i),
      .st_nomerge_i     (sb_st_nomerge_i),
      .can_accept_o     (sb_can_accept_o),
      .free_o           (sb_free_o),
      .lk_line_i        (rq_line),
      .lk_line_entries_o(sb_lk_line_entries),
      .valid_o          (sb_valid),
      .pf_line_i        (ms_pf_line),
      .pf_line_hit_o    (sb_pf_line_hit),
      .hart_pending_o   (sb_pending_o),
      .retire_o         (sb_retire_o),
      .wr_valid_o       (wr_valid_o),
      .wr_aw_o          (wr_aw_o),
      .wr_w_o           (wr_w_o),
      .wr_ready_i       (wr_ready_i),
      .b_valid_i        (b_valid_i),
      .b_hart_i         (HartIdW'(b_i.id.index)),
      .b_resp_i         (b_i.resp),
      .inj_i            (inj_i[LsuInjStoreBuf]),
      .inj_done_o       (inj_done_o[LsuInjStoreBuf]),
      .err_o            (err_bus_o),
      .perr_o           (err_sb_o)
  );

  `IDSCP_ASSERT(FillGntNeedsReq, fill_gnt |-> ms_fill_req)
  `IDSCP_ASSERT(SweepStartsBusy, sweep_start |=> sweep_busy_o)
  `IDSCP_ASSERT_KNOWN(SweepBusyKnown, sweep_busy_o)

endmodule
