// System control register block.
//
// Register target on the peripheral crossbar (layout: doc/registers.rst, "System control"):
// identification and configuration (read only), the AXI4 window bases, the TCM anti-starvation
// limit, the scrubber control, and the instruction and data cache invalidation commands. Only
// the control core, the AXI4 subordinate and the debug module may access it; any other
// requester kind, an unmapped offset or a write to a read-only register is answered with err
// and changes nothing. Handshake: always ready; the response comes in the cycle after
// acceptance, from registers. A write takes effect on the configuration outputs in the cycle
// after acceptance. A write of 1 to ICACHE_CTRL.INV (DCACHE_CTRL.INV) while the cache is not
// busy raises ic_inv_req_o (dc_inv_req_o) for one cycle; BUSY reads the cache's busy input ORed
// with that pulse, so a poll right after the write already sees the invalidation pending.
module idscp_sysctrl
  import idscp_pkg::*;
  import idscp_reg_pkg::*;
#(
    parameter idscp_cfg_pkg::idscp_cfg_t Cfg = idscp_cfg_pkg::ServerMain
) (
    input  logic           clk_i,
    // verilator lint_off SYNCASYNCNET
    input  logic           rst_ni,         // also sampled by assertions
    // verilator lint_on SYNCASYNCNET
    // Register target port
    input  logic           req_valid_i,
    output logic           req_ready_o,
    input  idscp_reg_req_t req_i,
    output logic           rsp_valid_o,
    output idscp_reg_rsp_t rsp_o,
    // Configuration outputs
    output idscp_win_cfg_t win_cfg_o,      // to the AXI4 manager
    output idscp_tcm_cfg_t tcm_cfg_o,      // to the TCM subsystem
    // Cache maintenance
    output logic           ic_inv_req_o,   // one-cycle request: invalidate the I-cache
    input  logic           ic_inv_busy_i,  // I-cache invalidation in progress
    output logic           dc_inv_req_o,   // one-cycle request: invalidate the D-cache
    input  logic           dc_inv_busy_i   // D-cache invalidation in progress
);

  `include "idscp_assert.svh"

  localparam logic [7:0] ConfigId = (Cfg == idscp_cfg_pkg::ServerMain) ? 8'h00 :
                                    (Cfg == idscp_cfg_pkg::BringupMin) ? 8'h01 : 8'hFF;

  // Read-only CONFIG value assembled from the configuration.
  localparam logic [31:0] ConfigValue =
    ((32'(Cfg.NumHarts) << SysctrlConfigHartsLsb) & SysctrlConfigHartsMask) |
    ((32'(Cfg.IcacheWays) << SysctrlConfigIcWaysLsb) & SysctrlConfigIcWaysMask) |
    ((32'(Cfg.DcacheWays) << SysctrlConfigDcWaysLsb) & SysctrlConfigDcWaysMask) |
    ((32'($clog2(
      Cfg.ItcmBytes
  )) << SysctrlConfigItcmLog2Lsb) & SysctrlConfigItcmLog2Mask) | ((32'($clog2(
      Cfg.DtcmBytes
  )) << SysctrlConfigDtcmLog2Lsb) & SysctrlConfigDtcmLog2Mask) |
      ((32'(ConfigId) << SysctrlConfigConfigIdLsb) & SysctrlConfigConfigIdMask);

  localparam logic [7:0] StarveReset = 8'(Cfg.StarveLimitReset);

  `IDSCP_PARAM_CHECK(gen_cfg_check, idscp_cfg_pkg::cfg_is_legal(Cfg),
                     "idscp_sysctrl: illegal configuration")
  localparam bit WinFieldsOk = (SysctrlDevWinBaseBaseWidth == PhysAddrW - 30) &&
                                (SysctrlMemWinBaseBaseWidth == PhysAddrW - 31);

  `IDSCP_PARAM_CHECK(gen_win_check, WinFieldsOk,
                     "idscp_sysctrl: window base fields do not match the SoC address width")

  typedef enum logic [3:0] {
    RegId,
    RegConfig,
    RegDevWin,
    RegMemWin,
    RegStarve,
    RegScrub,
    RegIcache,
    RegDcache,
    RegNone
  } sysctrl_reg_e;

  // ------------------------------------------------------------------------------------------
  // Access decode
  // ------------------------------------------------------------------------------------------
  logic                req_fire;
  logic         [11:0] offset;
  sysctrl_reg_e        reg_sel;
  logic                src_ok;
  logic                ro_reg;
  logic                acc_err;
  logic                wr_fire;
  logic         [31:0] be_mask;

  assign req_ready_o = 1'b1;
  assign req_fire    = req_valid_i;
  assign offset      = req_i.addr[11:0];

  always_comb begin
    unique case ({
      4'h0, offset
    })
      SysctrlIdOffs:             reg_sel = RegId;
      SysctrlConfigOffs:         reg_sel = RegConfig;
      SysctrlDevWinBaseOffs:     reg_sel = RegDevWin;
      SysctrlMemWinBaseOffs:     reg_sel = RegMemWin;
      SysctrlTcmStarveLimitOffs: reg_sel = RegStarve;
      SysctrlScrubCtrlOffs:      reg_sel = RegScrub;
      SysctrlIcacheCtrlOffs:     reg_sel = RegIcache;
      SysctrlDcacheCtrlOffs:     reg_sel = RegDcache;
      default:                   reg_sel = RegNone;
    endcase
  end

  assign src_ok  = SysctrlSrcMask[req_i.src.kind];
  assign ro_reg  = (reg_sel == RegId) || (reg_sel == RegConfig);
  assign acc_err = !src_ok || (reg_sel == RegNone) || (req_i.we && ro_reg);
  assign wr_fire = req_fire && req_i.we && !acc_err;
  assign be_mask = {{8{req_i.be[3]}}, {8{req_i.be[2]}}, {8{req_i.be[1]}}, {8{req_i.be[0]}}};

  // ------------------------------------------------------------------------------------------
  // Registers
  // ------------------------------------------------------------------------------------------
  logic [31:0] dev_win_q;
  logic [31:0] mem_win_q;
  logic [31:0] starve_q;
  logic [31:0] scrub_q;
  logic        icache_inv_q;
  logic        dcache_inv_q;
  logic        icache_busy;
  logic        dcache_busy;

  // Byte-masked write of the writable bits of one register.
  function automatic logic [31:0] write_reg(logic [31:0] cur, logic [31:0] wdata,
                                            logic [31:0] be_bits, logic [31:0] wr_mask);
    logic [31:0] sel;
    sel = be_bits & wr_mask;
    return (cur & ~sel) | (wdata & sel);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dev_win_q <= SysctrlDevWinBaseReset;
      mem_win_q <= SysctrlMemWinBaseReset;
      starve_q  <= 32'(StarveReset) << SysctrlTcmStarveLimitLimitLsb;
      scrub_q   <= SysctrlScrubCtrlReset;
    end else if (wr_fire) begin
      unique case (reg_sel)
        RegDevWin: begin
          dev_win_q <= write_reg(dev_win_q, req_i.wdata, be_mask, SysctrlDevWinBaseWrMask);
        end
        RegMemWin: begin
          mem_win_q <= write_reg(mem_win_q, req_i.wdata, be_mask, SysctrlMemWinBaseWrMask);
        end
        RegStarve: begin
          starve_q <= write_reg(starve_q, req_i.wdata, be_mask, SysctrlTcmStarveLimitWrMask);
        end
        RegScrub: begin
          scrub_q <= write_reg(scrub_q, req_i.wdata, be_mask, SysctrlScrubCtrlWrMask);
        end
        default: begin
        end
      endcase
    end
  end

  assign icache_busy = ic_inv_busy_i || icache_inv_q;
  assign dcache_busy = dc_inv_busy_i || dcache_inv_q;

  // Invalidation commands: one-cycle pulses, ignored while the cache is busy.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      icache_inv_q <= 1'b0;
      dcache_inv_q <= 1'b0;
    end else begin
      icache_inv_q <= wr_fire && (reg_sel == RegIcache) && req_i.be[0] &&
                      req_i.wdata[SysctrlIcacheCtrlInvLsb] && !icache_busy;
      dcache_inv_q <= wr_fire && (reg_sel == RegDcache) && req_i.be[0] &&
                      req_i.wdata[SysctrlDcacheCtrlInvLsb] && !dcache_busy;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Read data and response
  // ------------------------------------------------------------------------------------------
  logic [31:0] rdata;
  logic        rsp_valid_q;
  logic        rsp_err_q;
  logic [31:0] rsp_rdata_q;

  always_comb begin
    unique case (reg_sel)
      RegId:     rdata = SysctrlIdReset;
      RegConfig: rdata = ConfigValue;
      RegDevWin: rdata = dev_win_q & SysctrlDevWinBaseRdMask;
      RegMemWin: rdata = mem_win_q & SysctrlMemWinBaseRdMask;
      RegStarve: rdata = starve_q & SysctrlTcmStarveLimitRdMask;
      RegScrub:  rdata = scrub_q & SysctrlScrubCtrlRdMask;
      RegIcache: rdata = 32'(icache_busy) << SysctrlIcacheCtrlBusyLsb;
      RegDcache: rdata = 32'(dcache_busy) << SysctrlDcacheCtrlBusyLsb;
      default:   rdata = '0;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= req_fire;
    end
  end

  // Response payload: datapath registers loaded with each accepted request.
  always_ff @(posedge clk_i) begin
    if (req_fire) begin
      rsp_err_q   <= acc_err;
      rsp_rdata_q <= (acc_err || req_i.we) ? '0 : rdata;
    end
  end

  assign rsp_valid_o = rsp_valid_q;
  assign rsp_o.rdata = rsp_rdata_q;
  assign rsp_o.err = rsp_err_q;

  // ------------------------------------------------------------------------------------------
  // Configuration outputs
  // ------------------------------------------------------------------------------------------
  assign win_cfg_o.dev_base = dev_win_q[SysctrlDevWinBaseBaseLsb+:SysctrlDevWinBaseBaseWidth];
  assign win_cfg_o.mem_base = mem_win_q[SysctrlMemWinBaseBaseLsb+:SysctrlMemWinBaseBaseWidth];
  assign tcm_cfg_o.starve_limit =
    starve_q[SysctrlTcmStarveLimitLimitLsb+:SysctrlTcmStarveLimitLimitWidth];
  assign tcm_cfg_o.scrub_en = scrub_q[SysctrlScrubCtrlEnLsb];
  assign tcm_cfg_o.scrub_interval =
    scrub_q[SysctrlScrubCtrlIntervalLsb+:SysctrlScrubCtrlIntervalWidth];
  assign ic_inv_req_o = icache_inv_q;
  assign dc_inv_req_o = dcache_inv_q;

  // Address bits above the block offset are decoded by the crossbar.
  logic unused_req;
  assign unused_req = ^{req_i.addr[31:12], req_i.src.hart};

  `IDSCP_ASSERT_KNOWN(ReqValidKnown, req_valid_i)
  `IDSCP_ASSERT_KNOWN_IF(ReqKnown, req_i, req_valid_i)
  `IDSCP_ASSERT_KNOWN(RspValidKnown, rsp_valid_o)
  `IDSCP_ASSERT_KNOWN_IF(RspKnown, rsp_o, rsp_valid_o)
  `IDSCP_ASSERT_KNOWN(WinCfgKnown, win_cfg_o)
  `IDSCP_ASSERT_KNOWN(TcmCfgKnown, tcm_cfg_o)
  `IDSCP_ASSERT_KNOWN(InvKnown, {ic_inv_req_o, dc_inv_req_o})
  `IDSCP_ASSERT(RspOneCycle, req_valid_i |=> rsp_valid_o)
  `IDSCP_ASSERT(InvPulse, ic_inv_req_o |=> !ic_inv_req_o)

endmodule
