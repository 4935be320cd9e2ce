// Idaho-SCP top level: the whole system control complex.
//
// Instantiates the control core, the compute core with its instruction cache and load-store
// unit, the TCM subsystem, the AXI4 manager and subordinate, the peripheral crossbar with the
// system-control and hart-run-controller register blocks, and the reset and clock-domain cells.
// Config selects server-main (0) or bringup-min (1); every size derives from it.
// Units that are not built yet have their inputs driven inactive in the one section marked
// "Units not yet built" below; each is listed in the known-issues list.
// Latency and handshakes: see the integration guide; all AXI4 and APB ports are in the
// clk_core domain, sys_reset_req_o in the clk_aon domain.
`include "idscp_assert.svh"

module idscp_top
  import idscp_pkg::*;
  import idscp_axi_pkg::*;
  import idscp_cmp_pkg::*;
#(
    parameter int unsigned Config = idscp_cfg_pkg::CfgServerMain,
    localparam idscp_cfg_pkg::idscp_cfg_t Cfg = idscp_cfg_pkg::get_cfg(Config),
    localparam int unsigned NumIrqSrc = Cfg.NumIrqSrc
) (
    // Clocks, resets, DFT
    input  logic                 clk_core_i,
    input  logic                 rst_core_ni,
    input  logic                 clk_aon_i,
    input  logic                 rst_aon_ni,
    input  logic                 test_mode_i,
    input  logic                 scan_en_i,
    // Boot straps
    input  logic [         31:0] boot_addr_i,
    input  logic                 ctrl_fetch_en_i,
    // AXI4 manager: write address
    output logic [   MgrIdW-1:0] m_axi_awid_o,
    output logic [ MgrAddrW-1:0] m_axi_awaddr_o,
    output logic [          7:0] m_axi_awlen_o,
    output logic [          2:0] m_axi_awsize_o,
    output logic [          1:0] m_axi_awburst_o,
    output logic                 m_axi_awlock_o,
    output logic [          3:0] m_axi_awcache_o,
    output logic [          2:0] m_axi_awprot_o,
    output logic [          3:0] m_axi_awqos_o,
    output logic                 m_axi_awvalid_o,
    input  logic                 m_axi_awready_i,
    // AXI4 manager: write data
    output logic [ MgrDataW-1:0] m_axi_wdata_o,
    output logic [ MgrStrbW-1:0] m_axi_wstrb_o,
    output logic                 m_axi_wlast_o,
    output logic                 m_axi_wvalid_o,
    input  logic                 m_axi_wready_i,
    // AXI4 manager: write response
    input  logic [   MgrIdW-1:0] m_axi_bid_i,
    input  logic [          1:0] m_axi_bresp_i,
    input  logic                 m_axi_bvalid_i,
    output logic                 m_axi_bready_o,
    // AXI4 manager: read address
    output logic [   MgrIdW-1:0] m_axi_arid_o,
    output logic [ MgrAddrW-1:0] m_axi_araddr_o,
    output logic [          7:0] m_axi_arlen_o,
    output logic [          2:0] m_axi_arsize_o,
    output logic [          1:0] m_axi_arburst_o,
    output logic                 m_axi_arlock_o,
    output logic [          3:0] m_axi_arcache_o,
    output logic [          2:0] m_axi_arprot_o,
    output logic [          3:0] m_axi_arqos_o,
    output logic                 m_axi_arvalid_o,
    input  logic                 m_axi_arready_i,
    // AXI4 manager: read data
    input  logic [   MgrIdW-1:0] m_axi_rid_i,
    input  logic [ MgrDataW-1:0] m_axi_rdata_i,
    input  logic [          1:0] m_axi_rresp_i,
    input  logic                 m_axi_rlast_i,
    input  logic                 m_axi_rvalid_i,
    output logic                 m_axi_rready_o,
    // AXI4 subordinate: write address
    input  logic [   SubIdW-1:0] s_axi_awid_i,
    input  logic [ SubAddrW-1:0] s_axi_awaddr_i,
    input  logic [          7:0] s_axi_awlen_i,
    input  logic [          2:0] s_axi_awsize_i,
    input  logic [          1:0] s_axi_awburst_i,
    input  logic                 s_axi_awlock_i,
    input  logic [          3:0] s_axi_awcache_i,
    input  logic [          2:0] s_axi_awprot_i,
    input  logic [          3:0] s_axi_awqos_i,
    input  logic                 s_axi_awvalid_i,
    output logic                 s_axi_awready_o,
    // AXI4 subordinate: write data
    input  logic [ SubDataW-1:0] s_axi_wdata_i,
    input  logic [ SubStrbW-1:0] s_axi_wstrb_i,
    input  logic                 s_axi_wlast_i,
    input  logic                 s_axi_wvalid_i,
    output logic                 s_axi_wready_o,
    // AXI4 subordinate: write response
    output logic [   SubIdW-1:0] s_axi_bid_o,
    output logic [          1:0] s_axi_bresp_o,
    output logic                 s_axi_bvalid_o,
    input  logic                 s_axi_bready_i,
    // AXI4 subordinate: read address
    input  logic [   SubIdW-1:0] s_axi_arid_i,
    input  logic [ SubAddrW-1:0] s_axi_araddr_i,
    input  logic [          7:0] s_axi_arlen_i,
    input  logic [          2:0] s_axi_arsize_i,
    input  logic [          1:0] s_axi_arburst_i,
    input  logic                 s_axi_arlock_i,
    input  logic [          3:0] s_axi_arcache_i,
    input  logic [          2:0] s_axi_arprot_i,
    input  logic [          3:0] s_axi_arqos_i,
    input  logic                 s_axi_arvalid_i,
    output logic                 s_axi_arready_o,
    // AXI4 subordinate: read data
    output logic [   SubIdW-1:0] s_axi_rid_o,
    output logic [ SubDataW-1:0] s_axi_rdata_o,
    output logic [          1:0] s_axi_rresp_o,
    output logic                 s_axi_rlast_o,
    output logic                 s_axi_rvalid_o,
    input  logic                 s_axi_rready_i,
    // APB4 debug port
    input  logic                 apb_psel_i,
    input  logic                 apb_penable_i,
    input  logic                 apb_pwrite_i,
    input  logic [         11:0] apb_paddr_i,
    input  logic [         31:0] apb_pwdata_i,
    input  logic [          3:0] apb_pstrb_i,
    input  logic [          2:0] apb_pprot_i,
    output logic [         31:0] apb_prdata_o,
    output logic                 apb_pready_o,
    output logic                 apb_pslverr_o,
    // Interrupt sources and error outputs
    input  logic [NumIrqSrc-1:0] irq_src_i,
    output logic                 err_uncorrectable_o,
    output logic                 err_fatal_o,
    output logic                 sys_reset_req_o
);

  localparam int unsigned NumHarts = Cfg.NumHarts;
  localparam int unsigned NumClients = 4;  // AXI4 manager clients
  localparam int unsigned ClientCtrl = 0;
  localparam int unsigned ClientIc = 1;
  localparam int unsigned ClientLsu = 2;
  localparam int unsigned ClientDbg = 3;

  // Peripheral crossbar requesters and targets (indices from idscp_reg_pkg).
  localparam int unsigned NumRegReq = idscp_reg_pkg::PeriphNumReq;
  localparam int unsigned ReqCtrl = idscp_reg_pkg::PeriphReqCtrl;
  localparam int unsigned ReqLsu = idscp_reg_pkg::PeriphReqLsu;
  localparam int unsigned ReqAxiSub = idscp_reg_pkg::PeriphReqAxiSub;
  localparam int unsigned ReqDbg = idscp_reg_pkg::PeriphReqDebug;
  localparam int unsigned NumRegTgt = idscp_reg_pkg::PeriphNumTgt;
  localparam int unsigned TgtSysctrl = idscp_reg_pkg::PeriphTgtSysctrl;
  localparam int unsigned TgtHrc = idscp_reg_pkg::PeriphTgtHrc;
  localparam int unsigned TgtCtq = idscp_reg_pkg::PeriphTgtCtq;
  // Built register targets: system control and hart run controller. The context transfer
  // queue, watchdog, error management unit and interrupt controller are answered by the
  // crossbar with an error until they are built.
  localparam logic [NumRegTgt-1:0] TargetPresent = NumRegTgt'((1 << TgtSysctrl) | (1 << TgtHrc));

  `IDSCP_PARAM_CHECK(gen_config_check,
                     (Config <= idscp_cfg_pkg::CfgBringupMin) && idscp_cfg_pkg::cfg_is_legal(Cfg),
                     "idscp_top: illegal Config")

  // ------------------------------------------------------------------------------------------
  // Resets and synchronized straps
  // ------------------------------------------------------------------------------------------
  logic rst_core_n;
  logic rst_aon_n;
  logic ctrl_fetch_en;

  idscp_rst_sync u_rst_sync_core (
      .clk_i      (clk_core_i),
      .rst_ni     (rst_core_ni),
      .test_mode_i(test_mode_i),
      .rst_no     (rst_core_n)
  );

  idscp_rst_sync u_rst_sync_aon (
      .clk_i      (clk_aon_i),
      .rst_ni     (rst_aon_ni),
      .test_mode_i(test_mode_i),
      .rst_no     (rst_aon_n)
  );

  idscp_sync_2ff #(
      .Width   (1),
      .ResetVal(1'b0)
  ) u_sync_fetch_en (
      .clk_i (clk_core_i),
      .rst_ni(rst_core_n),
      .d_i   (ctrl_fetch_en_i),
      .q_o   (ctrl_fetch_en)
  );

  // ------------------------------------------------------------------------------------------
  // Interconnect signals
  // ------------------------------------------------------------------------------------------
  // Control core TCM ports
  logic ctrl_if_req_valid;
  logic ctrl_if_req_ready;
  idscp_tcm_req_t ctrl_if_req;
  logic ctrl_if_rsp_valid;
  idscp_tcm_rsp_t ctrl_if_rsp;
  logic ctrl_d_req_valid;
  logic ctrl_d_req_ready;
  idscp_tcm_req_t ctrl_d_req;
  logic ctrl_d_rsp_valid;
  idscp_tcm_rsp_t ctrl_d_rsp;
  // Compute TCM ports
  logic cmp_if_req_valid;
  logic cmp_if_req_ready;
  idscp_tcm_req_t cmp_if_req;
  logic cmp_if_rsp_valid;
  idscp_tcm_rsp_t cmp_if_rsp;
  logic cmp_d_req_valid;
  logic cmp_d_req_ready;
  idscp_tcm_req_t cmp_d_req;
  logic cmp_d_rsp_valid;
  idscp_tcm_rsp_t cmp_d_rsp;
  // AXI4 subordinate TCM port
  logic sub_tcm_req_valid;
  logic sub_tcm_req_ready;
  idscp_tcm_req_t sub_tcm_req;
  logic sub_tcm_rsp_valid;
  idscp_tcm_rsp_t sub_tcm_rsp;

  // Register bus requesters and targets
  logic [NumRegReq-1:0] rreq_valid;
  logic [NumRegReq-1:0] rreq_ready;
  idscp_reg_req_t [NumRegReq-1:0] rreq;
  logic [NumRegReq-1:0] rrsp_valid;
  idscp_reg_rsp_t [NumRegReq-1:0] rrsp;
  logic [NumRegTgt-1:0] rtgt_req_valid;
  logic [NumRegTgt-1:0] rtgt_req_ready;
  idscp_reg_req_t [NumRegTgt-1:0] rtgt_req;
  logic [NumRegTgt-1:0] rtgt_rsp_valid;
  idscp_reg_rsp_t [NumRegTgt-1:0] rtgt_rsp;

  // AXI4 manager clients
  axi_mgr_req_t axi_client_req[NumClients];
  axi_mgr_rsp_t axi_client_rsp[NumClients];
  axi_mgr_req_t m_axi_req;
  axi_mgr_rsp_t m_axi_rsp;
  axi_sub_req_t s_axi_req;
  axi_sub_rsp_t s_axi_rsp;

  // System configuration
  idscp_win_cfg_t win_cfg;
  idscp_tcm_cfg_t tcm_cfg;
  logic tcm_init_done;
  logic sysctrl_ic_inv_req;
  logic sysctrl_dc_inv_req;
  logic ic_inv_req;
  logic ic_inv_busy;
  logic lsu_ic_inv_req;
  logic dc_inv_busy;

  // Compute core
  idscp_hart_ctrl_t [NumHarts-1:0] hart_ctrl;
  idscp_hart_status_t [NumHarts-1:0] hart_status;
  logic [NumHarts-1:0] lsu_hart_idle;
  logic [NumHarts-1:0] lsu_hart_cancel;
  logic ic_req_valid;
  logic ic_req_ready;
  ic_req_t ic_req;
  logic ic_rsp_valid;
  ic_rsp_t ic_rsp;
  logic [NumHarts-1:0] ic_wake;
  logic lsu_req_valid;
  lsu_req_t lsu_req;
  logic lsu_rsp_valid;
  lsu_rsp_t lsu_rsp;
  logic [NumHarts-1:0] lsu_wake;

  // Interrupts and debug
  idscp_irq_t ctrl_irq;
  idscp_irq_t [NumHarts-1:0] cmp_irq;
  idscp_dbg_req_t ctrl_dbg_req;
  idscp_dbg_rsp_t ctrl_dbg_rsp;
  idscp_dbg_req_t [NumHarts-1:0] cmp_dbg_req;
  idscp_dbg_rsp_t [NumHarts-1:0] cmp_dbg_rsp;

  // Trace (testbench only) and status
  idscp_trace_t ctrl_trace;
  idscp_trace_t cmp_trace;
  logic [HartIdW-1:0] cmp_trace_hart;
  logic ctrl_sleeping;
  logic ctrl_tmr_mismatch;

  // Error events, gathered for the error management unit.
  idscp_err_event_t ctrl_err;
  idscp_err_event_t cmp_err;
  idscp_err_event_t icache_err;
  idscp_err_event_t lsu_err[idscp_lsu_pkg::LsuNumErr];
  idscp_err_event_t axi_mgr_err[idscp_axi_mgr_pkg::AxiMgrNumErr];
  idscp_err_event_t [idscp_tcm_pkg::TcmNumErr-1:0] tcm_err;
  idscp_err_event_t axi_sub_rd_err;
  idscp_err_event_t axi_sub_wr_err;
  idscp_err_event_t [NumRegReq-1:0] periph_err;

  // ------------------------------------------------------------------------------------------
  // Top-level AXI4 ports to and from the internal structs
  // ------------------------------------------------------------------------------------------
  assign m_axi_awid_o    = m_axi_req.aw.id;
  assign m_axi_awaddr_o  = m_axi_req.aw.addr;
  assign m_axi_awlen_o   = m_axi_req.aw.len;
  assign m_axi_awsize_o  = m_axi_req.aw.size;
  assign m_axi_awburst_o = m_axi_req.aw.burst;
  assign m_axi_awlock_o  = m_axi_req.aw.lock;
  assign m_axi_awcache_o = m_axi_req.aw.cache;
  assign m_axi_awprot_o  = m_axi_req.aw.prot;
  assign m_axi_awqos_o   = m_axi_req.aw.qos;
  assign m_axi_awvalid_o = m_axi_req.aw_valid;
  assign m_axi_wdata_o   = m_axi_req.w.data;
  assign m_axi_wstrb_o   = m_axi_req.w.strb;
  assign m_axi_wlast_o   = m_axi_req.w.last;
  assign m_axi_wvalid_o  = m_axi_req.w_valid;
  assign m_axi_bready_o  = m_axi_req.b_ready;
  assign m_axi_arid_o    = m_axi_req.ar.id;
  assign m_axi_araddr_o  = m_axi_req.ar.addr;
  assign m_axi_arlen_o   = m_axi_req.ar.len;
  assign m_axi_arsize_o  = m_axi_req.ar.size;
  assign m_axi_arburst_o = m_axi_req.ar.burst;
  assign m_axi_arlock_o  = m_axi_req.ar.lock;
  assign m_axi_arcache_o = m_axi_req.ar.cache;
  assign m_axi_arprot_o  = m_axi_req.ar.prot;
  assign m_axi_arqos_o   = m_axi_req.ar.qos;
  assign m_axi_arvalid_o = m_axi_req.ar_valid;
  assign m_axi_rready_o  = m_axi_req.r_ready;

  always_comb begin
    m_axi_rsp          = '0;
    m_axi_rsp.aw_ready = m_axi_awready_i;
    m_axi_rsp.w_ready  = m_axi_wready_i;
    m_axi_rsp.b.id     = axi_mgr_id_t'(m_axi_bid_i);
    m_axi_rsp.b.resp   = axi_resp_e'(m_axi_bresp_i);
    m_axi_rsp.b_valid  = m_axi_bvalid_i;
    m_axi_rsp.ar_ready = m_axi_arready_i;
    m_axi_rsp.r.id     = axi_mgr_id_t'(m_axi_rid_i);
    m_axi_rsp.r.data   = m_axi_rdata_i;
    m_axi_rsp.r.resp   = axi_resp_e'(m_axi_rresp_i);
    m_axi_rsp.r.last   = m_axi_rlast_i;
    m_axi_rsp.r_valid  = m_axi_rvalid_i;
  end

  always_comb begin
    s_axi_req          = '0;
    s_axi_req.aw.id    = s_axi_awid_i;
    s_axi_req.aw.addr  = s_axi_awaddr_i;
    s_axi_req.aw.len   = s_axi_awlen_i;
    s_axi_req.aw.size  = s_axi_awsize_i;
    s_axi_req.aw.burst = axi_burst_e'(s_axi_awburst_i);
    s_axi_req.aw.lock  = s_axi_awlock_i;
    s_axi_req.aw.cache = s_axi_awcache_i;
    s_axi_req.aw.prot  = s_axi_awprot_i;
    s_axi_req.aw.qos   = s_axi_awqos_i;
    s_axi_req.aw_valid = s_axi_awvalid_i;
    s_axi_req.w.data   = s_axi_wdata_i;
    s_axi_req.w.strb   = s_axi_wstrb_i;
    s_axi_req.w.last   = s_axi_wlast_i;
    s_axi_req.w_valid  = s_axi_wvalid_i;
    s_axi_req.b_ready  = s_axi_bready_i;
    s_axi_req.ar.id    = s_axi_arid_i;
    s_axi_req.ar.addr  = s_axi_araddr_i;
    s_axi_req.ar.len   = s_axi_arlen_i;
    s_axi_req.ar.size  = s_axi_arsize_i;
    s_axi_req.ar.burst = axi_burst_e'(s_axi_arburst_i);
    s_axi_req.ar.lock  = s_axi_arlock_i;
    s_axi_req.ar.cache = s_axi_arcache_i;
    s_axi_req.ar.prot  = s_axi_arprot_i;
    s_axi_req.ar.qos   = s_axi_arqos_i;
    s_axi_req.ar_valid = s_axi_arvalid_i;
    s_axi_req.r_ready  = s_axi_rready_i;
  end

  assign s_axi_awready_o = s_axi_rsp.aw_ready;
  assign s_axi_wready_o  = s_axi_rsp.w_ready;
  assign s_axi_bid_o     = s_axi_rsp.b.id;
  assign s_axi_bresp_o   = s_axi_rsp.b.resp;
  assign s_axi_bvalid_o  = s_axi_rsp.b_valid;
  assign s_axi_arready_o = s_axi_rsp.ar_ready;
  assign s_axi_rid_o     = s_axi_rsp.r.id;
  assign s_axi_rdata_o   = s_axi_rsp.r.data;
  assign s_axi_rresp_o   = s_axi_rsp.r.resp;
  assign s_axi_rlast_o   = s_axi_rsp.r.last;
  assign s_axi_rvalid_o  = s_axi_rsp.r_valid;

  // ------------------------------------------------------------------------------------------
  // Control core
  // ------------------------------------------------------------------------------------------
  idscp_ctrl_core #(
      .Cfg(Cfg)
  ) u_ctrl (
      .clk_i          (clk_core_i),
      .rst_ni         (rst_core_n),
      .boot_addr_i    (boot_addr_i),
      .fetch_en_i     (ctrl_fetch_en),
      .if_req_valid_o (ctrl_if_req_valid),
      .if_req_ready_i (ctrl_if_req_ready),
      .if_req_o       (ctrl_if_req),
      .if_rsp_valid_i (ctrl_if_rsp_valid),
      .if_rsp_i       (ctrl_if_rsp),
      .d_req_valid_o  (ctrl_d_req_valid),
      .d_req_ready_i  (ctrl_d_req_ready),
      .d_req_o        (ctrl_d_req),
      .d_rsp_valid_i  (ctrl_d_rsp_valid),
      .d_rsp_i        (ctrl_d_rsp),
      .reg_req_valid_o(rreq_valid[ReqCtrl]),
      .reg_req_ready_i(rreq_ready[ReqCtrl]),
      .reg_req_o      (rreq[ReqCtrl]),
      .reg_rsp_valid_i(rrsp_valid[ReqCtrl]),
      .reg_rsp_i      (rrsp[ReqCtrl]),
      .axi_req_o      (axi_client_req[ClientCtrl]),
      .axi_rsp_i      (axi_client_rsp[ClientCtrl]),
      .irq_i          (ctrl_irq),
      .dbg_req_i      (ctrl_dbg_req),
      .dbg_rsp_o      (ctrl_dbg_rsp),
      .sleeping_o     (ctrl_sleeping),
      .trace_o        (ctrl_trace),
      .err_o          (ctrl_err),
      .tmr_mismatch_o (ctrl_tmr_mismatch)
  );

  // ------------------------------------------------------------------------------------------
  // TCM subsystem
  // ------------------------------------------------------------------------------------------
  idscp_tcm #(
      .Cfg(Cfg)
  ) u_tcm (
      .clk_i              (clk_core_i),
      .rst_ni             (rst_core_n),
      .cfg_i              (tcm_cfg),
      .ctrl_if_req_valid_i(ctrl_if_req_valid),
      .ctrl_if_req_ready_o(ctrl_if_req_ready),
      .ctrl_if_req_i      (ctrl_if_req),
      .ctrl_if_rsp_valid_o(ctrl_if_rsp_valid),
      .ctrl_if_rsp_o      (ctrl_if_rsp),
      .ctrl_d_req_valid_i (ctrl_d_req_valid),
      .ctrl_d_req_ready_o (ctrl_d_req_ready),
      .ctrl_d_req_i       (ctrl_d_req),
      .ctrl_d_rsp_valid_o (ctrl_d_rsp_valid),
      .ctrl_d_rsp_o       (ctrl_d_rsp),
      .cmp_if_req_valid_i (cmp_if_req_valid),
      .cmp_if_req_ready_o (cmp_if_req_ready),
      .cmp_if_req_i       (cmp_if_req),
      .cmp_if_rsp_valid_o (cmp_if_rsp_valid),
      .cmp_if_rsp_o       (cmp_if_rsp),
      .cmp_d_req_valid_i  (cmp_d_req_valid),
      .cmp_d_req_ready_o  (cmp_d_req_ready),
      .cmp_d_req_i        (cmp_d_req),
      .cmp_d_rsp_valid_o  (cmp_d_rsp_valid),
      .cmp_d_rsp_o        (cmp_d_rsp),
      .sub_req_valid_i    (sub_tcm_req_valid),
      .sub_req_ready_o    (sub_tcm_req_ready),
      .sub_req_i          (sub_tcm_req),
      .sub_rsp_valid_o    (sub_tcm_rsp_valid),
      .sub_rsp_o          (sub_tcm_rsp),
      .err_o              (tcm_err),
      .init_done_o        (tcm_init_done)
  );

  // ------------------------------------------------------------------------------------------
  // AXI4 subordinate (boot loading, register access)
  // ------------------------------------------------------------------------------------------
  idscp_axi_sub #(
      .Cfg(Cfg)
  ) u_axi_sub (
      .clk_i          (clk_core_i),
      .rst_ni         (rst_core_n),
      .axi_req_i      (s_axi_req),
      .axi_rsp_o      (s_axi_rsp),
      .tcm_req_valid_o(sub_tcm_req_valid),
      .tcm_req_ready_i(sub_tcm_req_ready),
      .tcm_req_o      (sub_tcm_req),
      .tcm_rsp_valid_i(sub_tcm_rsp_valid),
      .tcm_rsp_i      (sub_tcm_rsp),
      .reg_req_valid_o(rreq_valid[ReqAxiSub]),
      .reg_req_ready_i(rreq_ready[ReqAxiSub]),
      .reg_req_o      (rreq[ReqAxiSub]),
      .reg_rsp_valid_i(rrsp_valid[ReqAxiSub]),
      .reg_rsp_i      (rrsp[ReqAxiSub]),
      .rd_err_o       (axi_sub_rd_err),
      .wr_err_o       (axi_sub_wr_err)
  );

  // ------------------------------------------------------------------------------------------
  // Peripheral crossbar and register blocks
  // ------------------------------------------------------------------------------------------
  idscp_periph_xbar #(
      .Cfg          (Cfg),
      .TargetPresent(TargetPresent)
  ) u_periph_xbar (
      .clk_i          (clk_core_i),
      .rst_ni         (rst_core_n),
      .req_valid_i    (rreq_valid),
      .req_ready_o    (rreq_ready),
      .req_i          (rreq),
      .rsp_valid_o    (rrsp_valid),
      .rsp_o          (rrsp),
      .tgt_req_valid_o(rtgt_req_valid),
      .tgt_req_ready_i(rtgt_req_ready),
      .tgt_req_o      (rtgt_req),
      .tgt_rsp_valid_i(rtgt_rsp_valid),
      .tgt_rsp_i      (rtgt_rsp),
      .err_event_o    (periph_err)
  );

  idscp_sysctrl #(
      .Cfg(Cfg)
  ) u_sysctrl (
      .clk_i        (clk_core_i),
      .rst_ni       (rst_core_n),
      .req_valid_i  (rtgt_req_valid[TgtSysctrl]),
      .req_ready_o  (rtgt_req_ready[TgtSysctrl]),
      .req_i        (rtgt_req[TgtSysctrl]),
      .rsp_valid_o  (rtgt_rsp_valid[TgtSysctrl]),
      .rsp_o        (rtgt_rsp[TgtSysctrl]),
      .win_cfg_o    (win_cfg),
      .tcm_cfg_o    (tcm_cfg),
      .ic_inv_req_o (sysctrl_ic_inv_req),
      .ic_inv_busy_i(ic_inv_busy),
      .dc_inv_req_o (sysctrl_dc_inv_req),
      .dc_inv_busy_i(dc_inv_busy)
  );

  idscp_hrc #(
      .Cfg(Cfg)
  ) u_hrc (
      .clk_i        (clk_core_i),
      .rst_ni       (rst_core_n),
      .req_valid_i  (rtgt_req_valid[TgtHrc]),
      .req_ready_o  (rtgt_req_ready[TgtHrc]),
      .req_i        (rtgt_req[TgtHrc]),
      .rsp_valid_o  (rtgt_rsp_valid[TgtHrc]),
      .rsp_o        (rtgt_rsp[TgtHrc]),
      .hart_ctrl_o  (hart_ctrl),
      .hart_status_i(hart_status)
  );

  // ------------------------------------------------------------------------------------------
  // Compute core, instruction cache, load-store unit
  // ------------------------------------------------------------------------------------------
  idscp_cmp_core #(
      .Cfg(Cfg)
  ) u_cmp (
      .clk_i          (clk_core_i),
      .rst_ni         (rst_core_n),
      .hart_ctrl_i    (hart_ctrl),
      .hart_status_o  (hart_status),
      .lsu_hart_idle_i(lsu_hart_idle),
      .ic_req_valid_o (ic_req_valid),
      .ic_req_ready_i (ic_req_ready),
      .ic_req_o       (ic_req),
      .ic_rsp_valid_i (ic_rsp_valid),
      .ic_rsp_i       (ic_rsp),
      .ic_wake_i      (ic_wake),
      .lsu_req_valid_o(lsu_req_valid),
      .lsu_req_o      (lsu_req),
      .lsu_rsp_valid_i(lsu_rsp_valid),
      .lsu_rsp_i      (lsu_rsp),
      .lsu_wake_i     (lsu_wake),
      .irq_i          (cmp_irq),
      .dbg_req_i      (cmp_dbg_req),
      .dbg_rsp_o      (cmp_dbg_rsp),
      .trace_o        (cmp_trace),
      .trace_hart_o   (cmp_trace_hart),
      .err_o          (cmp_err)
  );

  assign ic_inv_req = lsu_ic_inv_req | sysctrl_ic_inv_req;

  // A hart held in reset by the hart run controller has nothing outstanding in the load-store
  // unit: its held uncached result, reservation and waits are dropped, and late AXI4
  // responses for it are matched by ID and discarded.
  for (genvar h = 0; h < NumHarts; h++) begin : gen_hart_cancel
    assign lsu_hart_cancel[h] = hart_ctrl[h].rst_req;
  end

  idscp_icache #(
      .Cfg(Cfg)
  ) u_icache (
      .clk_i          (clk_core_i),
      .rst_ni         (rst_core_n),
      .ic_req_valid_i (ic_req_valid),
      .ic_req_ready_o (ic_req_ready),
      .ic_req_i       (ic_req),
      .ic_rsp_valid_o (ic_rsp_valid),
      .ic_rsp_o       (ic_rsp),
      .ic_wake_o      (ic_wake),
      .inv_req_i      (ic_inv_req),
      .inv_busy_o     (ic_inv_busy),
      .tcm_req_valid_o(cmp_if_req_valid),
      .tcm_req_ready_i(cmp_if_req_ready),
      .tcm_req_o      (cmp_if_req),
      .tcm_rsp_valid_i(cmp_if_rsp_valid),
      .tcm_rsp_i      (cmp_if_rsp),
      .axi_req_o      (axi_client_req[ClientIc]),
      .axi_rsp_i      (axi_client_rsp[ClientIc]),
      .err_o          (icache_err)
  );

  idscp_lsu #(
      .Cfg(Cfg)
  ) u_lsu (
      .clk_i          (clk_core_i),
      .rst_ni         (rst_core_n),
      .lsu_req_valid_i(lsu_req_valid),
      .lsu_req_i      (lsu_req),
      .lsu_rsp_valid_o(lsu_rsp_valid),
      .lsu_rsp_o      (lsu_rsp),
      .lsu_wake_o     (lsu_wake),
      .hart_cancel_i  (lsu_hart_cancel),
      .hart_idle_o    (lsu_hart_idle),
      .ic_inv_req_o   (lsu_ic_inv_req),
      .ic_inv_busy_i  (ic_inv_busy),
      .dc_inv_req_i   (sysctrl_dc_inv_req),
      .dc_inv_busy_o  (dc_inv_busy),
      .tcm_req_valid_o(cmp_d_req_valid),
      .tcm_req_ready_i(cmp_d_req_ready),
      .tcm_req_o      (cmp_d_req),
      .tcm_rsp_valid_i(cmp_d_rsp_valid),
      .tcm_rsp_i      (cmp_d_rsp),
      .reg_req_valid_o(rreq_valid[ReqLsu]),
      .reg_req_ready_i(rreq_ready[ReqLsu]),
      .reg_req_o      (rreq[ReqLsu]),
      .reg_rsp_valid_i(rrsp_valid[ReqLsu]),
      .reg_rsp_i      (rrsp[ReqLsu]),
      .axi_req_o      (axi_client_req[ClientLsu]),
      .axi_rsp_i      (axi_client_rsp[ClientLsu]),
      .err_o          (lsu_err)
  );

  // ------------------------------------------------------------------------------------------
  // AXI4 manager
  // ------------------------------------------------------------------------------------------
  idscp_axi_mgr #(
      .Cfg       (Cfg),
      .NumClients(NumClients)
  ) u_axi_mgr (
      .clk_i       (clk_core_i),
      .rst_ni      (rst_core_n),
      .win_cfg_i   (win_cfg),
      .client_req_i(axi_client_req),
      .client_rsp_o(axi_client_rsp),
      .mgr_req_o   (m_axi_req),
      .mgr_rsp_i   (m_axi_rsp),
      .err_o       (axi_mgr_err)
  );

  // ==========================================================================================
  // Units not yet built: context transfer queue, watchdog, error management unit, interrupt
  // controller, debug module, hart restart sequencing. Their inputs to the built units are
  // driven inactive here, and their outputs to the SoC are held at their idle values. Each
  // is listed in the known-issues list.
  // ==========================================================================================
  // Interrupt controller and error management unit: no interrupt reaches a hart.
  assign ctrl_irq                           = '0;
  assign cmp_irq                            = '0;
  // Debug module: no halt request; the APB port answers every access with PSLVERR.
  assign ctrl_dbg_req                       = DbgReqNone;
  assign cmp_dbg_req                        = {NumHarts{DbgReqNone}};
  assign apb_prdata_o                       = '0;
  assign apb_pready_o                       = 1'b1;
  assign apb_pslverr_o                      = 1'b1;
  // Debug module system bus access: the AXI4 manager client and register requester are idle.
  assign axi_client_req[ClientDbg]          = '0;
  assign rreq_valid[ReqDbg]                 = 1'b0;
  assign rreq[ReqDbg]                       = '0;
  // Absent register targets: the crossbar answers them itself (TargetPresent).
  assign rtgt_req_ready[NumRegTgt-1:TgtCtq] = '0;
  assign rtgt_rsp_valid[NumRegTgt-1:TgtCtq] = '0;
  assign rtgt_rsp[NumRegTgt-1:TgtCtq]       = '0;
  // Hart restart sequencing (quiesce, then cancel with late responses dropped) is not built;
  // see the cancel below, which drops a hart's load-store state while it is held in reset.
  // Error management unit and watchdog: error events are gathered below but not logged, and
  // nothing is raised toward the SoC.
  assign err_uncorrectable_o                = 1'b0;
  assign err_fatal_o                        = 1'b0;
  assign sys_reset_req_o                    = 1'b0;

  // Inputs that only the units above will use.
  logic unused_inputs;
  assign unused_inputs = ^{irq_src_i, scan_en_i, rst_aon_n, apb_psel_i, apb_penable_i,
                           apb_pwrite_i, apb_paddr_i, apb_pwdata_i, apb_pstrb_i, apb_pprot_i,
                           axi_client_rsp[ClientDbg], rrsp_valid[ReqDbg], rrsp[ReqDbg],
                           rreq_ready[ReqDbg], rtgt_req_valid[NumRegTgt-1:TgtCtq],
                           rtgt_req[NumRegTgt-1:TgtCtq], ctrl_dbg_rsp, cmp_dbg_rsp,
                           ctrl_sleeping, ctrl_tmr_mismatch, ctrl_trace, cmp_trace,
                           cmp_trace_hart, ctrl_err, cmp_err, icache_err, lsu_err[0], lsu_err[1],
                           lsu_err[2], axi_mgr_err[0], axi_mgr_err[1],
                           tcm_err, tcm_init_done, axi_sub_rd_err, axi_sub_wr_err, periph_err};

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
  `IDSCP_ASSERT_KNOWN(m_axi_awvalid_known, m_axi_awvalid_o, clk_core_i, rst_core_n)
  `IDSCP_ASSERT_KNOWN(m_axi_wvalid_known, m_axi_wvalid_o, clk_core_i, rst_core_n)
  `IDSCP_ASSERT_KNOWN(m_axi_arvalid_known, m_axi_arvalid_o, clk_core_i, rst_core_n)
  `IDSCP_ASSERT_KNOWN(m_axi_bready_known, m_axi_bready_o, clk_core_i, rst_core_n)
  `IDSCP_ASSERT_KNOWN(m_axi_rready_known, m_axi_rready_o, clk_core_i, rst_core_n)
  `IDSCP_ASSERT_KNOWN(s_axi_ready_known, {s_axi_awready_o, s_axi_wready_o, s_axi_arready_o},
                      clk_core_i, rst_core_n)
  `IDSCP_ASSERT_KNOWN(s_axi_valid_known, {s_axi_bvalid_o, s_axi_rvalid_o}, clk_core_i, rst_core_n)
  `IDSCP_ASSERT_KNOWN(err_out_known, {err_uncorrectable_o, err_fatal_o}, clk_core_i, rst_core_n)

endmodule
