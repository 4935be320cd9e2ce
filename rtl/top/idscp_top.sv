// Idaho-SCP top level: the whole system control complex.
//
// Instantiates the control core, the compute core with its instruction cache and load-store
// unit, the TCM subsystem, the AXI4 manager and subordinate, the peripheral crossbar with its
// register blocks (system control, hart run controller, context transfer queue, watchdog,
// error management unit, interrupt controller), the debug module, and the reset and
// clock-domain cells. Config selects server-main (0) or bringup-min (1); every size derives
// from it. Every error event of every unit ends in the error management unit; interrupt lines
// are merged per hart from the interrupt controller, the error management unit, the watchdog
// and the context transfer queue. Latency and handshakes: see the integration guide; all AXI4
// and APB ports are in the clk_core domain, sys_reset_req_o and mtime_tick_i in the clk_aon
// domain. rst_core_ni resets the debug module and the two AXI4 ports, which the SoC shares no
// other reset with; the rest of the complex is reset by it or by the debug module's NDMRESET,
// each through a reset synchronizer. While NDMRESET holds the complex the AXI4 ports finish
// or orphan the SoC's transactions.
`include "idscp_assert.svh"

module idscp_top
  import idscp_pkg::*;
  import idscp_axi_pkg::*;
  import idscp_cmp_pkg::*;
#(
    parameter int unsigned Config = idscp_cfg_pkg::CfgServerMain,
    localparam idscp_cfg_pkg::idscp_cfg_t Cfg = idscp_cfg_pkg::get_cfg(Config),
    localparam int unsigned NumIrqSrc = Cfg.NumIrqSrc,
    localparam int unsigned NumHarts = Cfg.NumHarts
) (
    // Clocks, resets, DFT
    input  logic                 clk_core_i,
    input  logic                 rst_core_ni,
    input  logic                 clk_aon_i,
    input  logic                 rst_aon_ni,
    input  logic                 test_mode_i,
    input  logic                 scan_en_i,
    input  logic                 mtime_tick_i,         // clk_aon: one-cycle timebase tick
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
    input  logic [MgrRUserW-1:0] m_axi_ruser_i,        // bit RUserPoison: the beat is poisoned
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
    input  logic                 dbg_en_i,             // asynchronous: 0 disables debug
    // Interrupt sources and error outputs
    input  logic [NumIrqSrc-1:0] irq_src_i,
    output logic                 err_uncorrectable_o,
    output logic                 err_fatal_o,
    output logic                 sys_reset_req_o,
    // SoC status (clk_core, from flops)
    output logic                 doorbell_o,           // system control DOORBELL.RING
    output logic                 ctrl_halted_o,        // control core halted (debug mode)
    output logic                 ctrl_sleeping_o,      // control core in WFI
    output logic [ NumHarts-1:0] hart_halted_o,        // compute hart h halted (debug mode)
    output logic [ NumHarts-1:0] hart_sleeping_o       // compute hart h in WFI
);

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
  localparam int unsigned TgtWdt = idscp_reg_pkg::PeriphTgtWdt;
  localparam int unsigned TgtEmu = idscp_reg_pkg::PeriphTgtEmu;
  localparam int unsigned TgtIntc = idscp_reg_pkg::PeriphTgtIntc;
  localparam logic [NumRegTgt-1:0] TargetPresent = '1;

  // Interrupt contexts of the interrupt controller and the debug module: the control core is
  // context 0, compute hart h is context 1 + h.
  localparam int unsigned NumCtx = NumHarts + 1;

  // Error management unit inputs, in the order of the input map of the unit page
  // (doc/units/emu.rst, "Input map"). Severity and a round robin decide the allocation order,
  // not the position.
  localparam int unsigned TcmNumErr = idscp_tcm_pkg::TcmNumErr;
  localparam int unsigned IcNumErr = idscp_icache_pkg::IcacheNumErr;
  localparam int unsigned LsuNumErr = idscp_lsu_pkg::LsuNumErr;
  localparam int unsigned MgrNumErr = idscp_axi_mgr_pkg::AxiMgrNumErr;
  localparam int unsigned EvTcm = 0;
  localparam int unsigned EvCtrl = EvTcm + TcmNumErr;
  localparam int unsigned EvCtrlTimeout = EvCtrl + 1;
  localparam int unsigned EvTcmMux = EvCtrlTimeout + 1;
  localparam int unsigned EvCtq = EvTcmMux + 1;
  localparam int unsigned EvCmp = EvCtq + 1;
  localparam int unsigned EvIcache = EvCmp + 1;
  localparam int unsigned EvLsu = EvIcache + IcNumErr;
  localparam int unsigned EvAxiMgr = EvLsu + LsuNumErr;
  localparam int unsigned EvAxiSubRd = EvAxiMgr + MgrNumErr;
  localparam int unsigned EvAxiSubWr = EvAxiSubRd + 1;
  localparam int unsigned EvPeriph = EvAxiSubWr + 1;
  localparam int unsigned EvWdtAccess = EvPeriph + NumRegReq;
  localparam int unsigned EvWdtStage1 = EvWdtAccess + 1;
  localparam int unsigned EvWdtHart = EvWdtStage1 + 1;
  localparam int unsigned EvCmpFe = EvWdtHart + NumHarts;
  localparam int unsigned EvSupVoter = EvCmpFe + FeNumErr;
  localparam int unsigned NumErrIn = EvSupVoter + 1;

  // Sources of the supervisory voter event, by syndrome bit.
  localparam int unsigned SupSrcXbar = 0;
  localparam int unsigned SupSrcSysctrl = 1;
  localparam int unsigned SupSrcHrc = 2;
  localparam int unsigned SupSrcFetchEn = 3;
  localparam int unsigned SupSrcTcm = 4;
  localparam int unsigned SupSrcTagEcho = 5;
  localparam int unsigned SupNumSrc = 6;
  // Response time-out of the peripheral crossbar: above every target's answer bound (the
  // watchdog's 64-cycle wait plus its handshake), below the control core's default time-out.
  localparam int unsigned PeriphRspTimeout = 256;

  `IDSCP_PARAM_CHECK(gen_config_check,
                     (Config <= idscp_cfg_pkg::CfgBringupMin) && idscp_cfg_pkg::cfg_is_legal(Cfg),
                     "idscp_top: illegal Config")

  // ------------------------------------------------------------------------------------------
  // Resets and synchronized straps
  // ------------------------------------------------------------------------------------------
  logic [2:0] rst_dbg_tmr_n;  // the debug module's reset (rst_core_ni only), one per copy
  logic       rst_dbg_n;  // bit 0: every flop of the debug module
  logic       rst_port_n;  // the AXI4 ports: rst_core_ni only, like the SoC's side of them
  logic       cpx_in_rst;  // the complex behind the AXI4 ports is in reset
  logic [2:0] rst_core_tmr_n;  // the complex's reset, one per copy of its triplicated registers
  logic       rst_core_n;  // bit 0: every other flop of the core domain
  logic       rst_aon_n;
  logic       ctrl_fetch_en;
  logic       ndmreset;
  logic       dbg_en;
  logic       sys_out_of_rst;
  logic       mtime_inc;
  logic       timebase_sel;

  // The top level's own cells (idscp_top_glue): the reset synchronizers, the crossings of
  // dbg_en_i, of the complex's reset state and of mtime_tick_i, the voter-event registers and
  // the SoC status registers. The core-domain resets are triplicated with one voted output per
  // copy: rst_core_tmr_n[0] resets copy A of every triplicated register of the control domain
  // (the control core, the context transfer queue, the TCM and its port multiplexers), [1] copy
  // B, [2] copy C. Every other flop of the core domain takes rst_core_n, which is bit 0; the
  // debug module takes rst_dbg_n, the reset of rst_core_ni alone. The instance follows the
  // declarations of the unit signals it connects ("Top level's own cells").

  // The fetch-enable strap decides whether the control core runs at all: its synchronizer is
  // triplicated, so a single upset of one of its flops can neither start nor stop the core.
  logic       fetch_en_mm;

  idscp_sync_2ff_tmr #(
      .Width   (1),
      .ResetVal(1'b0)
  ) u_sync_fetch_en (
      .clk_i     (clk_core_i),
      .rst_ni    (rst_core_n),
      .d_i       (ctrl_fetch_en_i),
      .q_o       (ctrl_fetch_en),
      .mismatch_o(fetch_en_mm)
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
  // AXI4 subordinate and debug module TCM ports, and their merged port
  logic axi_sub_tcm_req_valid;
  logic axi_sub_tcm_req_ready;
  idscp_tcm_req_t axi_sub_tcm_req;
  logic axi_sub_tcm_rsp_valid;
  idscp_tcm_rsp_t axi_sub_tcm_rsp;
  logic dbg_tcm_req_valid;
  logic dbg_tcm_req_ready;
  idscp_tcm_req_t dbg_tcm_req;
  logic dbg_tcm_rsp_valid;
  idscp_tcm_rsp_t dbg_tcm_rsp;
  logic dbg_tcm_mux_mismatch;
  logic port_mux_mismatch;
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
  // Request tags: only the control core abandons requests (time-out) and tags them; the other
  // requesters send tag 0 and ignore the returned tag.
  logic [NumRegReq-1:0][RegTagW-1:0] rreq_tag;
  logic [NumRegReq-1:0][RegTagW-1:0] rrsp_tag;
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
  logic ic_scrub_en;  // cache scrubbers (system control CACHE_SCRUB_CTRL)
  logic dc_scrub_en;
  logic [15:0] cache_scrub_interval;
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
  logic [NumHarts-1:0] lsu_unc_pend;  // a hart's uncached access awaits its re-issue
  logic [NumHarts-1:0] lsu_unc_hold;  // a hart halts: its uncached accesses do not start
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

  // Hart run controller to the memory side
  logic [NumHarts-1:0] hart_cancel;
  logic [NumHarts-1:0] ic_hart_idle;
  logic [NumHarts-1:0] hart_rst;

  // Interrupts: per-source lines merged per hart
  idscp_irq_t [NumCtx-1:0] intc_irq;
  idscp_irq_t emu_irq;
  idscp_irq_t wdt_irq;
  idscp_irq_t [NumHarts-1:0] ctq_irq;
  idscp_irq_t ctrl_irq;
  idscp_irq_t [NumHarts-1:0] cmp_irq;

  // Debug: the debug module's per-context ports, the context transfer queue's loader channel
  idscp_dbg_req_t [NumCtx-1:0] dbg_req;
  idscp_dbg_rsp_t [NumCtx-1:0] dbg_rsp;
  idscp_dbg_trig_t [NumCtx-1:0] dbg_trig;
  logic [NumCtx-1:0][NumTrig-1:0] dbg_trig_hit;
  idscp_dbg_req_t [NumHarts-1:0] ctx_dbg_req;
  idscp_dbg_rsp_t [NumHarts-1:0] ctx_dbg_rsp;
  idscp_dbg_req_t [NumHarts-1:0] cmp_dbg_req;
  idscp_dbg_rsp_t [NumHarts-1:0] cmp_dbg_rsp;
  idscp_dbg_trig_t [NumHarts-1:0] cmp_trig;
  logic [NumHarts-1:0][NumTrig-1:0] cmp_trig_hit;

  // Context transfer queue source reader, sharing the TCM sub port with the AXI4 subordinate
  logic ctq_tcm_req_valid;
  logic ctq_tcm_req_ready;
  idscp_tcm_req_t ctq_tcm_req;
  logic ctq_tcm_rsp_valid;
  idscp_tcm_rsp_t ctq_tcm_rsp;
  logic tcm_sub_req_valid;
  logic tcm_sub_req_ready;
  idscp_tcm_req_t tcm_sub_req;
  logic tcm_sub_rsp_valid;
  idscp_tcm_rsp_t tcm_sub_rsp;
  logic tcm_mux_mismatch;
  logic tcm_sup_mm;
  idscp_tcm_snoop_t [1:0] tcm_wr_snoop;
  logic sub_lock;

  // Trace (testbench only) and status
  idscp_trace_t ctrl_trace;
  idscp_trace_t cmp_trace;
  logic [HartIdW-1:0] cmp_trace_hart;
  logic ctrl_sleeping;
  logic ctrl_tmr_mismatch;
  logic [NumHarts-1:0] wdt_hart_timeout;
  logic wdt_stage1;

  // Peripheral crossbar target-side tags, time-out status and supervisory-path voters
  logic [NumRegTgt-1:0][RegTgtTagW-1:0] rtgt_req_tag;
  logic [NumRegTgt-1:0][RegTgtTagW-1:0] rtgt_rsp_tag;
  logic [NumRegTgt-1:0] periph_timeout;
  logic [NumRegTgt-1:0] periph_late_drop;
  logic periph_mm;
  logic sysctrl_mm;
  logic hrc_mm;
  logic [NumRegTgt-1:0] echo_mm;
  logic [SupNumSrc-1:0] sup_mm;
  idscp_err_event_t sup_err;

  // Error events and injection
  idscp_err_event_t ctrl_err;
  idscp_err_event_t ctrl_timeout_err;
  idscp_err_event_t tcm_mux_err;
  idscp_err_event_t ctq_err;
  idscp_err_event_t cmp_err;
  idscp_err_event_t [FeNumErr-1:0] cmp_fe_err;
  idscp_err_event_t icache_err[IcNumErr];
  idscp_err_event_t lsu_err[LsuNumErr];
  idscp_err_event_t axi_mgr_err[MgrNumErr];
  idscp_err_event_t [TcmNumErr-1:0] tcm_err;
  idscp_err_event_t axi_sub_rd_err;
  idscp_err_event_t axi_sub_wr_err;
  idscp_err_event_t [NumRegReq-1:0] periph_err;
  idscp_err_event_t wdt_access_err;
  idscp_err_event_t wdt_stage1_err;
  idscp_err_event_t [NumHarts-1:0] wdt_hart_err;
  idscp_err_event_t [NumErrIn-1:0] emu_err_in;
  idscp_err_inj_t [NumInj-1:0] inj;
  logic [NumInj-1:0] inj_done;
  idscp_err_inj_t icache_inj[idscp_icache_pkg::IcacheNumInj];
  logic icache_inj_done[idscp_icache_pkg::IcacheNumInj];
  idscp_err_inj_t lsu_inj[idscp_lsu_pkg::LsuNumInj];
  logic lsu_inj_done[idscp_lsu_pkg::LsuNumInj];
  idscp_err_inj_t [NumHarts-1:0] cmp_inj;
  logic [NumHarts-1:0] cmp_inj_done;
  logic [2:0] tcm_inj_done;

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
    m_axi_rsp.r.user   = m_axi_ruser_i;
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
  // Top level's own cells
  // ------------------------------------------------------------------------------------------
  logic [NumHarts-1:0] hart_halted;
  logic [NumHarts-1:0] hart_sleeping;

  idscp_top_glue #(
      .Cfg      (Cfg),
      .SupNumSrc(SupNumSrc)
  ) u_glue (
      .clk_core_i        (clk_core_i),
      .rst_core_ni       (rst_core_ni),
      .clk_aon_i         (clk_aon_i),
      .rst_aon_ni        (rst_aon_ni),
      .test_mode_i       (test_mode_i),
      .ndmreset_i        (ndmreset),
      .rst_dbg_tmr_no    (rst_dbg_tmr_n),
      .rst_core_tmr_no   (rst_core_tmr_n),
      .rst_aon_no        (rst_aon_n),
      .dbg_en_i          (dbg_en_i),
      .dbg_en_o          (dbg_en),
      .sys_out_of_rst_o  (sys_out_of_rst),
      .cpx_in_rst_o      (cpx_in_rst),
      .mtime_tick_i      (mtime_tick_i),
      .timebase_sel_i    (timebase_sel),
      .mtime_inc_o       (mtime_inc),
      .tcm_mux_mismatch_i(tcm_mux_mismatch),
      .tcm_mux_err_o     (tcm_mux_err),
      .sup_mm_i          (sup_mm),
      .sup_err_o         (sup_err),
      .ctrl_halted_i     (dbg_rsp[0].halted),
      .ctrl_sleeping_i   (ctrl_sleeping),
      .hart_halted_i     (hart_halted),
      .hart_sleeping_i   (hart_sleeping),
      .ctrl_halted_o     (ctrl_halted_o),
      .ctrl_sleeping_o   (ctrl_sleeping_o),
      .hart_halted_o     (hart_halted_o),
      .hart_sleeping_o   (hart_sleeping_o)
  );

  assign rst_dbg_n  = rst_dbg_tmr_n[0];
  assign rst_core_n = rst_core_tmr_n[0];
  assign rst_port_n = rst_dbg_n;

  for (genvar h = 0; h < NumHarts; h++) begin : gen_hart_status
    assign hart_halted[h]   = hart_status[h].halted;
    assign hart_sleeping[h] = hart_status[h].sleeping;
  end

  // ------------------------------------------------------------------------------------------
  // Control core
  // ------------------------------------------------------------------------------------------
  idscp_ctrl_core #(
      .Cfg(Cfg)
  ) u_ctrl (
      .clk_i          (clk_core_i),
      .rst_ni         (rst_core_n),
      .rst_tmr_ni     (rst_core_tmr_n),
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
      .reg_req_tag_o  (rreq_tag[ReqCtrl]),
      .reg_rsp_valid_i(rrsp_valid[ReqCtrl]),
      .reg_rsp_i      (rrsp[ReqCtrl]),
      .reg_rsp_tag_i  (rrsp_tag[ReqCtrl]),
      .axi_req_o      (axi_client_req[ClientCtrl]),
      .axi_rsp_i      (axi_client_rsp[ClientCtrl]),
      .irq_i          (ctrl_irq),
      .dbg_req_i      (dbg_req[0]),
      .dbg_rsp_o      (dbg_rsp[0]),
      .trig_i         (dbg_trig[0]),
      .trig_hit_o     (dbg_trig_hit[0]),
      .inj_i          (inj[InjCtrlVoter]),
      .inj_done_o     (inj_done[InjCtrlVoter]),
      .sleeping_o     (ctrl_sleeping),
      .trace_o        (ctrl_trace),
      .err_o          (ctrl_err),
      .err_timeout_o  (ctrl_timeout_err),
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
      .rst_tmr_ni         (rst_core_tmr_n),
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
      .sub_req_valid_i    (tcm_sub_req_valid),
      .sub_req_ready_o    (tcm_sub_req_ready),
      .sub_req_i          (tcm_sub_req),
      .sub_rsp_valid_o    (tcm_sub_rsp_valid),
      .sub_rsp_o          (tcm_sub_rsp),
      .err_o              (tcm_err),
      .init_done_o        (tcm_init_done),
      .inj_i              ({inj[InjDtcm1], inj[InjDtcm0], inj[InjItcm]}),
      .inj_done_o         (tcm_inj_done),
      .wr_snoop_o         (tcm_wr_snoop),
      .sup_mismatch_o     (tcm_sup_mm)
  );

  assign inj_done[InjItcm]  = tcm_inj_done[0];
  assign inj_done[InjDtcm0] = tcm_inj_done[1];
  assign inj_done[InjDtcm1] = tcm_inj_done[2];

  // The AXI4 subordinate and the context transfer queue's source reader share the TCM sub
  // port, the subordinate first.
  idscp_tcm_port_mux u_tcm_port_mux (
      .clk_i          (clk_core_i),
      .rst_ni         (rst_core_n),
      .rst_tmr_ni     (rst_core_tmr_n),
      .hi_req_valid_i (sub_tcm_req_valid),
      .hi_req_ready_o (sub_tcm_req_ready),
      .hi_req_i       (sub_tcm_req),
      .hi_rsp_valid_o (sub_tcm_rsp_valid),
      .hi_rsp_o       (sub_tcm_rsp),
      .lo_req_valid_i (ctq_tcm_req_valid),
      .lo_req_ready_o (ctq_tcm_req_ready),
      .lo_req_i       (ctq_tcm_req),
      .lo_rsp_valid_o (ctq_tcm_rsp_valid),
      .lo_rsp_o       (ctq_tcm_rsp),
      .tcm_req_valid_o(tcm_sub_req_valid),
      .tcm_req_ready_i(tcm_sub_req_ready),
      .tcm_req_o      (tcm_sub_req),
      .tcm_rsp_valid_i(tcm_sub_rsp_valid),
      .tcm_rsp_i      (tcm_sub_rsp),
      .mismatch_o     (port_mux_mismatch)
  );

  // The debug module's system bus access reaches the TCMs through the subordinate's input of
  // that multiplexer, ahead of the subordinate: the same cell, the debugger first.
  idscp_tcm_port_mux u_dbg_tcm_mux (
      .clk_i          (clk_core_i),
      .rst_ni         (rst_core_n),
      .rst_tmr_ni     (rst_core_tmr_n),
      .hi_req_valid_i (dbg_tcm_req_valid),
      .hi_req_ready_o (dbg_tcm_req_ready),
      .hi_req_i       (dbg_tcm_req),
      .hi_rsp_valid_o (dbg_tcm_rsp_valid),
      .hi_rsp_o       (dbg_tcm_rsp),
      .lo_req_valid_i (axi_sub_tcm_req_valid),
      .lo_req_ready_o (axi_sub_tcm_req_ready),
      .lo_req_i       (axi_sub_tcm_req),
      .lo_rsp_valid_o (axi_sub_tcm_rsp_valid),
      .lo_rsp_o       (axi_sub_tcm_rsp),
      .tcm_req_valid_o(sub_tcm_req_valid),
      .tcm_req_ready_i(sub_tcm_req_ready),
      .tcm_req_o      (sub_tcm_req),
      .tcm_rsp_valid_i(sub_tcm_rsp_valid),
      .tcm_rsp_i      (sub_tcm_rsp),
      .mismatch_o     (dbg_tcm_mux_mismatch)
  );

  assign tcm_mux_mismatch = port_mux_mismatch || dbg_tcm_mux_mismatch;

  // The routing flops' voter disagreement becomes a control-domain voter event in u_glue.

  // ------------------------------------------------------------------------------------------
  // Supervisory-path voters: the crossbar's slots, order FIFOs and control-core port, system
  // control's lock and scrubber enables, the hart run controller, the fetch-enable
  // synchronizer, the TCM banks' injection, read-source and event-valid registers and the
  // target-side tag registers. u_glue registers each source's disagreement level and raises
  // one control-domain voter event per rising edge, whose syndrome names the sources that rose
  // (bit SupSrc*).
  // ------------------------------------------------------------------------------------------
  always_comb begin
    sup_mm                = '0;
    sup_mm[SupSrcXbar]    = periph_mm;
    sup_mm[SupSrcSysctrl] = sysctrl_mm;
    sup_mm[SupSrcHrc]     = hrc_mm;
    sup_mm[SupSrcFetchEn] = fetch_en_mm;
    sup_mm[SupSrcTcm]     = tcm_sup_mm;
    sup_mm[SupSrcTagEcho] = |echo_mm;
  end


  // ------------------------------------------------------------------------------------------
  // AXI4 subordinate (boot loading, register access)
  // ------------------------------------------------------------------------------------------
  idscp_axi_sub #(
      .Cfg(Cfg)
  ) u_axi_sub (
      .clk_i          (clk_core_i),
      .rst_ni         (rst_port_n),
      .tgt_rst_i      (cpx_in_rst),
      .sub_lock_i     (sub_lock),
      .axi_req_i      (s_axi_req),
      .axi_rsp_o      (s_axi_rsp),
      .tcm_req_valid_o(axi_sub_tcm_req_valid),
      .tcm_req_ready_i(axi_sub_tcm_req_ready),
      .tcm_req_o      (axi_sub_tcm_req),
      .tcm_rsp_valid_i(axi_sub_tcm_rsp_valid),
      .tcm_rsp_i      (axi_sub_tcm_rsp),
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
  assign rreq_tag[ReqLsu]    = '0;
  assign rreq_tag[ReqAxiSub] = '0;
  assign rreq_tag[ReqDbg]    = '0;

  logic unused_rrsp_tag;
  assign unused_rrsp_tag = ^{rrsp_tag[ReqLsu], rrsp_tag[ReqAxiSub], rrsp_tag[ReqDbg]};

  idscp_periph_xbar #(
      .Cfg          (Cfg),
      .TargetPresent(TargetPresent),
      .RspTimeout   (PeriphRspTimeout)
  ) u_periph_xbar (
      .clk_i          (clk_core_i),
      .rst_ni         (rst_core_n),
      .req_valid_i    (rreq_valid),
      .req_ready_o    (rreq_ready),
      .req_i          (rreq),
      .req_tag_i      (rreq_tag),
      .rsp_valid_o    (rrsp_valid),
      .rsp_o          (rrsp),
      .rsp_tag_o      (rrsp_tag),
      .tgt_req_valid_o(rtgt_req_valid),
      .tgt_req_ready_i(rtgt_req_ready),
      .tgt_req_o      (rtgt_req),
      .tgt_rsp_valid_i(rtgt_rsp_valid),
      .tgt_rsp_i      (rtgt_rsp),
      .tgt_req_tag_o  (rtgt_req_tag),
      .tgt_rsp_tag_i  (rtgt_rsp_tag),
      .err_event_o    (periph_err),
      .timeout_o      (periph_timeout),
      .late_drop_o    (periph_late_drop),
      .tmr_mismatch_o (periph_mm)
  );

  // No register target keeps the crossbar's target-side tag: each one's tag is returned by an
  // idscp_periph_tag_echo, exact for their answer rules (the crossbar page, "Response
  // time-out").
  for (genvar t = 0; t < NumRegTgt; t++) begin : gen_tag_echo
    idscp_periph_tag_echo u_echo (
        .clk_i      (clk_core_i),
        .rst_ni     (rst_core_n),
        .req_valid_i(rtgt_req_valid[t]),
        .req_ready_i(rtgt_req_ready[t]),
        .req_tag_i  (rtgt_req_tag[t]),
        .rsp_tag_o  (rtgt_rsp_tag[t]),
        .mismatch_o (echo_mm[t])
    );
  end

  idscp_sysctrl #(
      .Cfg(Cfg)
  ) u_sysctrl (
      .clk_i                 (clk_core_i),
      .rst_ni                (rst_core_n),
      .req_valid_i           (rtgt_req_valid[TgtSysctrl]),
      .req_ready_o           (rtgt_req_ready[TgtSysctrl]),
      .req_i                 (rtgt_req[TgtSysctrl]),
      .rsp_valid_o           (rtgt_rsp_valid[TgtSysctrl]),
      .rsp_o                 (rtgt_rsp[TgtSysctrl]),
      .win_cfg_o             (win_cfg),
      .tcm_cfg_o             (tcm_cfg),
      .ic_inv_req_o          (sysctrl_ic_inv_req),
      .ic_inv_busy_i         (ic_inv_busy),
      .dc_inv_req_o          (sysctrl_dc_inv_req),
      .dc_inv_busy_i         (dc_inv_busy),
      .sub_lock_o            (sub_lock),
      .ic_scrub_en_o         (ic_scrub_en),
      .dc_scrub_en_o         (dc_scrub_en),
      .cache_scrub_interval_o(cache_scrub_interval),
      .tcm_init_done_i       (tcm_init_done),
      .doorbell_o            (doorbell_o),
      .timebase_sel_o        (timebase_sel),
      .tmr_mismatch_o        (sysctrl_mm)
  );

  idscp_hrc #(
      .Cfg(Cfg)
  ) u_hrc (
      .clk_i          (clk_core_i),
      .rst_ni         (rst_core_n),
      .req_valid_i    (rtgt_req_valid[TgtHrc]),
      .req_ready_o    (rtgt_req_ready[TgtHrc]),
      .req_i          (rtgt_req[TgtHrc]),
      .rsp_valid_o    (rtgt_rsp_valid[TgtHrc]),
      .rsp_o          (rtgt_rsp[TgtHrc]),
      .hart_ctrl_o    (hart_ctrl),
      .hart_status_i  (hart_status),
      .hart_cancel_o  (hart_cancel),
      .ic_hart_idle_i (ic_hart_idle),
      .lsu_hart_idle_i(lsu_hart_idle),
      .tmr_mismatch_o (hrc_mm)
  );

  for (genvar h = 0; h < NumHarts; h++) begin : gen_hart_rst
    assign hart_rst[h] = hart_ctrl[h].rst_req;
  end

  idscp_ctq #(
      .Cfg(Cfg)
  ) u_ctq (
      .clk_i          (clk_core_i),
      .rst_ni         (rst_core_n),
      .rst_tmr_ni     (rst_core_tmr_n),
      .req_valid_i    (rtgt_req_valid[TgtCtq]),
      .req_ready_o    (rtgt_req_ready[TgtCtq]),
      .req_i          (rtgt_req[TgtCtq]),
      .rsp_valid_o    (rtgt_rsp_valid[TgtCtq]),
      .rsp_o          (rtgt_rsp[TgtCtq]),
      .src_req_valid_o(ctq_tcm_req_valid),
      .src_req_ready_i(ctq_tcm_req_ready),
      .src_req_o      (ctq_tcm_req),
      .src_rsp_valid_i(ctq_tcm_rsp_valid),
      .src_rsp_i      (ctq_tcm_rsp),
      .irq_o          (ctq_irq),
      .ctx_dbg_req_o  (ctx_dbg_req),
      .ctx_dbg_rsp_i  (ctx_dbg_rsp),
      .hart_rst_i     (hart_rst),
      .err_o          (ctq_err),
      .inj_i          (inj[InjCtq]),
      .inj_done_o     (inj_done[InjCtq])
  );

  idscp_wdt #(
      .Cfg(Cfg)
  ) u_wdt (
      .clk_core_i     (clk_core_i),
      .rst_core_ni    (rst_core_n),
      .clk_aon_i      (clk_aon_i),
      .rst_aon_ni     (rst_aon_n),
      .test_mode_i    (test_mode_i),
      .req_valid_i    (rtgt_req_valid[TgtWdt]),
      .req_ready_o    (rtgt_req_ready[TgtWdt]),
      .req_i          (rtgt_req[TgtWdt]),
      .rsp_valid_o    (rtgt_rsp_valid[TgtWdt]),
      .rsp_o          (rtgt_rsp[TgtWdt]),
      .hart_timeout_o (wdt_hart_timeout),
      .stage1_o       (wdt_stage1),
      .irq_o          (wdt_irq),
      .err_o          (wdt_hart_err),
      .err_stage1_o   (wdt_stage1_err),
      .err_access_o   (wdt_access_err),
      .sys_reset_req_o(sys_reset_req_o)
  );

  idscp_emu #(
      .Cfg     (Cfg),
      .NumErrIn(NumErrIn)
  ) u_emu (
      .clk_i              (clk_core_i),
      .rst_ni             (rst_core_n),
      .req_valid_i        (rtgt_req_valid[TgtEmu]),
      .req_ready_o        (rtgt_req_ready[TgtEmu]),
      .req_i              (rtgt_req[TgtEmu]),
      .rsp_valid_o        (rtgt_rsp_valid[TgtEmu]),
      .rsp_o              (rtgt_rsp[TgtEmu]),
      .err_i              (emu_err_in),
      .irq_o              (emu_irq),
      .err_uncorrectable_o(err_uncorrectable_o),
      .err_fatal_o        (err_fatal_o),
      .inj_o              (inj),
      .inj_done_i         (inj_done)
  );

  idscp_intc #(
      .Cfg(Cfg)
  ) u_intc (
      .clk_i      (clk_core_i),
      .rst_ni     (rst_core_n),
      .req_valid_i(rtgt_req_valid[TgtIntc]),
      .req_ready_o(rtgt_req_ready[TgtIntc]),
      .req_i      (rtgt_req[TgtIntc]),
      .rsp_valid_o(rtgt_rsp_valid[TgtIntc]),
      .rsp_o      (rtgt_rsp[TgtIntc]),
      .irq_src_i  (irq_src_i),
      .hart_rst_i (hart_rst),
      .mtime_inc_i(mtime_inc),
      .irq_o      (intc_irq)
  );

  // ------------------------------------------------------------------------------------------
  // Interrupt lines: the control core takes the interrupt controller's context 0 and the
  // firmware-first lines of the error management unit and the watchdog; compute hart h takes
  // context 1 + h and its hand-over line. Every input is a level from a flop.
  // ------------------------------------------------------------------------------------------
  always_comb begin
    ctrl_irq      = intc_irq[0];
    ctrl_irq.ferr = emu_irq.ferr || wdt_irq.ferr;
  end

  for (genvar h = 0; h < NumHarts; h++) begin : gen_cmp_irq
    always_comb begin
      cmp_irq[h]          = intc_irq[1+h];
      cmp_irq[h].handover = ctq_irq[h].handover;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Debug module
  // ------------------------------------------------------------------------------------------
  idscp_dbg #(
      .Cfg(Cfg)
  ) u_dbg (
      .clk_i          (clk_core_i),
      .rst_ni         (rst_dbg_n),
      .dbg_en_i       (dbg_en),
      .sys_rst_i      (!sys_out_of_rst),
      .ndmreset_o     (ndmreset),
      .apb_psel_i     (apb_psel_i),
      .apb_penable_i  (apb_penable_i),
      .apb_pwrite_i   (apb_pwrite_i),
      .apb_paddr_i    (apb_paddr_i),
      .apb_pwdata_i   (apb_pwdata_i),
      .apb_pstrb_i    (apb_pstrb_i),
      .apb_pprot_i    (apb_pprot_i),
      .apb_prdata_o   (apb_prdata_o),
      .apb_pready_o   (apb_pready_o),
      .apb_pslverr_o  (apb_pslverr_o),
      .dbg_req_o      (dbg_req),
      .dbg_rsp_i      (dbg_rsp),
      .trig_o         (dbg_trig),
      .trig_hit_i     (dbg_trig_hit),
      .ctx_req_i      (ctx_dbg_req),
      .ctx_rsp_o      (ctx_dbg_rsp),
      .axi_req_o      (axi_client_req[ClientDbg]),
      .axi_rsp_i      (axi_client_rsp[ClientDbg]),
      .reg_req_valid_o(rreq_valid[ReqDbg]),
      .reg_req_ready_i(rreq_ready[ReqDbg]),
      .reg_req_o      (rreq[ReqDbg]),
      .reg_rsp_valid_i(rrsp_valid[ReqDbg]),
      .reg_rsp_i      (rrsp[ReqDbg]),
      .tcm_req_valid_o(dbg_tcm_req_valid),
      .tcm_req_ready_i(dbg_tcm_req_ready),
      .tcm_req_o      (dbg_tcm_req),
      .tcm_rsp_valid_i(dbg_tcm_rsp_valid),
      .tcm_rsp_i      (dbg_tcm_rsp)
  );

  for (genvar h = 0; h < NumHarts; h++) begin : gen_cmp_dbg
    assign cmp_dbg_req[h]    = dbg_req[1+h];
    assign dbg_rsp[1+h]      = cmp_dbg_rsp[h];
    assign cmp_trig[h]       = dbg_trig[1+h];
    assign dbg_trig_hit[1+h] = cmp_trig_hit[h];
  end

  // ------------------------------------------------------------------------------------------
  // Compute core, instruction cache, load-store unit
  // ------------------------------------------------------------------------------------------
  for (genvar h = 0; h < NumHarts; h++) begin : gen_cmp_inj
    assign cmp_inj[h]              = inj[InjRegfile0+h];
    assign inj_done[InjRegfile0+h] = cmp_inj_done[h];
  end

  // Register files of harts that the configuration does not have: the error management unit
  // answers their injection registers with an error, so they never arm.
  for (genvar h = NumHarts; h < MaxHarts; h++) begin : gen_absent_inj
    assign inj_done[InjRegfile0+h] = 1'b0;
  end

  idscp_cmp_core #(
      .Cfg(Cfg)
  ) u_cmp (
      .clk_i          (clk_core_i),
      .rst_ni         (rst_core_n),
      .hart_ctrl_i    (hart_ctrl),
      .hart_status_o  (hart_status),
      .lsu_hart_idle_i(lsu_hart_idle),
      .lsu_unc_pend_i (lsu_unc_pend),
      .lsu_unc_hold_o (lsu_unc_hold),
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
      .trig_i         (cmp_trig),
      .trig_hit_o     (cmp_trig_hit),
      .inj_i          (cmp_inj),
      .inj_done_o     (cmp_inj_done),
      .trace_o        (cmp_trace),
      .trace_hart_o   (cmp_trace_hart),
      .err_o          (cmp_err),
      .fe_err_o       (cmp_fe_err),
      .fe_inj_i       (inj[InjBtb]),
      .fe_inj_done_o  (inj_done[InjBtb])
  );

  assign ic_inv_req = lsu_ic_inv_req | sysctrl_ic_inv_req;

  assign icache_inj[idscp_icache_pkg::IcacheInjTag] = inj[InjIcacheTag];
  assign icache_inj[idscp_icache_pkg::IcacheInjData] = inj[InjIcacheData];
  assign inj_done[InjIcacheTag] = icache_inj_done[idscp_icache_pkg::IcacheInjTag];
  assign inj_done[InjIcacheData] = icache_inj_done[idscp_icache_pkg::IcacheInjData];

  idscp_icache #(
      .Cfg(Cfg)
  ) u_icache (
      .clk_i           (clk_core_i),
      .rst_ni          (rst_core_n),
      .ic_req_valid_i  (ic_req_valid),
      .ic_req_ready_o  (ic_req_ready),
      .ic_req_i        (ic_req),
      .ic_rsp_valid_o  (ic_rsp_valid),
      .ic_rsp_o        (ic_rsp),
      .ic_wake_o       (ic_wake),
      .hart_cancel_i   (hart_cancel),
      .hart_idle_o     (ic_hart_idle),
      .inv_req_i       (ic_inv_req),
      .inv_busy_o      (ic_inv_busy),
      .tcm_req_valid_o (cmp_if_req_valid),
      .tcm_req_ready_i (cmp_if_req_ready),
      .tcm_req_o       (cmp_if_req),
      .tcm_rsp_valid_i (cmp_if_rsp_valid),
      .tcm_rsp_i       (cmp_if_rsp),
      .axi_req_o       (axi_client_req[ClientIc]),
      .axi_rsp_i       (axi_client_rsp[ClientIc]),
      .scrub_en_i      (ic_scrub_en),
      .scrub_interval_i(cache_scrub_interval),
      .inj_i           (icache_inj),
      .inj_done_o      (icache_inj_done),
      .err_o           (icache_err)
  );

  assign lsu_inj[idscp_lsu_pkg::LsuInjTag]      = inj[InjDcacheTag];
  assign lsu_inj[idscp_lsu_pkg::LsuInjData]     = inj[InjDcacheData];
  assign lsu_inj[idscp_lsu_pkg::LsuInjStoreBuf] = inj[InjStoreBuf];
  assign inj_done[InjDcacheTag]                 = lsu_inj_done[idscp_lsu_pkg::LsuInjTag];
  assign inj_done[InjDcacheData]                = lsu_inj_done[idscp_lsu_pkg::LsuInjData];
  assign inj_done[InjStoreBuf]                  = lsu_inj_done[idscp_lsu_pkg::LsuInjStoreBuf];

  idscp_lsu #(
      .Cfg(Cfg)
  ) u_lsu (
      .clk_i           (clk_core_i),
      .rst_ni          (rst_core_n),
      .lsu_req_valid_i (lsu_req_valid),
      .lsu_req_i       (lsu_req),
      .lsu_rsp_valid_o (lsu_rsp_valid),
      .lsu_rsp_o       (lsu_rsp),
      .lsu_wake_o      (lsu_wake),
      .hart_cancel_i   (hart_cancel),
      .hart_idle_o     (lsu_hart_idle),
      .hart_unc_hold_i (lsu_unc_hold),
      .hart_unc_pend_o (lsu_unc_pend),
      .ic_inv_req_o    (lsu_ic_inv_req),
      .ic_inv_busy_i   (ic_inv_busy),
      .dc_inv_req_i    (sysctrl_dc_inv_req),
      .dc_inv_busy_o   (dc_inv_busy),
      .dc_scrub_en_i   (dc_scrub_en),
      .scrub_interval_i(cache_scrub_interval),
      .tcm_req_valid_o (cmp_d_req_valid),
      .tcm_req_ready_i (cmp_d_req_ready),
      .tcm_req_o       (cmp_d_req),
      .tcm_rsp_valid_i (cmp_d_rsp_valid),
      .tcm_rsp_i       (cmp_d_rsp),
      .tcm_wr_snoop_i  (tcm_wr_snoop),
      .reg_req_valid_o (rreq_valid[ReqLsu]),
      .reg_req_ready_i (rreq_ready[ReqLsu]),
      .reg_req_o       (rreq[ReqLsu]),
      .reg_rsp_valid_i (rrsp_valid[ReqLsu]),
      .reg_rsp_i       (rrsp[ReqLsu]),
      .axi_req_o       (axi_client_req[ClientLsu]),
      .axi_rsp_i       (axi_client_rsp[ClientLsu]),
      .inj_i           (lsu_inj),
      .inj_done_o      (lsu_inj_done),
      .err_o           (lsu_err)
  );

  // ------------------------------------------------------------------------------------------
  // AXI4 manager
  // ------------------------------------------------------------------------------------------
  idscp_axi_mgr #(
      .Cfg       (Cfg),
      .NumClients(NumClients)
  ) u_axi_mgr (
      .clk_i       (clk_core_i),
      .rst_ni      (rst_port_n),
      .cli_rst_i   (cpx_in_rst),
      .win_cfg_i   (win_cfg),
      .client_req_i(axi_client_req),
      .client_rsp_o(axi_client_rsp),
      .mgr_req_o   (m_axi_req),
      .mgr_rsp_i   (m_axi_rsp),
      .err_o       (axi_mgr_err)
  );

  // ------------------------------------------------------------------------------------------
  // Error events into the error management unit (the input map of its page)
  // ------------------------------------------------------------------------------------------
  always_comb begin
    for (int unsigned i = 0; i < TcmNumErr; i++) emu_err_in[EvTcm+i] = tcm_err[i];
    emu_err_in[EvCtrl]        = ctrl_err;
    emu_err_in[EvCtrlTimeout] = ctrl_timeout_err;
    emu_err_in[EvTcmMux]      = tcm_mux_err;
    emu_err_in[EvCtq]         = ctq_err;
    emu_err_in[EvCmp]         = cmp_err;
    for (int unsigned i = 0; i < IcNumErr; i++) emu_err_in[EvIcache+i] = icache_err[i];
    for (int unsigned i = 0; i < LsuNumErr; i++) emu_err_in[EvLsu+i] = lsu_err[i];
    for (int unsigned i = 0; i < MgrNumErr; i++) emu_err_in[EvAxiMgr+i] = axi_mgr_err[i];
    emu_err_in[EvAxiSubRd] = axi_sub_rd_err;
    emu_err_in[EvAxiSubWr] = axi_sub_wr_err;
    for (int unsigned i = 0; i < NumRegReq; i++) emu_err_in[EvPeriph+i] = periph_err[i];
    emu_err_in[EvWdtAccess] = wdt_access_err;
    emu_err_in[EvWdtStage1] = wdt_stage1_err;
    for (int unsigned h = 0; h < NumHarts; h++) emu_err_in[EvWdtHart+h] = wdt_hart_err[h];
    for (int unsigned i = 0; i < FeNumErr; i++) emu_err_in[EvCmpFe+i] = cmp_fe_err[i];
    emu_err_in[EvSupVoter] = sup_err;
  end

  // Status and trace outputs that only the testbench probes, the TCM initialization flag (the
  // TCM holds its ports until it is done), the synchronized watchdog levels (the watchdog's
  // interrupt and events carry them) and the DFT scan enable (no scan chain is inserted yet).
  logic unused_status;
  assign unused_status = ^{scan_en_i, rst_dbg_tmr_n[2:1], ctrl_tmr_mismatch, ctrl_trace, cmp_trace,
                           cmp_trace_hart, wdt_hart_timeout, wdt_stage1,
                           emu_irq.meip, emu_irq.mtip, emu_irq.msip, emu_irq.handover,
                           wdt_irq.meip, wdt_irq.mtip, wdt_irq.msip, wdt_irq.handover,
                           ctq_irq, intc_irq[0].handover, intc_irq[0].ferr,
                           periph_timeout, periph_late_drop};

  // The SoC status outputs are registered in u_glue, so that each is a glitch-free flop output
  // for the SoC's synchronizers (one cycle after the state it reports).

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
  `IDSCP_ASSERT_KNOWN(m_axi_awvalid_known, m_axi_awvalid_o, clk_core_i, rst_port_n)
  `IDSCP_ASSERT_KNOWN(m_axi_wvalid_known, m_axi_wvalid_o, clk_core_i, rst_port_n)
  `IDSCP_ASSERT_KNOWN(m_axi_arvalid_known, m_axi_arvalid_o, clk_core_i, rst_port_n)
  `IDSCP_ASSERT_KNOWN(m_axi_bready_known, m_axi_bready_o, clk_core_i, rst_port_n)
  `IDSCP_ASSERT_KNOWN(m_axi_rready_known, m_axi_rready_o, clk_core_i, rst_port_n)
  `IDSCP_ASSERT_KNOWN(s_axi_ready_known, {s_axi_awready_o, s_axi_wready_o, s_axi_arready_o},
                      clk_core_i, rst_port_n)
  `IDSCP_ASSERT_KNOWN(s_axi_valid_known, {s_axi_bvalid_o, s_axi_rvalid_o}, clk_core_i, rst_port_n)
  `IDSCP_ASSERT_KNOWN(cpx_in_rst_known, cpx_in_rst, clk_core_i, rst_port_n)
  // The ports are told of the complex's reset for as long as any unit behind them is in it.
  `IDSCP_ASSERT(cpx_rst_told, !rst_core_n |-> cpx_in_rst, clk_core_i, rst_port_n)
  `IDSCP_ASSERT_KNOWN(err_out_known, {err_uncorrectable_o, err_fatal_o}, clk_core_i, rst_core_n)
  `IDSCP_ASSERT_KNOWN(irq_known, {ctrl_irq, cmp_irq}, clk_core_i, rst_core_n)
  `IDSCP_ASSERT_KNOWN(apb_known, {apb_pready_o, apb_pslverr_o}, clk_core_i, rst_core_n)
  `IDSCP_ASSERT_KNOWN(reset_req_known, sys_reset_req_o, clk_aon_i, rst_aon_n)
  `IDSCP_ASSERT_KNOWN(soc_status_known, {doorbell_o, ctrl_halted_o, ctrl_sleeping_o, hart_halted_o,
                                         hart_sleeping_o}, clk_core_i, rst_core_n)
  `IDSCP_ASSERT_KNOWN(ndmreset_known, ndmreset, clk_core_i, rst_dbg_n)

endmodule
