// Idaho-SCP top level's own cells: reset distribution, the top's clock-domain crossings, and the
// registers between units (voter events and the SoC status outputs).
//
// Resets: rst_core_ni through a triplicated reset synchronizer gives the debug module's reset
// (rst_dbg_tmr_no); that reset ANDed with no NDMRESET through a second one gives the complex's
// reset (rst_core_tmr_no, bit v for copy v of every triplicated register, bit 0 for every other
// core-domain flop); rst_aon_ni through a reset synchronizer gives the always-on reset. Each
// asserts asynchronously and releases on the second clock edge (test mode: the input reset).
// Crossings: dbg_en_i and the complex's reset state (a flop reset by the complex's reset, never
// the reset net) through a two-flop synchronizer in the debug module's reset domain, two to three
// clk_core edges; mtime_tick_i through a pulse synchronizer, one clk_core cycle per tick. The
// AXI4 ports' view of the complex's reset (cpx_in_rst_o) is a level from NDMRESET, its delayed
// copy and the synchronized reset state.
// Registers, one cycle each: the TCM multiplexers' voter event, the supervisory voter event (one
// event per rising source, syndrome bit per source), and the halted and sleeping status outputs,
// each a glitch-free flop output for the SoC's synchronizers.
`include "idscp_assert.svh"

module idscp_top_glue
  import idscp_pkg::*;
#(
    parameter  idscp_cfg_pkg::idscp_cfg_t Cfg       = idscp_cfg_pkg::ServerMain,
    parameter  int unsigned               SupNumSrc = 6,
    localparam int unsigned               NumHarts  = Cfg.NumHarts
) (
    // Clocks, resets, DFT
    input logic clk_core_i,
    input logic rst_core_ni,
    input logic clk_aon_i,
    input logic rst_aon_ni,
    input logic test_mode_i,
    // Reset distribution
    input logic ndmreset_i,  // the debug module's NDMRESET
    output logic [2:0] rst_dbg_tmr_no,  // the debug module's reset, one per copy
    output logic [2:0] rst_core_tmr_no,  // the complex's reset, one per copy
    output logic rst_aon_no,  // the always-on reset
    // Synchronized inputs (clk_core)
    input logic dbg_en_i,  // asynchronous
    output logic dbg_en_o,
    output logic sys_out_of_rst_o,  // the complex is out of reset
    output logic cpx_in_rst_o,  // the complex behind the AXI4 ports is in reset (a level)
    input logic mtime_tick_i,  // clk_aon: one-cycle timebase tick
    input logic timebase_sel_i,  // 1: mtime counts ticks, 0: every cycle
    output logic mtime_inc_o,  // mtime increment of this cycle
    // Voter events (clk_core)
    input logic tcm_mux_mismatch_i,  // a TCM multiplexer's routing flop
    output idscp_err_event_t tcm_mux_err_o,
    input logic [SupNumSrc-1:0] sup_mm_i,  // supervisory-path disagreement levels
    output idscp_err_event_t sup_err_o,
    // SoC status (clk_core)
    input logic ctrl_halted_i,
    input logic ctrl_sleeping_i,
    input logic [NumHarts-1:0] hart_halted_i,
    input logic [NumHarts-1:0] hart_sleeping_i,
    output logic ctrl_halted_o,
    output logic ctrl_sleeping_o,
    output logic [NumHarts-1:0] hart_halted_o,
    output logic [NumHarts-1:0] hart_sleeping_o
);

  `IDSCP_PARAM_CHECK(gen_sup_check, (SupNumSrc >= 1) && (SupNumSrc <= 8),
                     "idscp_top_glue: SupNumSrc must be 1 to 8 (one syndrome bit each)")

  // ------------------------------------------------------------------------------------------
  // Resets
  // ------------------------------------------------------------------------------------------
  logic rst_dbg_n;
  logic rst_sys_in_n;
  logic rst_core_n;

  // The core-domain reset synchronizers are triplicated and have one voted output per copy, so
  // a single upset in one of their flops or a transient in one of their voters cannot reset the
  // domain's triplicated state. The complex's synchronizer takes the debug module's reset ANDed
  // with NDMRESET (a flop of the debug module reset by rst_dbg_n): only one of the two changes
  // at a time, so its input has no glitch; test mode keeps NDMRESET out.
  idscp_rst_sync_tmr u_rst_sync_core (
      .clk_i      (clk_core_i),
      .rst_ni     (rst_core_ni),
      .test_mode_i(test_mode_i),
      .rst_tmr_no (rst_dbg_tmr_no)
  );

  assign rst_dbg_n    = rst_dbg_tmr_no[0];
  assign rst_sys_in_n = rst_dbg_n && (!ndmreset_i || test_mode_i);

  idscp_rst_sync_tmr u_rst_sync_sys (
      .clk_i      (clk_core_i),
      .rst_ni     (rst_sys_in_n),
      .test_mode_i(test_mode_i),
      .rst_tmr_no (rst_core_tmr_no)
  );

  assign rst_core_n = rst_core_tmr_no[0];

  idscp_rst_sync u_rst_sync_aon (
      .clk_i      (clk_aon_i),
      .rst_ni     (rst_aon_ni),
      .test_mode_i(test_mode_i),
      .rst_no     (rst_aon_no)
  );

  // ------------------------------------------------------------------------------------------
  // Crossings
  // ------------------------------------------------------------------------------------------
  // The complex's reset state as a level of the debug module's domain (system bus access is
  // refused until it reads released), and the debug-enable input. The reset state comes from a
  // flop of the complex's domain (u_sys_rst_state), not from the reset net, which is no data
  // path: the flop falls with rst_core_n and rises one edge after its release, and the
  // synchronizer, reset by the debug module's own reset, takes it like any level.
  logic sys_released;

  idscp_rst_state u_sys_rst_state (
      .clk_i     (clk_core_i),
      .rst_ni    (rst_core_n),
      .released_o(sys_released)
  );

  idscp_sync_2ff #(
      .Width   (2),
      .ResetVal(2'b00)
  ) u_sync_dbg (
      .clk_i (clk_core_i),
      .rst_ni(rst_dbg_n),
      .d_i   ({sys_released, dbg_en_i}),
      .q_o   ({sys_out_of_rst_o, dbg_en_o})
  );

  // The AXI4 ports stay out of NDMRESET and are told that the complex is in reset: from the
  // edge that sets NDMRESET (the complex's reset asserts after that edge, so every input from
  // it sampled at the next edge is void) until the release of the complex's reset has passed
  // u_sync_dbg (its units have left reset by then). The delayed copy of NDMRESET bridges the
  // cycles before u_sync_dbg sees the reset, whatever the length of the NDMRESET pulse. Test
  // mode keeps NDMRESET out, as at the synchronizer. A level from flops, used as data.
  logic ndmreset_q;  // NDMRESET one cycle later

  always_ff @(posedge clk_core_i or negedge rst_dbg_n) begin
    if (!rst_dbg_n) begin
      ndmreset_q <= 1'b0;
    end else begin
      ndmreset_q <= ndmreset_i;
    end
  end

  assign cpx_in_rst_o = ((ndmreset_i || ndmreset_q) && !test_mode_i) || !sys_out_of_rst_o;

  // Timebase: each clk_aon tick becomes one clk_core cycle of mtime_tick (ticks at least
  // three clk_core cycles apart, the pulse synchronizer's limit).
  logic mtime_tick;

  idscp_pulse_sync u_sync_mtime_tick (
      .src_clk_i  (clk_aon_i),
      .src_rst_ni (rst_aon_no),
      .src_pulse_i(mtime_tick_i),
      .dst_clk_i  (clk_core_i),
      .dst_rst_ni (rst_core_n),
      .dst_pulse_o(mtime_tick)
  );

  assign mtime_inc_o = timebase_sel_i ? mtime_tick : 1'b1;

  // ------------------------------------------------------------------------------------------
  // Voter events
  // ------------------------------------------------------------------------------------------
  // The TCM multiplexers' routing-flop disagreement, as a control-domain voter event: the valid
  // comes from a flop, the other fields are constants.
  logic tcm_mux_err_valid_q;

  always_ff @(posedge clk_core_i or negedge rst_core_n) begin
    if (!rst_core_n) begin
      tcm_mux_err_valid_q <= 1'b0;
    end else begin
      tcm_mux_err_valid_q <= tcm_mux_mismatch_i;
    end
  end

  always_comb begin
    tcm_mux_err_o          = ErrEventNone;
    tcm_mux_err_o.valid    = tcm_mux_err_valid_q;
    tcm_mux_err_o.src      = ErrSrcCtrlVoter;
    tcm_mux_err_o.sev      = SevCorrectable;
    tcm_mux_err_o.syndrome = 8'hFE;
  end

  // Supervisory-path voters: each source's disagreement level is registered; every rising edge
  // of a source (a new disagreement) raises one control-domain voter event whose syndrome names
  // the sources that rose. The event's valid and syndrome come from flops.
  logic [SupNumSrc-1:0] sup_mm_q;
  logic [SupNumSrc-1:0] sup_err_rise_q;

  always_ff @(posedge clk_core_i or negedge rst_core_n) begin
    if (!rst_core_n) begin
      sup_mm_q       <= '0;
      sup_err_rise_q <= '0;
    end else begin
      sup_mm_q       <= sup_mm_i;
      sup_err_rise_q <= sup_mm_i & ~sup_mm_q;
    end
  end

  always_comb begin
    sup_err_o          = ErrEventNone;
    sup_err_o.valid    = |sup_err_rise_q;
    sup_err_o.src      = ErrSrcCtrlVoter;
    sup_err_o.sev      = SevCorrectable;
    sup_err_o.syndrome = 8'(sup_err_rise_q);
  end

  // ------------------------------------------------------------------------------------------
  // SoC status outputs: registered, so that each is a glitch-free flop output for the SoC's
  // synchronizers (one cycle after the state it reports)
  // ------------------------------------------------------------------------------------------
  logic                ctrl_halted_q;
  logic                ctrl_sleeping_q;
  logic [NumHarts-1:0] hart_halted_q;
  logic [NumHarts-1:0] hart_sleeping_q;

  always_ff @(posedge clk_core_i or negedge rst_core_n) begin
    if (!rst_core_n) begin
      ctrl_halted_q   <= 1'b0;
      ctrl_sleeping_q <= 1'b0;
      hart_halted_q   <= '0;
      hart_sleeping_q <= '0;
    end else begin
      ctrl_halted_q   <= ctrl_halted_i;
      ctrl_sleeping_q <= ctrl_sleeping_i;
      hart_halted_q   <= hart_halted_i;
      hart_sleeping_q <= hart_sleeping_i;
    end
  end

  assign ctrl_halted_o   = ctrl_halted_q;
  assign ctrl_sleeping_o = ctrl_sleeping_q;
  assign hart_halted_o   = hart_halted_q;
  assign hart_sleeping_o = hart_sleeping_q;

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
  `IDSCP_ASSERT_KNOWN(RstKnown, {rst_core_tmr_no, rst_aon_no}, clk_core_i, rst_dbg_n)
  `IDSCP_ASSERT_KNOWN(SyncKnown, {dbg_en_o, sys_out_of_rst_o, mtime_inc_o}, clk_core_i, rst_core_n)
  `IDSCP_ASSERT_KNOWN(EventKnown, {tcm_mux_err_o.valid, sup_err_o.valid}, clk_core_i, rst_core_n)
  `IDSCP_ASSERT_KNOWN(StatusKnown, {ctrl_halted_o, ctrl_sleeping_o, hart_halted_o, hart_sleeping_o
                      }, clk_core_i, rst_core_n)
  // The reset-state flag never reads released while the complex is in reset (NDMRESET or the
  // release of its synchronizer still pending) and the debug module is not.
  `IDSCP_ASSERT(ReleasedInReset, !rst_core_n |-> !sys_released, clk_core_i, rst_dbg_n)

endmodule
