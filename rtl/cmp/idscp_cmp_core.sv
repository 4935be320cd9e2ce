// Compute core: NumHarts fine-grained multithreaded RV32IMAC harts.
//
// The front end (idscp_cmp_frontend: thread select, instruction cache port, branch predictor,
// fetch buffers) feeds the pipeline (idscp_cmp_pipeline: issue select, register read, execute,
// memory, writeback), six stages in all. Interfaces: the instruction cache port (request one
// per cycle, response exactly one cycle after acceptance, ic_wake_i after a miss), the
// load-store port (request from MEM always accepted, response exactly one cycle later in WB,
// lsu_wake_i after a replay), per-hart control and status from and to the hart run
// controller, per-hart interrupt lines, per-hart debug control, the retirement trace and the
// register-file parity error event, the debug triggers and hits, and the register-file error
// injection. The hart reset, boot pc and fetch enable of the hart control go to the front end
// directly; the pipeline tells the front end which harts sleep (WFI, stopped, halted or
// quiescing; a parked hart keeps fetching); a hart's fetch is busy while the front end presents
// a request of the hart or the cache's response of the cycle is the hart's, which
// HART_STATUS.QUIESCED excludes; a FENCE.I request of a hart to the load-store unit tells the
// front end to invalidate the hart's BTB entries. Each hart's rst_req is registered here first
// (set by rst_ni), so the hart reset reaches the pipeline and the front end from a flop, one
// cycle after the hart run controller raises or drops it; its boot_pc is registered in the
// same stage, loaded while the controller's rst_req is high, so the pc the hart and the front
// end take in each reset cycle is the one the controller presented with that cycle's reset.
// The front end's predictor parity events and injection pass through. No other logic besides
// those decodes.
module idscp_cmp_core
  import idscp_cfg_pkg::*;
  import idscp_pkg::*;
  import idscp_cmp_pkg::*;
