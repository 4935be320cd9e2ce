// Error management unit.
//
// Collects the error events of the complex (err_i, one holding register per input), counts
// correctable events per group with thresholds, logs one event per cycle into ErrBanks record
// banks by severity (round robin among the inputs holding the winning severity), raises the
// firmware-first interrupt irq_o.ferr to the control core and drives the uncorrectable and
// fatal outputs to the SoC error aggregator; it holds the NumInj error-injection registers.
// Latency, for an event presented in cycle E: interrupt cause registered at the end of E + 1,
// irq_o.ferr high in E + 2; record written at the end of E + 2 and readable, with
// err_uncorrectable_o / err_fatal_o, in E + 3 (one cycle more per held event of higher severity
// or served before it by the round robin); CORR_COUNT shows the event from E + 2. Register
// target: always ready, response one cycle after acceptance. Handshakes: err_i are single-cycle
// strobes; inj_o are levels, inj_done_i a one-cycle pulse per performed injection. All outputs
// come from flops. The unit depends on no input map: an input's position only sets its place in
// the round robin.
module idscp_emu
  import idscp_pkg::*;
  import idscp_emu_pkg::*;
#(
    parameter idscp_cfg_pkg::idscp_cfg_t Cfg = idscp_cfg_pkg::ServerMain,
    parameter int unsigned NumErrIn = 30,  // event inputs, 1 to 48; set by the top level
    // Derived, do not override
    parameter int unsigned ErrBanks = Cfg.ErrBanks,
    parameter int unsigned NumHarts = Cfg.NumHarts
) (
    input  logic                            clk_i,
    // verilator lint_off SYNCASYNCNET
    input  logic                            rst_ni,               // also sampled by asserts
    // verilator lint_on SYNCASYNCNET
    // Register target port (PeriphTgtEmu)
    input  logic                            req_valid_i,
    output logic                            req_ready_o,          // constant 1
    input  idscp_reg_req_t                  req_i,
    output logic                            rsp_valid_o,
    output idscp_reg_rsp_t                  rsp_o,
    // Error events from the units
    input  idscp_err_event_t [NumErrIn-1:0] err_i,
    // Firmware-first interrupt to the control core (only ferr driven) and SoC outputs
    output idscp_irq_t                      irq_o,
    output logic                            err_uncorrectable_o,  // STATUS.UNCORR
    output logic                            err_fatal_o,          // STATUS.FATAL
    // Error injection, indexed by the Inj* constants
    output idscp_err_inj_t   [  NumInj-1:0] inj_o,
    input  logic             [  NumInj-1:0] inj_done_i
);

  `include "idscp_assert.svh"

  `IDSCP_PARAM_CHECK(gen_cfg_check, idscp_cfg_pkg::cfg_is_legal(Cfg),
                     "idscp_emu: illegal configuration")
  `IDSCP_PARAM_CHECK(gen_derived_check, (ErrBanks == Cfg.ErrBanks) && (NumHarts == Cfg.NumHarts),
                     "idscp_emu: ErrBanks and NumHarts are derived from Cfg")
  `IDSCP_PARAM_CHECK(gen_banks_check, (ErrBanks >= 1) && (ErrBanks <= MaxBanks),
                     "idscp_emu: ErrBanks must be 1 to 8")
  `IDSCP_PARAM_CHECK(gen_num_err_in_check, (NumErrIn >= 1) && (NumErrIn <= MaxErrIn),
                     "idscp_emu: NumErrIn must be 1 to 48")

  // Capture to allocation
  logic     [ NumErrIn-1:0]             hold_valid;
  emu_rec_t [ NumErrIn-1:0]             hold;
  logic     [ NumErrIn-1:0]             hold_free;
  // Capture to registers
  logic     [   NumSev-1:0]             arrived;
  logic                                 cap_lost;
  logic                                 thr_hit;
  logic     [NumGroups-1:0][CountW-1:0] count;
  logic     [NumGroups-1:0][CountW-1:0] thresh;
  logic     [NumGroups-1:0]             cnt_wr;
  logic     [NumGroups-1:0]             thr_wr;
  logic     [   CountW-1:0]             cnt_wdata;
  logic     [   CountW-1:0]             thr_wdata;
  // Allocation to registers
  logic     [ ErrBanks-1:0]             rec_valid;
  emu_rec_t [ ErrBanks-1:0]             rec;
  logic     [ ErrBanks-1:0][CountW-1:0] rec_ovf;
  logic                                 alloc_lost;
  logic                                 uncorr;
  logic                                 fatal;
  logic     [ ErrBanks-1:0]             clear;
  logic                                 ferr;

  idscp_emu_capture #(
      .NumErrIn(NumErrIn)
  ) u_capture (
      .clk_i,
      .rst_ni,
      .err_i,
      .hold_free_i (hold_free),
      .hold_valid_o(hold_valid),
      .hold_o      (hold),
      .arrived_o   (arrived),
      .lost_o      (cap_lost),
      .cnt_wr_i    (cnt_wr),
      .thr_wr_i    (thr_wr),
      .cnt_wdata_i (cnt_wdata),
      .thr_wdata_i (thr_wdata),
      .count_o     (count),
      .thresh_o    (thresh),
      .thr_hit_o   (thr_hit)
  );

  idscp_emu_alloc #(
      .NumErrIn(NumErrIn),
      .ErrBanks(ErrBanks)
  ) u_alloc (
      .clk_i,
      .rst_ni,
      .hold_valid_i(hold_valid),
      .hold_i      (hold),
      .hold_free_o (hold_free),
      .clear_i     (clear),
      .rec_valid_o (rec_valid),
      .rec_o       (rec),
      .rec_ovf_o   (rec_ovf),
      .lost_o      (alloc_lost),
      .uncorr_o    (uncorr),
      .fatal_o     (fatal)
  );

  idscp_emu_regs #(
      .ErrBanks(ErrBanks),
      .NumHarts(NumHarts)
  ) u_regs (
      .clk_i,
      .rst_ni,
      .req_valid_i,
      .req_ready_o,
      .req_i,
      .rsp_valid_o,
      .rsp_o,
      .arrived_i   (arrived),
      .cap_lost_i  (cap_lost),
      .thr_hit_i   (thr_hit),
      .count_i     (count),
      .thresh_i    (thresh),
      .cnt_wr_o    (cnt_wr),
      .thr_wr_o    (thr_wr),
      .cnt_wdata_o (cnt_wdata),
      .thr_wdata_o (thr_wdata),
      .alloc_lost_i(alloc_lost),
      .rec_valid_i (rec_valid),
      .rec_i       (rec),
      .rec_ovf_i   (rec_ovf),
      .uncorr_i    (uncorr),
      .fatal_i     (fatal),
      .clear_o     (clear),
      .ferr_o      (ferr),
      .inj_o,
      .inj_done_i
  );

  always_comb begin
    irq_o      = '0;
    irq_o.ferr = ferr;
  end

  assign err_uncorrectable_o = uncorr;
  assign err_fatal_o         = fatal;

  `IDSCP_ASSERT_KNOWN(IrqKnown, irq_o)
  `IDSCP_ASSERT_KNOWN(SocKnown, {err_uncorrectable_o, err_fatal_o})
  `IDSCP_ASSERT_KNOWN(InjKnown, inj_o)
  `IDSCP_ASSERT_KNOWN(ReqReadyKnown, req_ready_o)
  `IDSCP_ASSERT_KNOWN(RspValidKnown, rsp_valid_o)
  `IDSCP_ASSERT_KNOWN_IF(RspKnown, rsp_o, rsp_valid_o)

endmodule
