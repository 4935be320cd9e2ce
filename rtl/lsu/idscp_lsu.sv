// Compute core load-store unit with its write-through data cache.
//
// Serves the pipeline's memory stage for every hart: one request per cycle (lsu_req_valid_i),
// always accepted, answered exactly one cycle later (lsu_rsp_valid_o). Cycle 0 decodes the
// region, reads the cache arrays and drives the TCM request from the pipeline's registers; the
// request stage (rq_*) holds the request in cycle 1, where the tag compare, SECDED decode, the
// decisions and the response are made. A request that cannot complete is answered with replay
// and the hart's lsu_wake_o bit pulses when it may retry (idscp_lsu_hart). Paths: ITCM/DTCM on
// the TCM port (not granted: replay, wake next cycle), the memory window through the cache, the
// MSHRs and the store buffer, the device window and the peripherals once per access through
// the uncached slots (replay, then the held result), unmapped addresses fault. AXI4 traffic
// leaves through idscp_lsu_axi with registered outputs. Error events leave from registers.
// hart_cancel_i (level) drops the hart's waits, reservation, protection, pending fault, held
// uncached result and prefetch stream and refuses its requests (replay, no wake, no side
// effect); an uncached access in flight is orphaned and its response dropped by ID; refills and
// accepted stores complete. tcm_wr_snoop_i breaks reservations on DTCM writes of other ports.
// inj_i arms injections into the tag, data and store-buffer arrays.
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
    // Instruction cache invalidate (FENCE.I)
    output logic ic_inv_req_o,  // one-cycle pulse
    input logic ic_inv_busy_i,  // high from the next cycle until done
    // Data cache invalidate (system control)
    input logic dc_inv_req_i,  // one-cycle pulse
    output logic dc_inv_busy_o,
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
  localparam int unsigned TagW = 32 - IdxW - LineOffW;
  localparam int unsigned NumMshr = Cfg.NumMshr;
  localparam int unsigned SbEntries = Cfg.StoreBufEntries;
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
      .rq_word_wdata_o (rq_word_wdata)
  );

  // ------------------------------------------------------------------------------------------
  // Submodule signals
  // ------------------------------------------------------------------------------------------
  // Data cache
  logic        [           Ways-1:0]                dc_way_hit;
  logic        [           Ways-1:0]                dc_way_valid;
  logic        [           Ways-1:0]                dc_tag_perr;
  logic                                             dc_hit;
  logic                                             dc_hit_way;
  logic        [               31:0]                dc_rdata;
  logic                                             dc_ecc_single;
  logic                                             dc_ecc_double;
  logic        [                6:0]                dc_syndrome;
  logic                                             dc_st_en;
  logic        [           Ways-1:0]                dc_inv;
  logic                                             dc_fill_gnt;
  logic        [           Ways-1:0]                dc_tag_inv;
  logic        [           IdxW-1:0]                dc_tag_inv_set;
  logic                                             dc_fill_prev_valid;
  logic        [           IdxW-1:0]                dc_fill_prev_set;
  logic                                             dc_sweep_busy;
  logic                                             dc_pf_bit;
  logic                                             dc_pf_clear;
  logic                                             dc_pf_hit;
  logic        [           Ways-1:0]                dc_pf_way_valid;
  // MSHRs
  logic                                             ms_lk_match;
  logic        [       MshrIdxW-1:0]                ms_lk_idx;
  logic        [           Ways-1:0]                ms_excl_way;
  logic                                             ms_avail;
  logic                                             ms_write_pend;
  logic                                             ms_alloc;
  logic                                             ms_way;
  logic        [       MshrIdxW-1:0]                ms_alloc_idx;
  logic                                             ms_pf_req;
  logic                                             ms_pf_probe;
  logic        [           IdxW-1:0]                ms_pf_probe_set;
  logic        [      LineAddrW-1:0]                ms_pf_line;
  logic                                             ms_fill_pf;
  logic                                             ms_ar_valid;
  axi_mgr_ax_t                                      ms_ar;
  logic                                             ms_ar_ready;
  logic                                             ms_fill_req;
  logic        [           IdxW-1:0]                ms_fill_set;
  logic                                             ms_fill_way;
  logic        [           TagW-1:0]                ms_fill_tag;
  logic        [LineWords*CodeW-1:0]                ms_fill_data;
  logic        [        NumMshr-1:0]                ms_done;
  logic        [        NumMshr-1:0]                ms_done_err;
  logic        [        NumMshr-1:0]                ms_done_poison;
  logic                                             ms_avail_evt;
  logic        [        NumMshr-1:0][LineAddrW-1:0] ms_line;
  logic        [        NumMshr-1:0]                ms_line_way;
  logic                                             ms_busy;
  // Store buffer
  logic                                             sb_st_valid;
  logic        [        HartIdW-1:0]                sb_st_hart;
  logic        [               31:0]                sb_st_addr;
  logic        [                7:0]                sb_st_strb;
  logic        [               63:0]                sb_st_data;
  logic                                             sb_st_nomerge;
  logic                                             sb_can_accept;
  logic                                             sb_free;
  logic        [      SbEntries-1:0]                sb_lk_line_entries;
  logic        [      SbEntries-1:0]                sb_valid;
  logic                                             sb_pf_line_hit;
  logic        [       NumHarts-1:0]                sb_pending;
  logic                                             sb_retire;
  logic                                             sb_wr_valid;
  axi_mgr_ax_t                                      sb_aw;
  axi_mgr_w_t                                       sb_w;
  logic                                             sb_wr_ready;
  // Uncached slots
  logic                                             un_start;
  logic                                             un_consume;
  logic                                             un_held_match;
  logic                                             un_busy_lk;
  logic        [               31:0]                un_rdata;
  logic                                             un_err;
  logic                                             un_poison;
  logic        [       NumHarts-1:0]                un_orphan;
  logic        [       NumHarts-1:0]                un_ready;
  logic        [       NumHarts-1:0]                un_busy;
  logic                                             un_ar_valid;
  axi_mgr_ax_t                                      un_ar;
  logic                                             un_ar_ready;
  logic                                             un_wr_valid;
  axi_mgr_ax_t                                      un_aw;
  axi_mgr_w_t                                       un_w;
  logic                                             un_wr_ready;
  // AXI4 responses
  logic                                             ax_mshr_r_valid;
  logic                                             ax_unc_r_valid;
  axi_mgr_r_t                                       ax_r;
  logic                                             ax_sb_b_valid;
  logic                                             ax_unc_b_valid;
  axi_mgr_b_t                                       ax_b;
  // Harts
  logic                                             wait_set;
  lsu_wait_e                                        wait_reason;
  logic        [       MshrIdxW-1:0]                wait_mshr;
  logic        [           Ways-1:0]                prot_excl_way;
  logic        [           Ways-1:0]                pf_excl_way;
  logic        [       NumHarts-1:0]                fault_pend;
  logic        [       NumHarts-1:0][LineAddrW-1:0] fault_line;
  logic        [       NumHarts-1:0]                fault_poison;
  logic                                             resv1_set;
  logic                                             resv1_clear;
  logic                                             resv1_write;
  logic                                             resv0_write;
  logic                                             resv0_sc;
  logic                                             fi_start;
  logic                                             fi_clear;
  logic        [       NumHarts-1:0]                fi_done;
  logic                                             fi_idle;
  logic        [       NumHarts-1:0]                waiting;

  // ------------------------------------------------------------------------------------------
  // AMO second cycle (cycle 2): arithmetic, then the write into the cache and store buffer
  // ------------------------------------------------------------------------------------------
  logic                                             amo_start;
  logic                                             amo_start_nowr;
  logic                                             amo_valid_q;
  logic        [        HartIdW-1:0]                amo_hart_q;
  logic        [               31:0]                amo_addr_q;
  idscp_amo_e                                       amo_op_q;
  logic        [               31:0]                amo_operand_q;
  logic        [               31:0]                amo_old_q;
  logic                                             amo_way_q;
  logic                                             amo_nowr_q;
  logic        [               31:0]                amo_result;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      amo_valid_q <= 1'b0;
    end else begin
      amo_valid_q <= amo_start;
    end
  end

  always_ff @(posedge clk_i) begin
    if (amo_start) begin
      amo_hart_q    <= rq_q.hart;
      amo_addr_q    <= rq_q.addr;
      amo_op_q      <= rq_q.amo;
      amo_operand_q <= rq_q.wdata;
      amo_old_q     <= dc_rdata;
      amo_way_q     <= dc_hit_way;
      amo_nowr_q    <= amo_start_nowr;
    end
  end

  idscp_lsu_amo u_amo (
      .amo_i    (amo_op_q),
      .old_i    (amo_old_q),
      .operand_i(amo_operand_q),
      .result_o (amo_result)
  );

  // ------------------------------------------------------------------------------------------
  // Cycle 1 decisions
  // ------------------------------------------------------------------------------------------
  logic        rsp_replay;
  logic        rsp_fault;
  logic        rsp_poison;
  logic [31:0] rsp_rdata;
  logic        st_stbuf;  // the request stage's store enters the store buffer
  logic        mem_ecc_err;

  assign mem_ecc_err = dc_hit && (dc_ecc_single || dc_ecc_double);

  idscp_lsu_decide #(
      .Cfg(Cfg)
  ) u_decide (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .rq_valid_i      (rq_valid_q),
      .rq_i            (rq_q),
      .rq_region_i     (rq_region_q),
      .rq_cancel_i     (rq_cancel),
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
      .un_rdata_i      (un_rdata),
      .un_err_i        (un_err),
      .un_poison_i     (un_poison),
      .sweep_busy_i    (dc_sweep_busy),
      .amo_busy_i      (amo_valid_q),
      .fill_prev_hit_i (dc_fill_prev_valid && (dc_fill_prev_set == rq_set)),
      .dc_hit_i        (dc_hit),
      .dc_way_valid_i  (dc_way_valid),
      .dc_rdata_i      (dc_rdata),
      .dc_ecc_single_i (dc_ecc_single),
      .dc_ecc_double_i (dc_ecc_double),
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
      .rsp_replay_o    (rsp_replay),
      .rsp_fault_o     (rsp_fault),
      .rsp_poison_o    (rsp_poison),
      .rsp_rdata_o     (rsp_rdata),
      .wait_set_o      (wait_set),
      .wait_reason_o   (wait_reason),
      .wait_mshr_o     (wait_mshr),
      .st_stbuf_o      (st_stbuf),
      .dc_st_en_o      (dc_st_en),
      .ms_alloc_o      (ms_alloc),
      .ms_way_o        (ms_way),
      .dc_pf_clear_o   (dc_pf_clear),
      .ms_pf_req_o     (ms_pf_req),
      .un_start_o      (un_start),
      .un_consume_o    (un_consume),
      .resv1_set_o     (resv1_set),
      .resv1_clear_o   (resv1_clear),
      .resv1_write_o   (resv1_write),
      .fi_start_o      (fi_start),
      .fi_clear_o      (fi_clear),
      .amo_start_o     (amo_start),
      .amo_start_nowr_o(amo_start_nowr)
  );

  // Invalidation: the hit way on a data ECC error, any way with a tag parity error.
  logic mem_lookup;

  assign mem_lookup = rq_valid_q && !rq_cancel && (rq_region_q == RegionMem) &&
                      (rq_q.op != LsuFence) && (rq_q.op != LsuFenceI) && !dc_sweep_busy;

  always_comb begin
    dc_inv = '0;
    if (mem_lookup) begin
      dc_inv = dc_tag_perr;
      if (mem_ecc_err) begin
        dc_inv[(Ways==2)?dc_hit_way : 1'b0] = 1'b1;
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Store buffer write: a store of the request stage, or an AMO's result in its cycle 2
  // ------------------------------------------------------------------------------------------
  always_comb begin
    if (amo_valid_q) begin
      sb_st_valid = 1'b1;
      sb_st_hart  = amo_hart_q;
      sb_st_addr  = amo_addr_q;
      sb_st_strb    = amo_addr_q[2] ? StrbUpperWord : StrbLowerWord;
      sb_st_data    = {2{amo_result}};
      sb_st_nomerge = 1'b1;
    end else begin
      sb_st_valid = st_stbuf;
      sb_st_hart  = rq_q.hart;
      sb_st_addr  = rq_q.addr;
      sb_st_strb  = rq_q.addr[2] ? {rq_word_be, 4'b0000} : {4'b0000, rq_word_be};
      sb_st_data    = {2{rq_word_wdata}};
      sb_st_nomerge = (rq_q.op == LsuSc);
    end
  end

  // ------------------------------------------------------------------------------------------
  // Reservation updates from cycle 0 (DTCM)
  // ------------------------------------------------------------------------------------------
  assign resv0_write = req_tcm_gnt && (req_region == RegionDtcm) &&
                       ((lsu_req_i.op == LsuStore) || (lsu_req_i.op == LsuSc) ||
                        (lsu_req_i.op == LsuAmo));
  // A DTCM SC clears its own reservation when the TCM takes it (a failed SC finds none).
  assign resv0_sc = req_tcm_gnt && (req_region == RegionDtcm) && (lsu_req_i.op == LsuSc);

  // A prefetch must not read memory older than a buffered store, nor one written in this cycle.
  logic pf_stbuf_hit;

  assign pf_stbuf_hit = sb_pf_line_hit || (sb_st_valid && (sb_st_addr[31:LineOffW] == ms_pf_line));

  // A store lost to a store-buffer parity error may already be in a cache line that memory will
  // never match: the whole cache is invalidated (the event pulse starts the sweep).
  logic sweep_start;

  assign sweep_start = dc_inv_req_i || err_o[LsuErrStoreBuf].valid;

  // ------------------------------------------------------------------------------------------
  // Submodules
  // ------------------------------------------------------------------------------------------
  idscp_lsu_dcache #(
      .Cfg(Cfg)
  ) u_dcache (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .rd_valid_i       (lsu_req_valid_i && (req_region == RegionMem) && !req_fence),
      .rd_addr_i        (lsu_req_i.addr),
      .lk_addr_i        (rq_q.addr),
      .lk_way_hit_o     (dc_way_hit),
      .lk_way_valid_o   (dc_way_valid),
      .lk_tag_perr_o    (dc_tag_perr),
      .lk_hit_o         (dc_hit),
      .lk_hit_way_o     (dc_hit_way),
      .lk_rdata_o       (dc_rdata),
      .lk_ecc_single_o  (dc_ecc_single),
      .lk_ecc_double_o  (dc_ecc_double),
      .lk_syndrome_o    (dc_syndrome),
      .st_en_i          (dc_st_en),
      .st_be_i          (rq_word_be),
      .st_wdata_i       (rq_word_wdata),
      .amo_pend_i       (amo_valid_q),
      .amo_en_i         (amo_valid_q && !amo_nowr_q),
      .amo_addr_i       (amo_addr_q),
      .amo_way_i        (amo_way_q),
      .amo_data_i       (amo_result),
      .inv_i            (dc_inv),
      .fill_req_i       (ms_fill_req),
      .fill_set_i       (ms_fill_set),
      .fill_way_i       (ms_fill_way),
      .fill_tag_i       (ms_fill_tag),
      .fill_data_i      (ms_fill_data),
      .fill_gnt_o       (dc_fill_gnt),
      .fill_pf_i        (ms_fill_pf),
      .pf_rd_valid_i    (ms_pf_probe),
      .pf_rd_set_i      (ms_pf_probe_set),
      .pf_lk_line_i     (ms_pf_line),
      .pf_lk_hit_o      (dc_pf_hit),
      .pf_lk_way_valid_o(dc_pf_way_valid),
      .lk_pf_bit_o      (dc_pf_bit),
      .lk_pf_clear_i    (dc_pf_clear),
      .tag_inv_o        (dc_tag_inv),
      .tag_inv_set_o    (dc_tag_inv_set),
      .fill_prev_valid_o(dc_fill_prev_valid),
      .fill_prev_set_o  (dc_fill_prev_set),
      .sweep_start_i    (sweep_start),
      .sweep_busy_o     (dc_sweep_busy),
      .inj_tag_i        (inj_i[LsuInjTag]),
      .inj_data_i       (inj_i[LsuInjData]),
      .inj_tag_done_o   (inj_done_o[LsuInjTag]),
      .inj_data_done_o  (inj_done_o[LsuInjData])
  );

  idscp_lsu_mshr #(
      .Cfg(Cfg)
  ) u_mshr (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .lk_line_i           (rq_line),
      .lk_match_o          (ms_lk_match),
      .lk_idx_o            (ms_lk_idx),
      .lk_excl_way_o       (ms_excl_way),
      .avail_o             (ms_avail),
      .write_pend_o        (ms_write_pend),
      .alloc_i             (ms_alloc),
      .alloc_way_i         (ms_way),
      .alloc_sb_wait_i     (sb_lk_line_entries),
      .sb_valid_i          (sb_valid),
      .alloc_idx_o         (ms_alloc_idx),
      .pf_req_i            (ms_pf_req),
      .pf_hart_i           (rq_q.hart),
      .pf_line_i           (rq_line + 1'b1),
      .pf_probe_o          (ms_pf_probe),
      .pf_probe_set_o      (ms_pf_probe_set),
      .pf_line_o           (ms_pf_line),
      .pf_probe_hit_i      (dc_pf_hit),
      .pf_probe_way_valid_i(dc_pf_way_valid),
      .pf_fill_prev_i      (dc_fill_prev_valid && (dc_fill_prev_set == ms_pf_line[IdxW-1:0])),
      .pf_prot_excl_i      (pf_excl_way),
      .pf_stbuf_hit_i      (pf_stbuf_hit),
      .sweep_start_i       (sweep_start),
      .cancel_i            (hart_cancel_i),
      .ar_valid_o          (ms_ar_valid),
      .ar_o                (ms_ar),
      .ar_ready_i          (ms_ar_ready),
      .r_valid_i           (ax_mshr_r_valid),
      .r_i                 (ax_r),
      .fill_req_o          (ms_fill_req),
      .fill_set_o          (ms_fill_set),
      .fill_way_o          (ms_fill_way),
      .fill_tag_o          (ms_fill_tag),
      .fill_data_o         (ms_fill_data),
      .fill_pf_o           (ms_fill_pf),
      .fill_gnt_i          (dc_fill_gnt),
      .done_o              (ms_done),
      .done_err_o          (ms_done_err),
      .done_poison_o       (ms_done_poison),
      .burst_err_o         (err_o[LsuErrRefill]),
      .avail_evt_o         (ms_avail_evt),
      .line_o              (ms_line),
      .way_o               (ms_line_way),
      .busy_o              (ms_busy)
  );

  idscp_lsu_stbuf #(
      .Cfg(Cfg)
  ) u_stbuf (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .st_valid_i       (sb_st_valid),
      .st_hart_i        (sb_st_hart),
      .st_addr_i        (sb_st_addr),
      .st_strb_i        (sb_st_strb),
      .st_data_i        (sb_st_data),
      .st_nomerge_i     (sb_st_nomerge),
      .can_accept_o     (sb_can_accept),
      .free_o           (sb_free),
      .lk_line_i        (rq_line),
      .lk_line_entries_o(sb_lk_line_entries),
      .valid_o          (sb_valid),
      .pf_line_i        (ms_pf_line),
      .pf_line_hit_o    (sb_pf_line_hit),
      .hart_pending_o   (sb_pending),
      .retire_o         (sb_retire),
      .wr_valid_o       (sb_wr_valid),
      .wr_aw_o          (sb_aw),
      .wr_w_o           (sb_w),
      .wr_ready_i       (sb_wr_ready),
      .b_valid_i        (ax_sb_b_valid),
      .b_hart_i         (HartIdW'(ax_b.id.index)),
      .b_resp_i         (ax_b.resp),
      .inj_i            (inj_i[LsuInjStoreBuf]),
      .inj_done_o       (inj_done_o[LsuInjStoreBuf]),
      .err_o            (err_o[LsuErrBus]),
      .perr_o           (err_o[LsuErrStoreBuf])
  );

  idscp_lsu_unc #(
      .Cfg(Cfg)
  ) u_unc (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (un_start),
      .start_hart_i   (rq_q.hart),
      .start_reg_i    (rq_region_q == RegionPeriph),
      .start_we_i     (rq_q.op == LsuStore),
      .start_addr_i   (rq_q.addr),
      .start_size_i   (rq_q.size),
      .start_wdata_i  (rq_word_wdata),
      .start_priv_i   (rq_q.priv_m),
      .consume_i      (un_consume),
      .cancel_i       (hart_cancel_i),
      .lk_valid_i     (rq_valid_q && !rq_cancel),
      .lk_uncached_i  ((rq_region_q == RegionDev) || (rq_region_q == RegionPeriph)),
      .lk_hart_i      (rq_q.hart),
      .lk_we_i        (rq_q.op == LsuStore),
      .lk_addr_i      (rq_q.addr),
      .lk_size_i      (rq_q.size),
      .lk_wdata_i     (rq_word_wdata),
      .lk_held_match_o(un_held_match),
      .lk_busy_o      (un_busy_lk),
      .lk_rdata_o     (un_rdata),
      .lk_err_o       (un_err),
      .lk_poison_o    (un_poison),
      .ready_o        (un_ready),
      .busy_o         (un_busy),
      .orphan_o       (un_orphan),
      .ar_valid_o     (un_ar_valid),
      .ar_o           (un_ar),
      .ar_ready_i     (un_ar_ready),
      .wr_valid_o     (un_wr_valid),
      .wr_aw_o        (un_aw),
      .wr_w_o         (un_w),
      .wr_ready_i     (un_wr_ready),
      .r_valid_i      (ax_unc_r_valid),
      .r_i            (ax_r),
      .b_valid_i      (ax_unc_b_valid),
      .b_i            (ax_b),
      .reg_req_valid_o(reg_req_valid_o),
      .reg_req_ready_i(reg_req_ready_i),
      .reg_req_o      (reg_req_o),
      .reg_rsp_valid_i(reg_rsp_valid_i),
      .reg_rsp_i      (reg_rsp_i)
  );

  idscp_lsu_axi u_axi (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .mshr_ar_valid_i(ms_ar_valid),
      .mshr_ar_i      (ms_ar),
      .mshr_ar_ready_o(ms_ar_ready),
      .unc_ar_valid_i (un_ar_valid),
      .unc_ar_i       (un_ar),
      .unc_ar_ready_o (un_ar_ready),
      .sb_wr_valid_i  (sb_wr_valid),
      .sb_aw_i        (sb_aw),
      .sb_w_i         (sb_w),
      .sb_wr_ready_o  (sb_wr_ready),
      .unc_wr_valid_i (un_wr_valid),
      .unc_aw_i       (un_aw),
      .unc_w_i        (un_w),
      .unc_wr_ready_o (un_wr_ready),
      .mshr_r_valid_o (ax_mshr_r_valid),
      .unc_r_valid_o  (ax_unc_r_valid),
      .r_o            (ax_r),
      .sb_b_valid_o   (ax_sb_b_valid),
      .unc_b_valid_o  (ax_unc_b_valid),
      .b_o            (ax_b),
      .axi_req_o      (axi_req_o),
      .axi_rsp_i      (axi_rsp_i)
  );

  idscp_lsu_hart #(
      .Cfg(Cfg)
  ) u_hart (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .wait_set_i        (wait_set),
      .wait_hart_i       (rq_q.hart),
      .wait_reason_i     (wait_reason),
      .wait_mshr_i       (wait_mshr),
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
      .rq_seen_i         (rq_valid_q),
      .rq_hart_i         (rq_q.hart),
      .lk_set_i          (rq_set),
      .prot_excl_way_o   (prot_excl_way),
      .pf_set_i          (ms_pf_line[IdxW-1:0]),
      .pf_excl_way_o     (pf_excl_way),
      .tag_inv_i         (dc_tag_inv),
      .tag_inv_set_i     (dc_tag_inv_set),
      .fault_pend_o      (fault_pend),
      .fault_line_o      (fault_line),
      .fault_poison_o    (fault_poison),
      .tcm_wr_snoop_i    (tcm_wr_snoop_i),
      .resv0_write_i     (resv0_write),
      .resv0_sc_i        (resv0_sc),
      .resv0_hart_i      (lsu_req_i.hart),
      .resv0_addr_i      (lsu_req_i.addr[31:2]),
      .resv1_set_i       (resv1_set),
      .resv1_clear_i     (resv1_clear),
      .resv1_write_i     (resv1_write),
      .resv1_hart_i      (rq_q.hart),
      .resv1_addr_i      (rq_q.addr[31:2]),
      .resv_valid_o      (resv_valid),
      .resv_addr_o       (resv_addr),
      .fi_start_i        (fi_start),
      .fi_clear_i        (fi_clear),
      .fi_done_o         (fi_done),
      .fi_idle_o         (fi_idle),
      .ic_inv_req_o      (ic_inv_req_o),
      .ic_inv_busy_i     (ic_inv_busy_i),
      .wake_o            (lsu_wake_o),
      .waiting_o         (waiting)
  );

  // ------------------------------------------------------------------------------------------
  // Response
  // ------------------------------------------------------------------------------------------
  assign lsu_rsp_valid_o  = rq_valid_q;
  assign lsu_rsp_o.hart   = rq_q.hart;
  assign lsu_rsp_o.replay = rsp_replay;
  assign lsu_rsp_o.fault  = rsp_fault;
  assign lsu_rsp_o.poison = rsp_poison;
  assign lsu_rsp_o.rdata  = rsp_rdata;
  assign lsu_rsp_o.rdata_hi = '0;  // register-pair loads are not performed yet

  assign dc_inv_busy_o    = dc_sweep_busy;

  always_comb begin
    for (int unsigned h = 0; h < NumHarts; h++) begin
      // A cancelled hart's requests have no side effect and do not count; nor does an
      // orphaned uncached access (its late response is dropped by ID).
      hart_idle_o[h] = !waiting[h] && !(un_busy[h] && !un_orphan[h]) && !sb_pending[h] &&
                       !(rq_valid_q && (rq_q.hart == HartIdW'(h)) && !hart_cancel_i[h]) &&
                       !(amo_valid_q && (amo_hart_q == HartIdW'(h))) &&
                       !(lsu_req_valid_i && (lsu_req_i.hart == HartIdW'(h)) && !hart_cancel_i[h]);
    end
  end

  // ------------------------------------------------------------------------------------------
  // Cache error events (one cycle after the response)
  // ------------------------------------------------------------------------------------------
  idscp_err_event_t err_data_d;
  idscp_err_event_t err_tag_d;
  idscp_err_event_t err_data_q;
  idscp_err_event_t err_tag_q;

  always_comb begin
    err_data_d                = ErrEventNone;
    err_data_d.valid          = mem_lookup && mem_ecc_err;
    err_data_d.src            = ErrSrcDcacheData;
    // Correctable also for a double error: the line is clean and is refetched from memory.
    err_data_d.sev            = SevCorrectable;
    err_data_d.addr           = PhysAddrW'({rq_q.addr[31:2], 2'b00});
    err_data_d.syndrome       = {1'b0, dc_syndrome};
    err_data_d.requester.kind = SrcHart;
    err_data_d.requester.hart = rq_q.hart;
    err_tag_d                 = ErrEventNone;
    err_tag_d.valid           = mem_lookup && (|dc_tag_perr);
    err_tag_d.src             = ErrSrcDcacheTag;
    err_tag_d.sev             = SevCorrectable;
    err_tag_d.addr            = PhysAddrW'({rq_line, LineOffW'(0)});
    err_tag_d.syndrome        = 8'(dc_tag_perr);
    err_tag_d.requester.kind  = SrcHart;
    err_tag_d.requester.hart  = rq_q.hart;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_data_q <= ErrEventNone;
      err_tag_q  <= ErrEventNone;
    end else begin
      err_data_q <= err_data_d;
      err_tag_q  <= err_tag_d;
    end
  end

  assign err_o[LsuErrData] = err_data_q;
  assign err_o[LsuErrTag]  = err_tag_q;

  // Only the way-level hit vector's OR and the MSHR busy flag are used above.
  logic unused_signals;
  assign unused_signals = ^{dc_way_hit, ms_busy};

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
  `IDSCP_ASSERT(TcmRspWhenGranted, tcm_rsp_valid_i == (rq_valid_q && rq_tcm_gnt_q))
  `IDSCP_ASSERT(ReplayXorFault, lsu_rsp_valid_o |-> !(rsp_replay && rsp_fault))
  `IDSCP_ASSERT(PoisonIsFault, lsu_rsp_valid_o |-> (!rsp_poison || rsp_fault))
  `IDSCP_ASSERT(OneStoreBufWriter, !(amo_valid_q && st_stbuf))
  `IDSCP_ASSERT(AmoNotBackToBack, !(amo_valid_q && amo_start))
  `IDSCP_ASSERT(WaitOnlyOnReplay, wait_set |-> rsp_replay)
  `IDSCP_ASSERT_KNOWN(RspValidKnown, lsu_rsp_valid_o)
  `IDSCP_ASSERT_KNOWN_IF(RspKnown, lsu_rsp_o, lsu_rsp_valid_o)
  `IDSCP_ASSERT_KNOWN(WakeKnown, lsu_wake_o)
  `IDSCP_ASSERT_KNOWN(IdleKnown, hart_idle_o)
  `IDSCP_ASSERT_KNOWN(RegReqValidKnown, reg_req_valid_o)
  `IDSCP_ASSERT_KNOWN(IcInvReqKnown, ic_inv_req_o)
  `IDSCP_ASSERT_KNOWN(DcInvBusyKnown, dc_inv_busy_o)
  `IDSCP_ASSERT_KNOWN(AxiAwValidKnown, axi_req_o.aw_valid)
  `IDSCP_ASSERT_KNOWN(AxiWValidKnown, axi_req_o.w_valid)
  `IDSCP_ASSERT_KNOWN(AxiArValidKnown, axi_req_o.ar_valid)
  `IDSCP_ASSERT_KNOWN(ErrDataKnown, err_o[LsuErrData].valid)
  `IDSCP_ASSERT_KNOWN(ErrTagKnown, err_o[LsuErrTag].valid)
  `IDSCP_ASSERT_KNOWN(ErrBusKnown, err_o[LsuErrBus].valid)
  `IDSCP_ASSERT_KNOWN_IF(ErrDataEventKnown, err_o[LsuErrData], err_o[LsuErrData].valid)
  `IDSCP_ASSERT_KNOWN_IF(ErrTagEventKnown, err_o[LsuErrTag], err_o[LsuErrTag].valid)
  `IDSCP_ASSERT_KNOWN_IF(ErrBusEventKnown, err_o[LsuErrBus], err_o[LsuErrBus].valid)
  `IDSCP_ASSERT_KNOWN(ErrSbKnown, err_o[LsuErrStoreBuf].valid)
  `IDSCP_ASSERT_KNOWN(ErrRefillKnown, err_o[LsuErrRefill].valid)
  `IDSCP_ASSERT_KNOWN(InjDoneKnown, {inj_done_o[LsuInjTag], inj_done_o[LsuInjData],
                                     inj_done_o[LsuInjStoreBuf]})

endmodule
