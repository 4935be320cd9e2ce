// AXI4 subordinate (32-bit data, 32-bit address, 4-bit ID) into the TCMs and peripherals.
//
// The SoC's boot and register-access port. A read engine (idscp_axi_sub_rd) and a write engine
// (idscp_axi_sub_wr) each serve their bursts in order, one beat per cycle at most, so responses
// of every ID return in request order while reads and writes progress independently. The
// engines share the TCM requester port (response one cycle after acceptance) and the register
// requester port (one request outstanding), each through a two-way round-robin arbiter. Unmapped
// bursts get DECERR on every beat, malformed ones SLVERR, a target error or a poisoned TCM read
// SLVERR on its beat; rd_err_o / wr_err_o report the bursts answered with an error by the
// subordinate itself, among them the bursts its firewall refuses (SLVERR: a non-secure access
// to the ITCM or the control core's private DTCM window, and while sub_lock_i is set any write
// or unprivileged read there). Every AXI channel is registered in a FIFO: no combinational
// path runs from an AXI input to an AXI output. tcm_req_valid_o and reg_req_valid_o do not
// depend on the ready inputs. The ready outputs are low until the first edge after the release
// of rst_ni. While tgt_rst_i is high (the TCMs and the register bus in reset) no burst is
// accepted, no target request is offered, the request in flight is answered SLVERR and every
// accepted burst is finished as an error burst, so that each is answered.
module idscp_axi_sub
  import idscp_pkg::*;
  import idscp_axi_pkg::*;
  import idscp_axi_sub_pkg::*;
