// Load-store unit bus side: per-hart uncached slots and the AXI4 client port.
//
// Connects idscp_lsu_unc (device-window and peripheral accesses of the request stage's hart,
// performed once, their results held and parked for the replay; the register bus) with
// idscp_lsu_axi (registered AXI4 outputs, arbitration of the refill reads, the uncached reads
// and writes and the store-buffer writes, R and B routed back by ID class). The uncached
// access is taken from the request stage: start_i captures it at the end of cycle 1, the lookup
// reports its slot in the same cycle. Latency and handshakes are those of the two submodules.
module idscp_lsu_bus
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
    // Request stage
    input logic rq_valid_i,  // a request that may use its hart's slot (not cancelled or
                             // discarded)
    input lsu_req_t rq_i,
    input idscp_region_e rq_region_i,
    input logic [63:0] rq_block_wdata_i,
    input logic start_i,  // capture the access at the end of cycle 1
    input logic consume_i,  // the access takes its held or parked result
    input logic [NumHarts-1:0] cancel_i,
    output logic un_held_match_o,
    output logic un_busy_o,
    output logic [31:0] un_rdata_o,
    output logic [31:0] un_rdata_hi_o,
    output logic un_err_o,
    output logic un_poison_o,
    // Per-hart slot status
    output logic [NumHarts-1:0] un_ready_o,
    output logic [NumHarts-1:0] un_busy_hart_o,
    output logic [NumHarts-1:0] un_orphan_o,
    output logic [NumHarts-1:0] un_held_o,
    // Refill reads and store-buffer writes
    input logic mshr_ar_valid_i,
    input axi_mgr_ax_t mshr_ar_i,
    output logic mshr_ar_ready_o,
    output logic mshr_r_valid_o,
    input logic sb_wr_valid_i,
    input axi_mgr_ax_t sb_aw_i,
    input axi_mgr_w_t sb_w_i,
    output logic sb_wr_ready_o,
    output logic sb_b_valid_o,
    output axi_mgr_r_t r_o,
    output axi_mgr_b_t b_o,
    // Register bus
    output logic reg_req_valid_o,
    input logic reg_req_ready_i,
    output idscp_reg_req_t reg_req_o,
    input logic reg_rsp_valid_i,
    input idscp_reg_rsp_t reg_rsp_i,
    // AXI4 client port of the AXI4 manager
    output axi_mgr_req_t axi_req_o,
    input axi_mgr_rsp_t axi_rsp_i
);

  `include "idscp_assert.svh"

  logic        un_ar_valid;
  axi_mgr_ax_t un_ar;
  logic        un_ar_ready;
  logic        un_wr_valid;
  axi_mgr_ax_t un_aw;
  axi_mgr_w_t  un_w;
  logic        un_wr_ready;
  logic        unc_r_valid;
  logic        unc_b_valid;
  logic        rq_store;
  logic        rq_uncached;

  assign rq_store = (rq_i.op == LsuStore);
  // A device or peripheral load or store that the region rules let through: LR, SC, AMOs and
  // 8-byte register-bus accesses fault without touching the held or parked result.
  assign rq_uncached = ((rq_region_i == RegionDev) || (rq_region_i == RegionPeriph)) &&
                       ((rq_i.op == LsuLoad) || (rq_i.op == LsuStore)) &&
                       !((rq_region_i == RegionPeriph) && (rq_i.size == LsuSizeDouble));

  // The uncached slots use the request's address, size, hart, operation and privilege.
  logic unused_rq;
  assign unused_rq = ^{rq_i.amo, rq_i.sign_ext, rq_i.wdata, rq_i.wdata_hi};

  idscp_lsu_unc #(
      .Cfg(Cfg)
  ) u_unc (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (start_i),
      .start_hart_i   (rq_i.hart),
      .start_reg_i    (rq_region_i == RegionPeriph),
      .start_we_i     (rq_store),
      .start_addr_i   (rq_i.addr),
      .start_size_i   (rq_i.size),
      .start_wdata_i  (rq_block_wdata_i),
      .start_priv_i   (rq_i.priv_m),
      .consume_i      (consume_i),
      .cancel_i       (cancel_i),
      .lk_valid_i     (rq_valid_i),
      .lk_uncached_i  (rq_uncached),
      .lk_reissue_i   (rq_i.reissue),
      .lk_hart_i      (rq_i.hart),
      .lk_we_i        (rq_store),
      .lk_addr_i      (rq_i.addr),
      .lk_size_i      (rq_i.size),
      .lk_wdata_i     (rq_block_wdata_i),
      .lk_held_match_o(un_held_match_o),
      .lk_busy_o      (un_busy_o),
      .lk_rdata_o     (un_rdata_o),
      .lk_rdata_hi_o  (un_rdata_hi_o),
      .lk_err_o       (un_err_o),
      .lk_poison_o    (un_poison_o),
      .ready_o        (un_ready_o),
      .busy_o         (un_busy_hart_o),
      .orphan_o       (un_orphan_o),
      .held_o         (un_held_o),
      .ar_valid_o     (un_ar_valid),
      .ar_o           (un_ar),
      .ar_ready_i     (un_ar_ready),
      .wr_valid_o     (un_wr_valid),
      .wr_aw_o        (un_aw),
      .wr_w_o         (un_w),
      .wr_ready_i     (un_wr_ready),
      .r_valid_i      (unc_r_valid),
      .r_i            (r_o),
      .b_valid_i      (unc_b_valid),
      .b_i            (b_o),
      .reg_req_valid_o(reg_req_valid_o),
      .reg_req_ready_i(reg_req_ready_i),
      .reg_req_o      (reg_req_o),
      .reg_rsp_valid_i(reg_rsp_valid_i),
      .reg_rsp_i      (reg_rsp_i)
  );

  idscp_lsu_axi u_axi (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .mshr_ar_valid_i(mshr_ar_valid_i),
      .mshr_ar_i      (mshr_ar_i),
      .mshr_ar_ready_o(mshr_ar_ready_o),
      .unc_ar_valid_i (un_ar_valid),
      .unc_ar_i       (un_ar),
      .unc_ar_ready_o (un_ar_ready),
      .sb_wr_valid_i  (sb_wr_valid_i),
      .sb_aw_i        (sb_aw_i),
      .sb_w_i         (sb_w_i),
      .sb_wr_ready_o  (sb_wr_ready_o),
      .unc_wr_valid_i (un_wr_valid),
      .unc_aw_i       (un_aw),
      .unc_w_i        (un_w),
      .unc_wr_ready_o (un_wr_ready),
      .mshr_r_valid_o (mshr_r_valid_o),
      .unc_r_valid_o  (unc_r_valid),
      .r_o            (r_o),
      .sb_b_valid_o   (sb_b_valid_o),
      .unc_b_valid_o  (unc_b_valid),
      .b_o            (b_o),
      .axi_req_o      (axi_req_o),
      .axi_rsp_i      (axi_rsp_i)
  );

  `IDSCP_ASSERT(ConsumeNeedsMatch, consume_i |-> un_held_match_o)
  `IDSCP_ASSERT(StartOnlyUncached, start_i |-> (rq_valid_i && rq_uncached))
  `IDSCP_ASSERT_KNOWN(AxiArValidKnown, axi_req_o.ar_valid)
  `IDSCP_ASSERT_KNOWN(AxiAwValidKnown, axi_req_o.aw_valid)

endmodule
