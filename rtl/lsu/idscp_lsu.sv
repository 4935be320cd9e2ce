// Compute core load-store unit with its write-through data cache.
//
// Serves the pipeline's memory stage for every hart: one request per cycle (lsu_req_valid_i),
// always accepted, answered exactly one cycle later (lsu_rsp_valid_o). Cycle 0 (idscp_lsu_front)
// decodes the region, reads the cache arrays and drives the TCM request; cycle 1 holds the
// request, where the tag compare, SECDED decode, the decision (idscp_lsu_decide) and the
// response (idscp_lsu_resp) are made. A request that cannot complete is answered with replay and
// the hart's lsu_wake_o bit pulses when it may re-issue (idscp_lsu_hart); a load hit with a
// double-bit data error is answered with the data-like retry bit, decided from the decoder
// only; a request of a hart in the cycle of a replay, retry, fault or FENCE.I completion to it
// is discarded. Paths: ITCM/DTCM on the TCM port (not granted: replay, wake next cycle), the
// memory window through the cache, MSHRs
// and store buffer (idscp_lsu_mem), the device window and the peripherals once per access
// through the uncached slots (idscp_lsu_bus), unmapped addresses fault. AXI4 outputs and error
// events leave from registers. hart_cancel_i (level) drops the hart's waits, reservation,
// protection, pending fault, held uncached results and prefetch stream and refuses its requests
// (replay, no wake, no side effect); an uncached access in flight is orphaned and its response
// dropped by ID; refills and accepted stores complete. tcm_wr_snoop_i breaks reservations on
// DTCM writes of other ports. inj_i arms injections into the tag, data and store-buffer arrays.
module idscp_lsu
  import idscp_pkg::*;
  import idscp_axi_pkg::*;
  import idscp_cmp_pkg::*;
  import idscp_lsu_pkg::*;
