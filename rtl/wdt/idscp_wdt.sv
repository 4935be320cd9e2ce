// Watchdog: always-on supervisor of the complex (core-controlled watchdog timer).
//
// The counters, configuration and status live in clk_aon (idscp_wdt_aon) and are reset only by
// rst_aon_ni. The register target is in clk_core (idscp_wdt_regif); an allowed access crosses to
// clk_aon through one idscp_cdc_handshake and its result comes back through a second one.
// Reset-domain crossings: the core-side halves of both handshakes are reset by the interface
// reset, rst_aon_ni brought into clk_core by idscp_rdc_sync (asserted and released on clk_core
// edges), never by the core reset, so a core reset does not cut a four-phase transfer, and the
// register interface, which reads those halves and the same reset as a level, sees an
// always-on reset only as a change launched by a clk_core edge. The request handshake raises
// its request one clk_core edge after it captures the access, from a flag that the core reset
// clears, so a core reset asserting as the access is handed over hands over a whole access or
// none. An access in flight when the always-on side is reset, or not answered within
// WdtAonTimeout core cycles, is answered with err. Status levels cross to clk_core through
// idscp_sync_2ff (two to three core edges); the events are single-cycle pulses from flops one
// cycle after the synchronized level rises, and irq_o.ferr is a registered OR of the
// synchronized levels. Latency: refused access answered one cycle after acceptance, an allowed
// one about 14 to 19 core cycles after it (clk_aon 100 MHz, clk_core 400 MHz).
// sys_reset_req_o comes from an always-on flop.
module idscp_wdt
  import idscp_pkg::*;
  import idscp_reg_pkg::*;
  import idscp_wdt_pkg::*;