#(
    parameter idscp_cfg_t  Cfg      = ServerMain,
    // Derived, do not override
    parameter int unsigned NumHarts = Cfg.NumHarts
) (
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    // Hart run controller
    input  idscp_hart_ctrl_t   [NumHarts-1:0]              hart_ctrl_i,
    output idscp_hart_status_t [NumHarts-1:0]              hart_status_o,
    input  logic               [NumHarts-1:0]              lsu_hart_idle_i,
    input  logic               [NumHarts-1:0]              lsu_unc_pend_i,   // uncached access
                                                                             // awaits re-issue
    output logic               [NumHarts-1:0]              lsu_unc_hold_o,   // hart halts: no
                                                                             // uncached start
    // Instruction cache
    output logic                                           ic_req_valid_o,
    input  logic                                           ic_req_ready_i,
    output ic_req_t                                        ic_req_o,
    input  logic                                           ic_rsp_valid_i,
    input  ic_rsp_t                                        ic_rsp_i,
    input  logic               [NumHarts-1:0]              ic_wake_i,
    // Load-store unit
    output logic                                           lsu_req_valid_o,
    output lsu_req_t                                       lsu_req_o,
    input  logic                                           lsu_rsp_valid_i,
    input  lsu_rsp_t                                       lsu_rsp_i,
    input  logic               [NumHarts-1:0]              lsu_wake_i,
    // Interrupts
    input  idscp_irq_t         [NumHarts-1:0]              irq_i,
    // Debug
    input  idscp_dbg_req_t     [NumHarts-1:0]              dbg_req_i,
    output idscp_dbg_rsp_t     [NumHarts-1:0]              dbg_rsp_o,
    // Trigger configuration from the debug module, and the triggers that fired
    input  idscp_dbg_trig_t    [NumHarts-1:0]              trig_i,
    output logic               [NumHarts-1:0][NumTrig-1:0] trig_hit_o,
    // Register-file error injection (error management unit, InjRegfile0 + h)
    input  idscp_err_inj_t     [NumHarts-1:0]              inj_i,
    output logic               [NumHarts-1:0]              inj_done_o,
    // Retirement trace
    output idscp_trace_t                                   trace_o,
    output logic               [ HartIdW-1:0]              trace_hart_o,
    // Error events: register parity; predictor parity (FeErr* indices)
    output idscp_err_event_t                               err_o,
    output idscp_err_event_t   [FeNumErr-1:0]              fe_err_o,
    // Predictor error injection (error management unit, InjBtb)
    input  idscp_err_inj_t                                 fe_inj_i,
    output logic                                           fe_inj_done_o
);

  `include "idscp_assert.svh"

  `IDSCP_PARAM_CHECK(gen_cfg_check, cfg_is_legal(Cfg), "idscp_cmp_core: illegal Cfg")
  `IDSCP_PARAM_CHECK(gen_harts_check, NumHarts == Cfg.NumHarts,
                     "idscp_cmp_core: NumHarts is derived and must not be overridden")

  logic       [NumHarts-1:0]       hart_rst;
  logic       [NumHarts-1:0][31:0] hart_boot_pc;
  logic       [NumHarts-1:0]       hart_fetch_en;
  logic       [NumHarts-1:0]       hart_sleep;
  logic       [NumHarts-1:0]       fe_idle;
  logic       [NumHarts-1:0]       hart_fencei;
  logic       [NumHarts-1:0]       fe_valid;
  fe_insn_t   [NumHarts-1:0]       fe_insn;
  logic       [NumHarts-1:0]       fe_pop;
  redirect_t  [         1:0]       redirect;
  bp_update_t                      bp_update;

  // The front end has at most one fetch in flight, answered exactly one cycle after its
  // acceptance with the hart of the request, and its request comes from registers chosen one
  // cycle ahead: a sleeping or quiescing hart may still present a request in its first cycle
  // of sleep, none after. A hart's fetch is idle when neither this cycle's request nor this
  // cycle's response is the hart's.
  for (genvar h = 0; h < NumHarts; h++) begin : gen_fe_idle
    assign fe_idle[h] = !(ic_rsp_valid_i && (ic_rsp_i.hart == HartIdW'(h))) &&
                        !(ic_req_valid_o && (ic_req_o.hart == HartIdW'(h)));
  end

  // FENCE.I leaves the pipeline as a load-store request (from the MEM registers); the front end
  // invalidates the hart's BTB entries, before the hart fetches after the FENCE.I.
  for (genvar h = 0; h < NumHarts; h++) begin : gen_fencei
    assign hart_fencei[h] = lsu_req_valid_o && (lsu_req_o.op == LsuFenceI) &&
                            (lsu_req_o.hart == HartIdW'(h));
  end

  // The hart reset, from a flop at the core boundary (it fans out to every stage's kill, the
  // register files, the CSRs and the front end), and the boot pc through the same stage. The
  // hart and its front end load the pc in every cycle of their reset, the last one included,
  // which is the cycle after the controller dropped rst_req: in that cycle the controller's
  // boot_pc may already have changed (a restart sequence shows HART_RESTART_PC only while it
  // holds the hart in reset). The registered pc is loaded only while the controller's rst_req
  // is high, so it pairs each registered reset with the pc presented together with it.
  idscp_hart_ctrl_t [NumHarts-1:0]       hart_ctrl;
  logic             [NumHarts-1:0]       hart_rst_q;
  logic             [NumHarts-1:0][31:0] hart_boot_pc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hart_rst_q <= '1;
    end else begin
      for (int unsigned h = 0; h < NumHarts; h++) begin
        hart_rst_q[h] <= hart_ctrl_i[h].rst_req;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hart_boot_pc_q <= {NumHarts{idscp_reg_pkg::HrcHartBootPcReset}};
    end else begin
      for (int unsigned h = 0; h < NumHarts; h++) begin
        if (hart_ctrl_i[h].rst_req) begin
          hart_boot_pc_q[h] <= hart_ctrl_i[h].boot_pc;
        end
      end
    end
  end

  for (genvar h = 0; h < NumHarts; h++) begin : gen_hart_ctrl
    always_comb begin
      hart_ctrl[h]         = hart_ctrl_i[h];
      hart_ctrl[h].rst_req = hart_rst_q[h];
      hart_ctrl[h].boot_pc = hart_boot_pc_q[h];
    end
    assign hart_rst[h]      = hart_rst_q[h];
    assign hart_boot_pc[h]  = hart_boot_pc_q[h];
    assign hart_fetch_en[h] = hart_ctrl_i[h].fetch_en;
  end


  idscp_cmp_frontend #(
      .Cfg(Cfg)
  ) u_frontend (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .hart_rst_i     (hart_rst),
      .hart_boot_pc_i (hart_boot_pc),
      .hart_fetch_en_i(hart_fetch_en),
      .hart_sleep_i   (hart_sleep),
      .hart_fencei_i  (hart_fencei),
      .ic_req_valid_o (ic_req_valid_o),
      .ic_req_ready_i (ic_req_ready_i),
      .ic_req_o       (ic_req_o),
      .ic_rsp_valid_i (ic_rsp_valid_i),
      .ic_rsp_i       (ic_rsp_i),
      .ic_wake_i      (ic_wake_i),
      .fe_valid_o     (fe_valid),
      .fe_insn_o      (fe_insn),
      .fe_pop_i       (fe_pop),
      .redirect_i     (redirect),
      .bp_update_i    (bp_update),
      .err_o          (fe_err_o),
      .inj_i          (fe_inj_i),
      .inj_done_o     (fe_inj_done_o)
  );

  idscp_cmp_pipeline #(
      .Cfg(Cfg)
  ) u_pipeline (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .hart_ctrl_i    (hart_ctrl),
      .hart_status_o  (hart_status_o),
      .lsu_hart_idle_i(lsu_hart_idle_i),
      .lsu_unc_pend_i (lsu_unc_pend_i),
      .lsu_unc_hold_o (lsu_unc_hold_o),
      .fe_idle_i      (fe_idle),
      .fe_valid_i     (fe_valid),
      .fe_insn_i      (fe_insn),
      .fe_pop_o       (fe_pop),
      .redirect_o     (redirect),
      .bp_update_o    (bp_update),
      .hart_sleep_o   (hart_sleep),
      .lsu_req_valid_o(lsu_req_valid_o),
      .lsu_req_o      (lsu_req_o),
      .lsu_rsp_valid_i(lsu_rsp_valid_i),
      .lsu_rsp_i      (lsu_rsp_i),
      .lsu_wake_i     (lsu_wake_i),
      .irq_i          (irq_i),
      .dbg_req_i      (dbg_req_i),
      .dbg_rsp_o      (dbg_rsp_o),
      .trig_i         (trig_i),
      .trig_hit_o     (trig_hit_o),
      .inj_i          (inj_i),
      .inj_done_o     (inj_done_o),
      .trace_o        (trace_o),
      .trace_hart_o   (trace_hart_o),
      .err_o          (err_o)
  );

  `IDSCP_ASSERT_KNOWN(IcReqValidKnown, ic_req_valid_o)
  `IDSCP_ASSERT_KNOWN(LsuReqValidKnown, lsu_req_valid_o)
  `IDSCP_ASSERT_KNOWN(StatusKnown, hart_status_o)
  `IDSCP_ASSERT_KNOWN(ErrKnown, err_o)
  `IDSCP_ASSERT_KNOWN(FeErrValidKnown, {fe_err_o[FeErrBtb].valid, fe_err_o[FeErrPht].valid,
                                        fe_err_o[FeErrRas].valid})

endmodule