#(
    parameter idscp_cfg_pkg::idscp_cfg_t Cfg = idscp_cfg_pkg::ServerMain
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    // The TCM subsystem and the register bus are in reset (a level from flops)
    input  logic             tgt_rst_i,
    // Firewall lock (system control SUB_LOCK.LOCK), a level from a register
    input  logic             sub_lock_i,
    // AXI4 subordinate port
    input  axi_sub_req_t     axi_req_i,
    output axi_sub_rsp_t     axi_rsp_o,
    // TCM requester port (to the TCM subsystem's sub port)
    output logic             tcm_req_valid_o,
    input  logic             tcm_req_ready_i,
    output idscp_tcm_req_t   tcm_req_o,
    input  logic             tcm_rsp_valid_i,
    input  idscp_tcm_rsp_t   tcm_rsp_i,
    // Register-bus requester port (to the peripheral crossbar)
    output logic             reg_req_valid_o,
    input  logic             reg_req_ready_i,
    output idscp_reg_req_t   reg_req_o,
    input  logic             reg_rsp_valid_i,
    input  idscp_reg_rsp_t   reg_rsp_i,
    // Error events: a read or write burst answered with DECERR or SLVERR by the subordinate
    output idscp_err_event_t rd_err_o,
    output idscp_err_event_t wr_err_o
);

  `include "idscp_assert.svh"

  `IDSCP_PARAM_CHECK(gen_cfg_check, idscp_cfg_pkg::cfg_is_legal(Cfg),
                     "idscp_axi_sub: illegal configuration")

  localparam int unsigned EngRd = 0;  // arbiter index of the read engine
  localparam int unsigned EngWr = 1;  // arbiter index of the write engine
  localparam int unsigned NumEng = 2;

  localparam idscp_src_t SubSrc = '{kind: SrcAxiSub, hart: '0};

  // ------------------------------------------------------------------------------------------
  // Port open: a FIFO held in reset has room, so its ready (and its push) waits for this flop,
  // which the first edge after the release sets; the address channels also close while the
  // targets are in reset.
  // ------------------------------------------------------------------------------------------
  logic run_q;
  logic ax_open;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  assign ax_open = run_q && !tgt_rst_i;

  // ------------------------------------------------------------------------------------------
  // Engines
  // ------------------------------------------------------------------------------------------
  logic      [NumEng-1:0] eng_tcm_valid;
  logic      [NumEng-1:0] eng_tcm_gnt;
  logic      [NumEng-1:0] eng_reg_valid;
  logic      [NumEng-1:0] eng_reg_gnt;
  logic      [NumEng-1:0] eng_reg_rsp_valid;
  sub_beat_t [NumEng-1:0] eng_beat;

  idscp_axi_sub_rd #(
      .Cfg(Cfg)
  ) u_rd (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .tgt_rst_i      (tgt_rst_i),
      .ax_open_i      (ax_open),
      .lock_i         (sub_lock_i),
      .ar_valid_i     (axi_req_i.ar_valid),
      .ar_ready_o     (axi_rsp_o.ar_ready),
      .ar_i           (axi_req_i.ar),
      .r_valid_o      (axi_rsp_o.r_valid),
      .r_ready_i      (axi_req_i.r_ready),
      .r_o            (axi_rsp_o.r),
      .tcm_valid_o    (eng_tcm_valid[EngRd]),
      .tcm_gnt_i      (eng_tcm_gnt[EngRd]),
      .reg_valid_o    (eng_reg_valid[EngRd]),
      .reg_gnt_i      (eng_reg_gnt[EngRd]),
      .beat_o         (eng_beat[EngRd]),
      .tcm_rsp_valid_i(tcm_rsp_valid_i),
      .tcm_rsp_i      (tcm_rsp_i),
      .reg_rsp_valid_i(eng_reg_rsp_valid[EngRd]),
      .reg_rsp_i      (reg_rsp_i),
      .err_o          (rd_err_o)
  );

  idscp_axi_sub_wr #(
      .Cfg(Cfg)
  ) u_wr (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .tgt_rst_i      (tgt_rst_i),
      .ax_open_i      (ax_open),
      .w_open_i       (run_q),
      .lock_i         (sub_lock_i),
      .aw_valid_i     (axi_req_i.aw_valid),
      .aw_ready_o     (axi_rsp_o.aw_ready),
      .aw_i           (axi_req_i.aw),
      .w_valid_i      (axi_req_i.w_valid),
      .w_ready_o      (axi_rsp_o.w_ready),
      .w_i            (axi_req_i.w),
      .b_valid_o      (axi_rsp_o.b_valid),
      .b_ready_i      (axi_req_i.b_ready),
      .b_o            (axi_rsp_o.b),
      .tcm_valid_o    (eng_tcm_valid[EngWr]),
      .tcm_gnt_i      (eng_tcm_gnt[EngWr]),
      .reg_valid_o    (eng_reg_valid[EngWr]),
      .reg_gnt_i      (eng_reg_gnt[EngWr]),
      .beat_o         (eng_beat[EngWr]),
      .tcm_rsp_valid_i(tcm_rsp_valid_i),
      .tcm_rsp_i      (tcm_rsp_i),
      .reg_rsp_valid_i(eng_reg_rsp_valid[EngWr]),
      .reg_rsp_i      (reg_rsp_i),
      .err_o          (wr_err_o)
  );

  // ------------------------------------------------------------------------------------------
  // TCM port: round-robin between the engines
  // ------------------------------------------------------------------------------------------
  logic      [NumEng-1:0] tcm_sel;
  logic                   tcm_sel_idx;
  logic                   tcm_accept;
  sub_beat_t              tcm_beat;

  idscp_arb_rr #(
      .N(NumEng)
  ) u_tcm_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (eng_tcm_valid),
      .advance_i(tcm_accept),
      .gnt_o    (tcm_sel),
      .gnt_idx_o(tcm_sel_idx)
  );

  assign tcm_beat        = eng_beat[tcm_sel_idx];
  assign tcm_req_valid_o = |tcm_sel;
  assign tcm_accept      = tcm_req_valid_o && tcm_req_ready_i;
  assign eng_tcm_gnt     = tcm_sel & {NumEng{tcm_req_ready_i}};

  always_comb begin
    tcm_req_o       = '0;
    tcm_req_o.addr  = tcm_beat.addr;
    tcm_req_o.we    = tcm_beat.we;
    tcm_req_o.be    = tcm_beat.be;
    tcm_req_o.wdata = tcm_beat.wdata;
    tcm_req_o.amo   = AmoNone;
    tcm_req_o.src   = SubSrc;
  end

  // ------------------------------------------------------------------------------------------
  // Register port: one request outstanding, round-robin between the engines
  // ------------------------------------------------------------------------------------------
  logic      [NumEng-1:0] reg_sel;
  logic                   reg_sel_idx;
  logic                   reg_accept;
  logic                   reg_busy_q;
  logic                   reg_owner_q;
  sub_beat_t              reg_beat;

  idscp_arb_rr #(
      .N(NumEng)
  ) u_reg_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (eng_reg_valid & {NumEng{!reg_busy_q}}),
      .advance_i(reg_accept),
      .gnt_o    (reg_sel),
      .gnt_idx_o(reg_sel_idx)
  );

  assign reg_beat        = eng_beat[reg_sel_idx];
  assign reg_req_valid_o = |reg_sel;
  assign reg_accept      = reg_req_valid_o && reg_req_ready_i;
  assign eng_reg_gnt     = reg_sel & {NumEng{reg_req_ready_i}};

  always_comb begin
    reg_req_o       = '0;
    reg_req_o.addr  = {reg_beat.addr[31:2], 2'b00};
    reg_req_o.we    = reg_beat.we;
    reg_req_o.be    = reg_beat.addr[2] ? reg_beat.be[7:4] : reg_beat.be[3:0];
    reg_req_o.wdata = reg_beat.addr[2] ? reg_beat.wdata[63:32] : reg_beat.wdata[31:0];
    reg_req_o.src   = SubSrc;
  end

  // The outstanding register request and the engine its response belongs to. A reset of the
  // register bus ends it: its engine answers it with SLVERR.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reg_busy_q  <= 1'b0;
      reg_owner_q <= 1'b0;
    end else begin
      if (tgt_rst_i) begin
        reg_busy_q <= 1'b0;
      end else if (reg_accept) begin
        reg_busy_q  <= 1'b1;
        reg_owner_q <= reg_sel_idx;
      end else if (reg_rsp_valid_i) begin
        reg_busy_q <= 1'b0;
      end
    end
  end

  assign eng_reg_rsp_valid[EngRd] = reg_rsp_valid_i && !tgt_rst_i && (reg_owner_q == 1'(EngRd));
  assign eng_reg_rsp_valid[EngWr] = reg_rsp_valid_i && !tgt_rst_i && (reg_owner_q == 1'(EngWr));

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
  logic tcm_accept_q;  // history for the one-expression form of the TCM response timing

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tcm_accept_q <= 1'b0;
    end else begin
      tcm_accept_q <= tcm_accept;
    end
  end

  // AXI4 manager rules on the inputs: valid held until ready, payload stable.
  `IDSCP_ASSUME(aw_hold_m,
                (axi_req_i.aw_valid && !axi_rsp_o.aw_ready) |=> (axi_req_i.aw_valid && $stable
                (axi_req_i.aw)))
  `IDSCP_ASSUME(w_hold_m,
                (axi_req_i.w_valid && !axi_rsp_o.w_ready) |=> (axi_req_i.w_valid && $stable
                (axi_req_i.w)))
  `IDSCP_ASSUME(ar_hold_m,
                (axi_req_i.ar_valid && !axi_rsp_o.ar_ready) |=> (axi_req_i.ar_valid && $stable
                (axi_req_i.ar)))
  // Targets out of reset: a TCM response exactly one cycle after acceptance, register responses
  // only for the outstanding request.
  `IDSCP_ASSUME(tcm_rsp_timing_m, tgt_rst_i || (tcm_rsp_valid_i == tcm_accept_q))
  `IDSCP_ASSUME(reg_rsp_outstanding_m, tgt_rst_i || !reg_rsp_valid_i || reg_busy_q)
  // The reset of the targets: no request offered, no address accepted, no ready before the
  // port has left its own reset.
  `IDSCP_ASSERT_EXPR(no_req_in_tgt_rst_a, !(tgt_rst_i && (tcm_req_valid_o || reg_req_valid_o)))
  `IDSCP_ASSERT_EXPR(no_ax_in_tgt_rst_a, !(tgt_rst_i && (axi_rsp_o.aw_ready || axi_rsp_o.ar_ready)))
  `IDSCP_ASSERT_EXPR(no_ready_before_run_a,
                     run_q || !(axi_rsp_o.aw_ready || axi_rsp_o.w_ready || axi_rsp_o.ar_ready))
  // Our requests and the one-outstanding rule of the register bus.
  `IDSCP_ASSERT_EXPR(tcm_sel_onehot_a, $onehot0(tcm_sel))
  `IDSCP_ASSERT_EXPR(reg_sel_onehot_a, $onehot0(reg_sel))
  `IDSCP_ASSERT_EXPR(reg_one_outstanding_a, !(reg_req_valid_o && reg_busy_q))
  `IDSCP_ASSERT(tcm_req_hold_a, (tcm_req_valid_o && !tcm_req_ready_i) |=> tcm_req_valid_o)
  `IDSCP_ASSERT(reg_req_hold_a, (reg_req_valid_o && !reg_req_ready_i) |=> reg_req_valid_o)
  `IDSCP_ASSERT_KNOWN(tcm_req_valid_known_a, tcm_req_valid_o)
  `IDSCP_ASSERT_KNOWN_IF(tcm_req_known_a, tcm_req_o, tcm_req_valid_o)
  `IDSCP_ASSERT_KNOWN(reg_req_valid_known_a, reg_req_valid_o)
  `IDSCP_ASSERT_KNOWN_IF(reg_req_known_a, {reg_req_o.addr, reg_req_o.we, reg_req_o.be},
                         reg_req_valid_o)
  `IDSCP_ASSERT_KNOWN(axi_ready_known_a, {axi_rsp_o.aw_ready, axi_rsp_o.w_ready, axi_rsp_o.ar_ready
                      })
  `IDSCP_ASSERT_KNOWN(axi_valid_known_a, {axi_rsp_o.b_valid, axi_rsp_o.r_valid})
  `IDSCP_ASSERT_KNOWN(err_valid_known_a, {rd_err_o.valid, wr_err_o.valid})
  `IDSCP_ASSERT_KNOWN(tgt_rst_known_a, tgt_rst_i)

endmodule