#(
    parameter idscp_cfg_pkg::idscp_cfg_t Cfg      = idscp_cfg_pkg::ServerMain,
    // Derived, do not override
    parameter int unsigned               NumHarts = Cfg.NumHarts
) (
    input logic clk_i,
    input logic rst_ni,
    // Pipeline load-store port
    input logic lsu_req_valid_i,  // memory stage request, always accepted
    input lsu_req_t lsu_req_i,
    output logic lsu_rsp_valid_o,  // one cycle after the request
    output lsu_rsp_t lsu_rsp_o,
    output logic [NumHarts-1:0] lsu_wake_o,  // replayed hart may re-issue
    // Hart control
    input logic [NumHarts-1:0] hart_cancel_i,  // drop the hart's outstanding requests
    output logic [NumHarts-1:0] hart_idle_o,  // nothing of the hart outstanding (orphaned
                                              // uncached accesses excepted)
    input logic [NumHarts-1:0] hart_unc_hold_i,  // the hart halts: start no uncached access
    output logic [NumHarts-1:0] hart_unc_pend_o,  // an uncached access of the hart is
                                                  // performed or in flight, not yet taken
    // Instruction cache invalidate (FENCE.I)
    output logic ic_inv_req_o,  // one-cycle pulse
    input logic ic_inv_busy_i,  // high from the next cycle until done
    // Data cache invalidate (system control)
    input logic dc_inv_req_i,  // one-cycle pulse
    output logic dc_inv_busy_o,
    // Data-cache background scrubber (system control CACHE_SCRUB_CTRL)
    input logic dc_scrub_en_i,
    input logic [15:0] scrub_interval_i,
    // TCM compute data port
    output logic tcm_req_valid_o,
    input logic tcm_req_ready_i,
    output idscp_tcm_req_t tcm_req_o,
    input logic tcm_rsp_valid_i,  // one cycle after acceptance
    input idscp_tcm_rsp_t tcm_rsp_i,
    // DTCM writes of the control core and the AXI4 subordinate (per bank, from the TCM)
    input idscp_tcm_snoop_t [1:0] tcm_wr_snoop_i,
    // Register bus requester (peripherals)
    output logic reg_req_valid_o,
    input logic reg_req_ready_i,
    output idscp_reg_req_t reg_req_o,
    input logic reg_rsp_valid_i,
    input idscp_reg_rsp_t reg_rsp_i,
    // AXI4 client port of the AXI4 manager
    output axi_mgr_req_t axi_req_o,
    input axi_mgr_rsp_t axi_rsp_i,
    // Error injection (indices LsuInjTag, LsuInjData, LsuInjStoreBuf)
    input idscp_err_inj_t inj_i[LsuNumInj],
    output logic inj_done_o[LsuNumInj],
    // Error events (indices LsuErrData, LsuErrTag, LsuErrBus, LsuErrStoreBuf, LsuErrRefill)
    output idscp_err_event_t err_o[LsuNumErr]
);

  `include "idscp_assert.svh"

  localparam int unsigned Ways = Cfg.DcacheWays;
  localparam int unsigned Sets = idscp_cfg_pkg::cache_sets(
      Cfg.DcacheBytes, Cfg.DcacheWays, Cfg.LineBytes
  );
  localparam int unsigned IdxW = $clog2(Sets);
  localparam int unsigned NumMshr = Cfg.NumMshr;
  localparam int unsigned MshrIdxW = (NumMshr > 1) ? $clog2(NumMshr) : 1;
  localparam int unsigned HartW = (NumHarts > 1) ? $clog2(NumHarts) : 1;

  `IDSCP_PARAM_CHECK(gen_cfg_check, idscp_cfg_pkg::cfg_is_legal(Cfg),
                     "idscp_lsu: illegal configuration")
  `IDSCP_PARAM_CHECK(gen_ways_check, (Ways == 1) || (Ways == 2),
                     "idscp_lsu: DcacheWays must be 1 or 2")
  `IDSCP_PARAM_CHECK(gen_mshr_check, (NumMshr >= 1) && (NumMshr <= 4),
                     "idscp_lsu: NumMshr must be 1 to 4")

  // ------------------------------------------------------------------------------------------
  // Cycle 0 (decode, TCM request) and request stage (cycle 1)
  // ------------------------------------------------------------------------------------------
  idscp_region_e                       req_region;
  logic                                req_fence;
  logic                                req_tcm_gnt;
  logic                                rq_valid_q;
  lsu_req_t                            rq_q;
  idscp_region_e                       rq_region_q;
  logic                                rq_tcm_gnt_q;
  logic                                rq_resv_ok_q;
  logic                                rq_resv_hazard_q;
  logic          [    HartW-1:0]       rq_h;
  logic          [LineAddrW-1:0]       rq_line;
  logic          [     IdxW-1:0]       rq_set;
  logic                                rq_cancel;
  logic          [          3:0]       rq_word_be;
  logic          [         31:0]       rq_word_wdata;
  logic          [          7:0]       rq_block_be;
  logic          [         63:0]       rq_block_wdata;
  logic                                rq_discard;
  lsu_dec_t                            dec;  // cycle-1 decision (idscp_lsu_decide)
  logic          [ NumHarts-1:0]       resv_valid;
  logic          [ NumHarts-1:0][29:0] resv_addr;

  idscp_lsu_front #(
      .Cfg (Cfg),
      .IdxW(IdxW)
  ) u_front (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .lsu_req_valid_i (lsu_req_valid_i),
      .lsu_req_i       (lsu_req_i),
      .hart_cancel_i   (hart_cancel_i),
      .resv_valid_i    (resv_valid),
      .resv_addr_i     (resv_addr),
      .tcm_req_valid_o (tcm_req_valid_o),
      .tcm_req_ready_i (tcm_req_ready_i),
      .tcm_req_o       (tcm_req_o),
      .req_region_o    (req_region),
      .req_fence_o     (req_fence),
      .req_tcm_gnt_o   (req_tcm_gnt),
      .rq_valid_o      (rq_valid_q),
      .rq_o            (rq_q),
      .rq_region_o     (rq_region_q),
      .rq_tcm_gnt_o    (rq_tcm_gnt_q),
      .rq_resv_ok_o    (rq_resv_ok_q),
      .rq_resv_hazard_o(rq_resv_hazard_q),
      .rq_h_o          (rq_h),
      .rq_line_o       (rq_line),
      .rq_set_o        (rq_set),
      .rq_cancel_o     (rq_cancel),
      .rq_word_be_o    (rq_word_be),
      .rq_word_wdata_o (rq_word_wdata),
      .rq_block_be_o   (rq_block_be),
      .rq_block_wdata_o(rq_block_wdata)
  );

  // ------------------------------------------------------------------------------------------
  // Submodule signals
  // ------------------------------------------------------------------------------------------
  // Data cache, MSHRs and store buffer
  logic             [    Ways-1:0]                dc_way_valid;
  logic             [    Ways-1:0]                dc_tag_perr;
  logic                                           dc_hit;
  logic                                           dc_hit_way;
  logic             [        31:0]                dc_rdata;
  logic             [        31:0]                dc_rdata_hi;
  logic                                           dc_lru_way;
  logic                                           dc_scr_slot;  // the scrubber took the read
  logic                                           dc_ecc_single;
  logic                                           dc_ecc_double;
  logic             [         6:0]                dc_syndrome;
  logic                                           dc_pf_bit;
  logic             [    Ways-1:0]                dc_inv;
  logic             [    Ways-1:0]                dc_tag_inv;
  logic             [    IdxW-1:0]                dc_tag_inv_set;
  logic                                           dc_fill_prev_valid;
  logic             [    IdxW-1:0]                dc_fill_prev_set;
  logic                                           dc_sweep_busy;
  idscp_err_event_t                               dc_scr_ev_tag;
  idscp_err_event_t                               dc_scr_ev_data;
  logic                                           ms_lk_match;
  logic             [MshrIdxW-1:0]                ms_lk_idx;
  logic             [    Ways-1:0]                ms_excl_way;
  logic                                           ms_avail;
  logic                                           ms_write_pend;
  logic             [MshrIdxW-1:0]                ms_alloc_idx;
  logic             [ NumMshr-1:0]                ms_done;
  logic             [ NumMshr-1:0]                ms_done_err;
  logic             [ NumMshr-1:0]                ms_done_poison;
  logic                                           ms_avail_evt;
  logic             [ NumMshr-1:0][LineAddrW-1:0] ms_line;
  logic             [ NumMshr-1:0]                ms_line_way;
  logic             [    IdxW-1:0]                ms_pf_set;
  logic                                           ms_ar_valid;
  axi_mgr_ax_t                                    ms_ar;
  logic                                           ms_ar_ready;
  logic                                           ms_r_valid;
  logic                                           sb_st_valid;
  logic             [ HartIdW-1:0]                sb_st_hart;
  logic             [        31:0]                sb_st_addr;
  logic             [         7:0]                sb_st_strb;
  logic             [        63:0]                sb_st_data;
  logic                                           sb_st_nomerge;
  logic                                           sb_can_accept;
  logic                                           sb_free;
  logic             [NumHarts-1:0]                sb_pending;
  logic                                           sb_retire;
  logic                                           sb_wr_valid;
  axi_mgr_ax_t                                    sb_aw;
  axi_mgr_w_t                                     sb_w;
  logic                                           sb_wr_ready;
  logic                                           sb_b_valid;
  axi_mgr_r_t                                     ax_r;
  axi_mgr_b_t                                     ax_b;
  // Uncached slots
  logic                                           un_held_match;
  logic                                           un_busy_lk;
  logic             [        31:0]                un_rdata;
  logic             [        31:0]                un_rdata_hi;
  logic                                           un_err;
  logic                                           un_poison;
  logic             [NumHarts-1:0]                un_orphan;
  logic             [NumHarts-1:0]                un_ready;
  logic             [NumHarts-1:0]                un_busy;
  logic             [NumHarts-1:0]                un_held;
  // Harts
  logic                                           wait_set;
  lsu_wait_e                                      wait_reason;
  logic             [    Ways-1:0]                prot_excl_way;
  logic             [    Ways-1:0]                pf_excl_way;
  logic             [NumHarts-1:0]                fault_pend;
  logic             [NumHarts-1:0][LineAddrW-1:0] fault_line;
  logic             [NumHarts-1:0]                fault_poison;
  logic                                           resv1_set;
  logic                                           resv1_write;
  logic                                           resv0_write;
  logic                                           resv0_sc;
  logic             [NumHarts-1:0]                fi_done;
  logic                                           fi_idle;
  logic             [NumHarts-1:0]                waiting;
  // AMO stage
  logic                                           amo_valid_q;
  logic             [ HartIdW-1:0]                amo_hart_q;
  logic             [        31:0]                amo_addr_q;
  logic                                           amo_way_q;
  logic                                           amo_wr;
  logic             [        31:0]                amo_result;

  // ------------------------------------------------------------------------------------------
  // Cycle 1 decisions and response
  // ------------------------------------------------------------------------------------------
  logic                                           ecc_fault_set;
  logic                                           lookup_block;  // sweep, or its start
  logic                                           mem_lookup;

  // A store-buffer parity error starts the sweep one cycle after the failing entry was
  // dropped; memory-window lookups replay from that cycle on (the registered event), so no load
  // after the drop sees the lost store in the cache.
  assign lookup_block = dc_sweep_busy || err_o[LsuErrStoreBuf].valid;

  idscp_lsu_decide #(
      .Cfg(Cfg)
  ) u_decide (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .rq_valid_i      (rq_valid_q),
      .rq_i            (rq_q),
      .rq_region_i     (rq_region_q),
      .rq_cancel_i     (rq_cancel),
      .rq_discard_i    (rq_discard),
      .rq_tcm_gnt_i    (rq_tcm_gnt_q),
      .rq_resv_ok_i    (rq_resv_ok_q),
      .rq_resv_hazard_i(rq_resv_hazard_q),
      .drain_pend_i    (sb_pending[rq_h]),
      .resv_ok_i       (resv_valid[rq_h] && (resv_addr[rq_h] == rq_q.addr[31:2])),
      .fault_pend_i    (fault_pend[rq_h] && (fault_line[rq_h] == rq_line)),
      .fault_poison_i  (fault_poison[rq_h]),
      .fi_done_i       (fi_done[rq_h]),
      .fi_idle_i       (fi_idle),
      .tcm_rsp_i       (tcm_rsp_i),
      .un_held_match_i (un_held_match),
      .un_busy_i       (un_busy_lk),
      .un_hold_i       (hart_unc_hold_i[rq_h]),
      .un_rdata_i      (un_rdata),
      .un_rdata_hi_i   (un_rdata_hi),
      .un_err_i        (un_err),
      .un_poison_i     (un_poison),
      .sweep_busy_i    (lookup_block),
      .amo_busy_i      (amo_valid_q),
      .fill_prev_hit_i (dc_fill_prev_valid && (dc_fill_prev_set == rq_set)),
      .scr_slot_i      (dc_scr_slot),
      .dc_hit_i        (dc_hit),
      .dc_way_valid_i  (dc_way_valid),
      .dc_rdata_i      (dc_rdata),
      .dc_rdata_hi_i   (dc_rdata_hi),
      .dc_lru_way_i    (dc_lru_way),
      .dc_pf_bit_i     (dc_pf_bit),
      .ms_lk_match_i   (ms_lk_match),
      .ms_lk_idx_i     (ms_lk_idx),
      .ms_excl_way_i   (ms_excl_way),
      .ms_avail_i      (ms_avail),
      .ms_write_pend_i (ms_write_pend),
      .ms_alloc_idx_i  (ms_alloc_idx),
      .prot_excl_way_i (prot_excl_way),
      .sb_free_i       (sb_free),
      .sb_can_accept_i (sb_can_accept),
      .dec_o           (dec)
  );

  // A memory-window lookup that may invalidate and report: not cancelled, not discarded, and
  // its read not taken by the scrubber (the arrays then return the scrubber's set).
  assign mem_lookup = rq_valid_q && !rq_cancel && !rq_discard && (rq_region_q == RegionMem) &&
                      (rq_q.op != LsuFence) && (rq_q.op != LsuFenceI) && !lookup_block &&
                      !dc_scr_slot;

  idscp_lsu_resp #(
      .Cfg(Cfg)
  ) u_resp (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .rq_valid_i      (rq_valid_q),
      .rq_i            (rq_q),
      .rq_h_i          (rq_h),
      .rq_line_i       (rq_line),
      .rq_cancel_i     (rq_cancel),
      .mem_lookup_i    (mem_lookup),
      .rq_block_be_i   (rq_block_be),
      .rq_block_wdata_i(rq_block_wdata),
      .cancel_i        (hart_cancel_i),
      .rq_discard_o    (rq_discard),
      .dec_i           (dec),
      .dc_hit_i        (dc_hit),
      .dc_hit_way_i    (dc_hit_way),
      .dc_rdata_i      (dc_rdata),
      .dc_ecc_single_i (dc_ecc_single),
      .dc_ecc_double_i (dc_ecc_double),
      .dc_syndrome_i   (dc_syndrome),
      .dc_tag_perr_i   (dc_tag_perr),
      .dc_inv_o        (dc_inv),
      .scr_ev_tag_i    (dc_scr_ev_tag),
      .scr_ev_data_i   (dc_scr_ev_data),
      .lsu_rsp_valid_o (lsu_rsp_valid_o),
      .lsu_rsp_o       (lsu_rsp_o),
      .wait_set_o      (wait_set),
      .wait_reason_o   (wait_reason),
      .resv1_set_o     (resv1_set),
      .resv1_write_o   (resv1_write),
      .ecc_fault_set_o (ecc_fault_set),
      .amo_valid_o     (amo_valid_q),
      .amo_hart_o      (amo_hart_q),
      .amo_addr_o      (amo_addr_q),
      .amo_way_o       (amo_way_q),
      .amo_wr_o        (amo_wr),
      .amo_result_o    (amo_result),
      .sb_st_valid_o   (sb_st_valid),
      .sb_st_hart_o    (sb_st_hart),
      .sb_st_addr_o    (sb_st_addr),
      .sb_st_strb_o    (sb_st_strb),
      .sb_st_data_o    (sb_st_data),
      .sb_st_nomerge_o (sb_st_nomerge),
      .err_data_o      (err_o[LsuErrData]),
      .err_tag_o       (err_o[LsuErrTag])
  );

  // ------------------------------------------------------------------------------------------
  // Reservation updates from cycle 0 (DTCM)
  // ------------------------------------------------------------------------------------------
  assign resv0_write = req_tcm_gnt && (req_region == RegionDtcm) &&
                       ((lsu_req_i.op == LsuStore) || (lsu_req_i.op == LsuSc) ||
                        (lsu_req_i.op == LsuAmo));
  // A DTCM SC clears its own reservation when the TCM takes it (a failed SC finds none).
  assign resv0_sc = req_tcm_gnt && (req_region == RegionDtcm) && (lsu_req_i.op == LsuSc);

  // ------------------------------------------------------------------------------------------
  // Memory-window path and bus side
  // ------------------------------------------------------------------------------------------
  idscp_lsu_mem #(
      .Cfg(Cfg)
  ) u_mem (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .rd_valid_i       (lsu_req_valid_i && (req_region == RegionMem) && !req_fence),
      .rd_addr_i        (lsu_req_i.addr),
      .rq_i             (rq_q),
      .lk_way_valid_o   (dc_way_valid),
      .lk_tag_perr_o    (dc_tag_perr),
      .lk_hit_o         (dc_hit),
      .lk_hit_way_o     (dc_hit_way),
      .lk_rdata_o       (dc_rdata),
      .lk_rdata_hi_o    (dc_rdata_hi),
      .lk_ecc_single_o  (dc_ecc_single),
      .lk_ecc_double_o  (dc_ecc_double),
      .lk_syndrome_o    (dc_syndrome),
      .lk_lru_way_o     (dc_lru_way),
      .lk_scr_slot_o    (dc_scr_slot),
      .lk_pf_bit_o      (dc_pf_bit),
      .lk_ms_match_o    (ms_lk_match),
      .lk_ms_idx_o      (ms_lk_idx),
      .lk_ms_excl_way_o (ms_excl_way),
      .ms_avail_o       (ms_avail),
      .ms_write_pend_o  (ms_write_pend),
      .ms_alloc_idx_o   (ms_alloc_idx),
      .st_en_i          (dec.dc_st_en),
      .st_be_i          (rq_block_be),
      .st_wdata_i       (rq_block_wdata),
      .inv_i            (dc_inv),
      .pf_clear_i       (dec.dc_pf_clear),
      .ms_alloc_i       (dec.ms_alloc),
      .ms_way_i         (dec.ms_way),
      .ms_pf_req_i      (dec.ms_pf_req),
      .amo_lk_i         (dec.amo_start),
      .amo_pend_i       (amo_valid_q),
      .amo_en_i         (amo_wr),
      .amo_addr_i       (amo_addr_q),
      .amo_way_i        (amo_way_q),
      .amo_data_i       (amo_result),
      .sb_st_valid_i    (sb_st_valid),
      .sb_st_hart_i     (sb_st_hart),
      .sb_st_addr_i     (sb_st_addr),
      .sb_st_strb_i     (sb_st_strb),
      .sb_st_data_i     (sb_st_data),
      .sb_st_nomerge_i  (sb_st_nomerge),
      .sb_can_accept_o  (sb_can_accept),
      .sb_free_o        (sb_free),
      .sb_pending_o     (sb_pending),
      .sb_retire_o      (sb_retire),
      .ms_done_o        (ms_done),
      .ms_done_err_o    (ms_done_err),
      .ms_done_poison_o (ms_done_poison),
      .ms_avail_evt_o   (ms_avail_evt),
      .ms_line_o        (ms_line),
      .ms_way_o         (ms_line_way),
      .pf_set_o         (ms_pf_set),
      .pf_excl_way_i    (pf_excl_way),
      .tag_inv_o        (dc_tag_inv),
      .tag_inv_set_o    (dc_tag_inv_set),
      .fill_prev_valid_o(dc_fill_prev_valid),
      .fill_prev_set_o  (dc_fill_prev_set),
      .sweep_busy_o     (dc_sweep_busy),
      .dc_inv_req_i     (dc_inv_req_i),
      .scrub_en_i       (dc_scrub_en_i),
      .scrub_interval_i (scrub_interval_i),
      .scr_ev_tag_o     (dc_scr_ev_tag),
      .scr_ev_data_o    (dc_scr_ev_data),
      .cancel_i         (hart_cancel_i),
      .ar_valid_o       (ms_ar_valid),
      .ar_o             (ms_ar),
      .ar_ready_i       (ms_ar_ready),
      .r_valid_i        (ms_r_valid),
      .r_i              (ax_r),
      .wr_valid_o       (sb_wr_valid),
      .wr_aw_o          (sb_aw),
      .wr_w_o           (sb_w),
      .wr_ready_i       (sb_wr_ready),
      .b_valid_i        (sb_b_valid),
      .b_i              (ax_b),
      .inj_i            (inj_i),
      .inj_done_o       (inj_done_o),
      .err_bus_o        (err_o[LsuErrBus]),
      .err_sb_o         (err_o[LsuErrStoreBuf]),
      .err_refill_o     (err_o[LsuErrRefill])
  );

  idscp_lsu_bus #(
      .Cfg(Cfg)
  ) u_bus (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .rq_valid_i      (rq_valid_q && !rq_cancel && !rq_discard),
      .rq_i            (rq_q),
      .rq_region_i     (rq_region_q),
      .rq_block_wdata_i(rq_block_wdata),
      .start_i         (dec.un_start),
      .consume_i       (dec.un_consume),
      .cancel_i        (hart_cancel_i),
      .un_held_match_o (un_held_match),
      .un_busy_o       (un_busy_lk),
      .un_rdata_o      (un_rdata),
      .un_rdata_hi_o   (un_rdata_hi),
      .un_err_o        (un_err),
      .un_poison_o     (un_poison),
      .un_ready_o      (un_ready),
      .un_busy_hart_o  (un_busy),
      .un_orphan_o     (un_orphan),
      .un_held_o       (un_held),
      .mshr_ar_valid_i (ms_ar_valid),
      .mshr_ar_i       (ms_ar),
      .mshr_ar_ready_o (ms_ar_ready),
      .mshr_r_valid_o  (ms_r_valid),
      .sb_wr_valid_i   (sb_wr_valid),
      .sb_aw_i         (sb_aw),
      .sb_w_i          (sb_w),
      .sb_wr_ready_o   (sb_wr_ready),
      .sb_b_valid_o    (sb_b_valid),
      .r_o             (ax_r),
      .b_o             (ax_b),
      .reg_req_valid_o (reg_req_valid_o),
      .reg_req_ready_i (reg_req_ready_i),
      .reg_req_o       (reg_req_o),
      .reg_rsp_valid_i (reg_rsp_valid_i),
      .reg_rsp_i       (reg_rsp_i),
      .axi_req_o       (axi_req_o),
      .axi_rsp_i       (axi_rsp_i)
  );

  // ------------------------------------------------------------------------------------------
  // Per-hart state
  // ------------------------------------------------------------------------------------------
  idscp_lsu_hart #(
      .Cfg(Cfg)
  ) u_hart (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .wait_set_i        (wait_set),
      .wait_hart_i       (rq_q.hart),
      .wait_reason_i     (wait_reason),
      .wait_mshr_i       (MshrIdxW'(dec.wait_mshr)),
      .mshr_done_i       (ms_done),
      .mshr_done_err_i   (ms_done_err),
      .mshr_done_poison_i(ms_done_poison),
      .mshr_line_i       (ms_line),
      .mshr_way_i        (ms_line_way),
      .mshr_avail_evt_i  (ms_avail_evt),
      .stbuf_retire_i    (sb_retire),
      .hart_pending_i    (sb_pending),
      .unc_ready_i       (un_ready),
      .sweep_busy_i      (dc_sweep_busy),
      .cancel_i          (hart_cancel_i),
      // A request the scrubber displaced was not looked up: it keeps the hart's eviction
      // protection and pending refill fault for its replay.
      .rq_seen_i         (rq_valid_q && !rq_discard && !dc_scr_slot),
      .rq_hart_i         (rq_q.hart),
      .rq_replay_i       (dec.replay),
      .lk_set_i          (rq_set),
      .prot_excl_way_o   (prot_excl_way),
      .pf_set_i          (ms_pf_set),
      .pf_excl_way_o     (pf_excl_way),
      .tag_inv_i         (dc_tag_inv),
      .tag_inv_set_i     (dc_tag_inv_set),
      .ecc_fault_set_i   (ecc_fault_set),
      .ecc_fault_line_i  (rq_line),
      .fault_pend_o      (fault_pend),
      .fault_line_o      (fault_line),
      .fault_poison_o    (fault_poison),
      .tcm_wr_snoop_i    (tcm_wr_snoop_i),
      .resv0_write_i     (resv0_write),
      .resv0_sc_i        (resv0_sc),
      .resv0_hart_i      (lsu_req_i.hart),
      .resv0_addr_i      (tcm_req_o.addr[31:2]),
      .resv0_block_i     (lsu_req_i.size == LsuSizeDouble),
      .resv1_set_i       (resv1_set),
      .resv1_clear_i     (dec.resv1_clear),
      .resv1_write_i     (resv1_write),
      .resv1_block_i     (rq_q.size == LsuSizeDouble),
      .resv1_hart_i      (rq_q.hart),
      .resv1_addr_i      (rq_q.addr[31:2]),
      .resv_valid_o      (resv_valid),
      .resv_addr_o       (resv_addr),
      .fi_start_i        (dec.fi_start),
      .fi_clear_i        (dec.fi_clear),
      .fi_done_o         (fi_done),
      .fi_idle_o         (fi_idle),
      .ic_inv_req_o      (ic_inv_req_o),
      .ic_inv_busy_i     (ic_inv_busy_i),
      .wake_o            (lsu_wake_o),
      .waiting_o         (waiting)
  );

  // ------------------------------------------------------------------------------------------
  // Status
  // ------------------------------------------------------------------------------------------
  assign dc_inv_busy_o = dc_sweep_busy;

  always_comb begin
    for (int unsigned h = 0; h < NumHarts; h++) begin
      // A cancelled hart's requests have no side effect and do not count; nor does an
      // orphaned uncached access (its late response is dropped by ID).
      hart_idle_o[h] = !waiting[h] && !(un_busy[h] && !un_orphan[h]) && !sb_pending[h] &&
                       !(rq_valid_q && (rq_q.hart == HartIdW'(h)) && !hart_cancel_i[h]) &&
                       !(amo_valid_q && (amo_hart_q == HartIdW'(h))) &&
                       !(lsu_req_valid_i && (lsu_req_i.hart == HartIdW'(h)) && !hart_cancel_i[h]);
      // An access captured, sent or held for its re-issue (an orphaned one is not the hart's
      // any more): the pipeline lets that re-issue retire before it halts the hart.
      hart_unc_pend_o[h] = (un_busy[h] && !un_orphan[h]) || un_held[h];
    end
  end

  // The word-level byte enables and data of the request stage are not used (the block-level
  // ones are); the MSHR index of a wait has two bits, of which MshrIdxW are used.
  logic unused_signals;
  assign unused_signals = ^{rq_word_be, rq_word_wdata, dec.wait_mshr};

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
  `IDSCP_ASSERT(TcmRspWhenGranted, tcm_rsp_valid_i == (rq_valid_q && rq_tcm_gnt_q))
  // Only a load (a read) reaches the TCM when it may be discarded.
  `IDSCP_ASSERT(DiscardedNoTcm,
                (rq_valid_q && rq_discard) |-> (!rq_tcm_gnt_q || (rq_q.op == LsuLoad)))
  `IDSCP_ASSERT_KNOWN(WakeKnown, lsu_wake_o)
  `IDSCP_ASSERT_KNOWN(IdleKnown, hart_idle_o)
  `IDSCP_ASSERT_KNOWN(UncPendKnown, hart_unc_pend_o)
  // No uncached access starts for a hart that halts.
  `IDSCP_ASSERT(NoUncStartOnHold, dec.un_start |-> !hart_unc_hold_i[rq_h])
  `IDSCP_ASSERT_KNOWN(RegReqValidKnown, reg_req_valid_o)
  `IDSCP_ASSERT_KNOWN(IcInvReqKnown, ic_inv_req_o)
  `IDSCP_ASSERT_KNOWN(DcInvBusyKnown, dc_inv_busy_o)
  `IDSCP_ASSERT_KNOWN(AxiWValidKnown, axi_req_o.w_valid)
  `IDSCP_ASSERT_KNOWN(ErrBusKnown, err_o[LsuErrBus].valid)
  `IDSCP_ASSERT_KNOWN_IF(ErrBusEventKnown, err_o[LsuErrBus], err_o[LsuErrBus].valid)
  `IDSCP_ASSERT_KNOWN(ErrSbKnown, err_o[LsuErrStoreBuf].valid)
  `IDSCP_ASSERT_KNOWN(ErrRefillKnown, err_o[LsuErrRefill].valid)
  `IDSCP_ASSERT_KNOWN(InjDoneKnown, {inj_done_o[LsuInjTag], inj_done_o[LsuInjData],
                                     inj_done_o[LsuInjStoreBuf]})

endmodule