#(
    parameter idscp_cfg_pkg::idscp_cfg_t Cfg = idscp_cfg_pkg::ServerMain,
    // Derived, do not override
    parameter int unsigned NumHarts = Cfg.NumHarts
) (
    // Clocks, resets, DFT
    input  logic                            clk_core_i,
    input  logic                            rst_core_ni,
    input  logic                            clk_aon_i,
    input  logic                            rst_aon_ni,
    input  logic                            test_mode_i,     // reset synchronizer bypass
    // Register target port (clk_core)
    input  logic                            req_valid_i,
    output logic                            req_ready_o,
    input  idscp_reg_req_t                  req_i,
    output logic                            rsp_valid_o,
    output idscp_reg_rsp_t                  rsp_o,
    // Status, interrupt and events (clk_core)
    output logic             [NumHarts-1:0] hart_timeout_o,  // STATUS.HART_TIMEOUT synchronized
    output logic                            stage1_o,        // STATUS.STAGE1 synchronized
    output idscp_irq_t                      irq_o,           // ferr only, to the control core
    output idscp_err_event_t [NumHarts-1:0] err_o,           // per-hart timeout
    output idscp_err_event_t                err_stage1_o,    // first-stage expiry
    output idscp_err_event_t                err_access_o,    // refused access
    // System reset request (clk_aon)
    output logic                            sys_reset_req_o
);

  `include "idscp_assert.svh"

  `IDSCP_PARAM_CHECK(gen_cfg_check, idscp_cfg_pkg::cfg_is_legal(Cfg),
                     "idscp_wdt: illegal configuration")
  `IDSCP_PARAM_CHECK(gen_harts_check, (NumHarts == Cfg.NumHarts) && (NumHarts <= WdtHeartbeatCount),
                     "idscp_wdt: NumHarts is derived from Cfg and must not be overridden")

  // ------------------------------------------------------------------------------------------
  // Interface reset: the always-on reset in clk_core, asserted and released on clk_core edges.
  // It resets the core-side halves of both handshakes and is the register interface's level of
  // the always-on side (low two to three core edges after rst_aon_ni falls, at least until
  // four core edges after it rises, so every always-on reset is seen).
  // ------------------------------------------------------------------------------------------
  logic rst_if_n;
  logic if_up;

  idscp_rdc_sync u_rst_if (
      .clk_i      (clk_core_i),
      .rst_ni     (rst_aon_ni),
      .test_mode_i(test_mode_i),
      .rst_no     (rst_if_n),
      .up_o       (if_up)
  );

  // ------------------------------------------------------------------------------------------
  // Core-domain register interface
  // ------------------------------------------------------------------------------------------
  logic         core_req_valid;
  logic         core_req_ready;
  wdt_aon_req_t core_req;
  logic         core_rsp_valid;
  wdt_aon_rsp_t core_rsp;

  idscp_wdt_regif #(
      .NumHarts(NumHarts)
  ) u_regif (
      .clk_i          (clk_core_i),
      .rst_ni         (rst_core_ni),
      .req_valid_i    (req_valid_i),
      .req_ready_o    (req_ready_o),
      .req_i          (req_i),
      .rsp_valid_o    (rsp_valid_o),
      .rsp_o          (rsp_o),
      .aon_req_valid_o(core_req_valid),
      .aon_req_ready_i(core_req_ready),
      .aon_req_o      (core_req),
      .aon_rsp_valid_i(core_rsp_valid),
      .aon_rsp_i      (core_rsp),
      .if_up_i        (if_up),
      .err_access_o   (err_access_o)
  );

  // ------------------------------------------------------------------------------------------
  // Crossings of the access and its response
  // ------------------------------------------------------------------------------------------
  logic                          aon_req_valid;
  logic                          aon_req_ready;
  logic         [WdtAonReqW-1:0] aon_req_bits;
  logic                          aon_rsp_valid;
  logic                          aon_rsp_ready;
  wdt_aon_rsp_t                  aon_rsp;
  logic         [WdtAonRspW-1:0] core_rsp_bits;

  // The access comes from the register interface, reset by the core reset.
  idscp_cdc_handshake #(
      .Width       (WdtAonReqW),
      .SrcUserReset(1'b1)
  ) u_req_hs (
      .src_clk_i      (clk_core_i),
      .src_rst_ni     (rst_if_n),
      .src_user_rst_ni(rst_core_ni),
      .src_valid_i    (core_req_valid),
      .src_ready_o    (core_req_ready),
      .src_data_i     (core_req),
      .dst_clk_i      (clk_aon_i),
      .dst_rst_ni     (rst_aon_ni),
      .dst_valid_o    (aon_req_valid),
      .dst_ready_i    (aon_req_ready),
      .dst_data_o     (aon_req_bits)
  );

  // The core side always takes a response; one that no access waits for is dropped.
  idscp_cdc_handshake #(
      .Width       (WdtAonRspW),
      .SrcUserReset(1'b0)
  ) u_rsp_hs (
      .src_clk_i      (clk_aon_i),
      .src_rst_ni     (rst_aon_ni),
      .src_user_rst_ni(rst_aon_ni),
      .src_valid_i    (aon_rsp_valid),
      .src_ready_o    (aon_rsp_ready),
      .src_data_i     (aon_rsp),
      .dst_clk_i      (clk_core_i),
      .dst_rst_ni     (rst_if_n),
      .dst_valid_o    (core_rsp_valid),
      .dst_ready_i    (1'b1),
      .dst_data_o     (core_rsp_bits)
  );

  assign core_rsp = wdt_aon_rsp_t'(core_rsp_bits);

  // ------------------------------------------------------------------------------------------
  // Always-on registers and counters
  // ------------------------------------------------------------------------------------------
  logic [NumHarts-1:0] aon_hart_timeout;
  logic                aon_stage1;

  idscp_wdt_aon #(
      .NumHarts(NumHarts)
  ) u_aon (
      .clk_i          (clk_aon_i),
      .rst_ni         (rst_aon_ni),
      .req_valid_i    (aon_req_valid),
      .req_ready_o    (aon_req_ready),
      .req_i          (wdt_aon_req_t'(aon_req_bits)),
      .rsp_valid_o    (aon_rsp_valid),
      .rsp_ready_i    (aon_rsp_ready),
      .rsp_o          (aon_rsp),
      .hart_timeout_o (aon_hart_timeout),
      .stage1_o       (aon_stage1),
      .sys_reset_req_o(sys_reset_req_o)
  );

  // ------------------------------------------------------------------------------------------
  // Status into clk_core: each bit is an independent level, so one multi-bit synchronizer is
  // correct. The edge detectors reset with the core domain, so a status bit still set after a
  // core reset raises its event once more.
  // ------------------------------------------------------------------------------------------
  logic [NumHarts:0] status_sync;
  logic [NumHarts:0] status_prev_q;
  logic [NumHarts:0] event_q;
  logic              irq_q;

  idscp_sync_2ff #(
      .Width   (NumHarts + 1),
      .ResetVal('0)
  ) u_status_sync (
      .clk_i (clk_core_i),
      .rst_ni(rst_core_ni),
      .d_i   ({aon_stage1, aon_hart_timeout}),
      .q_o   (status_sync)
  );

  always_ff @(posedge clk_core_i or negedge rst_core_ni) begin
    if (!rst_core_ni) begin
      status_prev_q <= '0;
      event_q       <= '0;
      irq_q         <= 1'b0;
    end else begin
      status_prev_q <= status_sync;
      event_q       <= status_sync & ~status_prev_q;
      irq_q         <= |status_sync;
    end
  end

  assign hart_timeout_o = status_sync[NumHarts-1:0];
  assign stage1_o       = status_sync[NumHarts];

  always_comb begin
    irq_o      = '0;
    irq_o.ferr = irq_q;
  end

  localparam logic [31:0] WdtBlockAddr = PeriphBase | 32'(WdtBase);
  localparam logic [31:0] StatusAddr = WdtBlockAddr + 32'(WdtStatusOffs);

  for (genvar h = 0; h < NumHarts; h++) begin : gen_hart_event
    localparam logic [31:0] BeatAddr = WdtBlockAddr + 32'(WdtHeartbeatBase) + 32'(4 * h);

    always_comb begin
      err_o[h]           = ErrEventNone;
      err_o[h].valid     = event_q[h];
      err_o[h].src       = ErrSrcWatchdog;
      err_o[h].sev       = SevUncorrectable;
      err_o[h].addr      = PhysAddrW'(BeatAddr);
      err_o[h].syndrome  = 8'(h);
      err_o[h].requester = '{kind: SrcHart, hart: HartIdW'(h)};
    end
  end

  always_comb begin
    err_stage1_o           = ErrEventNone;
    err_stage1_o.valid     = event_q[NumHarts];
    err_stage1_o.src       = ErrSrcWatchdog;
    err_stage1_o.sev       = SevFatal;
    err_stage1_o.addr      = PhysAddrW'(StatusAddr);
    err_stage1_o.syndrome  = WdtSyndStage1;
    err_stage1_o.requester = '{kind: SrcCtrl, hart: '0};
  end

  `IDSCP_ASSERT_KNOWN(StatusKnown, {hart_timeout_o, stage1_o}, clk_core_i, rst_core_ni)
  `IDSCP_ASSERT_KNOWN(IrqKnown, irq_o, clk_core_i, rst_core_ni)
  `IDSCP_ASSERT_KNOWN(EventsKnown, {err_o, err_stage1_o}, clk_core_i, rst_core_ni)
  `IDSCP_ASSERT(EventsSingleCycle, (|event_q) |=> ((event_q & $past(event_q)) == '0), clk_core_i,
                rst_core_ni)
  `IDSCP_ASSERT_KNOWN(SysResetKnown, sys_reset_req_o, clk_aon_i, rst_aon_ni)

endmodule
