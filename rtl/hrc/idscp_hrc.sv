// Hart run controller, first part: per-hart control and status registers.
//
// Register target on the peripheral crossbar (layout: doc/registers.rst, "Hart run
// controller"): per compute hart h at 0x10 * h, HART_CTRL (reset hold, fetch enable, quiesce
// request), HART_BOOT_PC, HART_STATUS and HART_RESTART_PC (reserved for the restart sequence,
// reads as written). The hart_ctrl_o fields come straight from the registers, so a write
// accepted in cycle n reaches the hart in cycle n + 1 (fetch_en: the front end fetches in cycle
// n + 2, the one-cycle wake). HART_STATUS reads the hart's status inputs of the accepting
// cycle. Only the control core, the AXI4 subordinate and the debug module may access; another
// requester kind, an offset past the four hart slots or a write to HART_STATUS gets err.
// Slots of harts past Cfg.NumHarts read as zero and ignore writes. Handshake: always ready,
// the response comes in the cycle after acceptance, from registers. After reset every hart is
// held in reset with fetch disabled and its boot address at 0x8000_0000.
module idscp_hrc
  import idscp_pkg::*;
  import idscp_reg_pkg::*;
#(
    parameter idscp_cfg_pkg::idscp_cfg_t Cfg = idscp_cfg_pkg::ServerMain,
    // Derived, do not override
    parameter int unsigned NumHarts = Cfg.NumHarts
) (
    input  logic                              clk_i,
    // verilator lint_off SYNCASYNCNET
    input  logic                              rst_ni,        // also sampled by assertions
    // verilator lint_on SYNCASYNCNET
    // Register target port
    input  logic                              req_valid_i,
    output logic                              req_ready_o,
    input  idscp_reg_req_t                    req_i,
    output logic                              rsp_valid_o,
    output idscp_reg_rsp_t                    rsp_o,
    // Per-hart control and status
    output idscp_hart_ctrl_t   [NumHarts-1:0] hart_ctrl_o,
    input  idscp_hart_status_t [NumHarts-1:0] hart_status_i
);

  `include "idscp_assert.svh"

  localparam int unsigned SlotW = $clog2(HrcHartCount);

  `IDSCP_PARAM_CHECK(gen_cfg_check, idscp_cfg_pkg::cfg_is_legal(Cfg),
                     "idscp_hrc: illegal configuration")
  `IDSCP_PARAM_CHECK(gen_harts_check, (NumHarts == Cfg.NumHarts) && (NumHarts <= HrcHartCount),
                     "idscp_hrc: NumHarts is derived from Cfg and must not be overridden")
  `IDSCP_PARAM_CHECK(gen_layout_check,
                     (HrcHartStride == 16'h0010) && (HrcHartBase == '0) && (HrcHartCount == 4),
                     "idscp_hrc: the decode assumes four 16-byte hart slots at offset 0")

  typedef enum logic [2:0] {
    RegCtrl,
    RegBootPc,
    RegStatus,
    RegRestartPc,
    RegNone
  } hrc_reg_e;

  // ------------------------------------------------------------------------------------------
  // Access decode: offset bits 5:4 select the hart slot, bits 3:0 the register.
  // ------------------------------------------------------------------------------------------
  logic                 req_fire;
  logic     [     11:0] offset;
  logic     [SlotW-1:0] slot;
  logic                 slot_built;  // the slot belongs to a configured hart
  hrc_reg_e             reg_sel;
  logic                 src_ok;
  logic                 acc_err;
  logic                 wr_fire;
  logic     [     31:0] be_mask;

  assign req_ready_o = 1'b1;
  assign req_fire    = req_valid_i;
  assign offset      = req_i.addr[11:0];
  assign slot        = offset[5:4];
  assign slot_built  = (32'(slot) < NumHarts);

  always_comb begin
    reg_sel = RegNone;
    if (offset[11:6] == '0) begin
      unique case ({
        12'h000, offset[3:0]
      })
        HrcHartCtrlOffs:      reg_sel = RegCtrl;
        HrcHartBootPcOffs:    reg_sel = RegBootPc;
        HrcHartStatusOffs:    reg_sel = RegStatus;
        HrcHartRestartPcOffs: reg_sel = RegRestartPc;
        default:              reg_sel = RegNone;
      endcase
    end
  end

  assign src_ok  = HrcSrcMask[req_i.src.kind];
  assign acc_err = !src_ok || (reg_sel == RegNone) || (req_i.we && (reg_sel == RegStatus));
  assign wr_fire = req_fire && req_i.we && !acc_err && slot_built;
  assign be_mask = {{8{req_i.be[3]}}, {8{req_i.be[2]}}, {8{req_i.be[1]}}, {8{req_i.be[0]}}};

  // Byte-masked write of the writable bits of one register.
  function automatic logic [31:0] write_reg(logic [31:0] cur, logic [31:0] wdata,
                                            logic [31:0] be_bits, logic [31:0] wr_mask);
    logic [31:0] sel;
    sel = be_bits & wr_mask;
    return (cur & ~sel) | (wdata & sel);
  endfunction

  // ------------------------------------------------------------------------------------------
  // Per-hart registers
  // ------------------------------------------------------------------------------------------
  logic [NumHarts-1:0][31:0] ctrl_q;
  logic [NumHarts-1:0][31:0] boot_pc_q;
  logic [NumHarts-1:0][31:0] restart_pc_q;
  logic [NumHarts-1:0]       hart_sel;

  for (genvar h = 0; h < NumHarts; h++) begin : gen_hart
    assign hart_sel[h] = wr_fire && (slot == SlotW'(h));

    // Control state: reset holds the hart, fetch disabled, no quiesce request.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ctrl_q[h] <= HrcHartCtrlReset;
      end else if (hart_sel[h] && (reg_sel == RegCtrl)) begin
        ctrl_q[h] <= write_reg(ctrl_q[h], req_i.wdata, be_mask, HrcHartCtrlWrMask);
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        boot_pc_q[h]    <= HrcHartBootPcReset;
        restart_pc_q[h] <= HrcHartRestartPcReset;
      end else begin
        if (hart_sel[h] && (reg_sel == RegBootPc)) begin
          boot_pc_q[h] <= write_reg(boot_pc_q[h], req_i.wdata, be_mask, HrcHartBootPcWrMask);
        end
        if (hart_sel[h] && (reg_sel == RegRestartPc)) begin
          restart_pc_q[h] <=
              write_reg(restart_pc_q[h], req_i.wdata, be_mask, HrcHartRestartPcWrMask);
        end
      end
    end

    always_comb begin
      hart_ctrl_o[h].rst_req     = ctrl_q[h][HrcHartCtrlRstLsb];
      hart_ctrl_o[h].fetch_en    = ctrl_q[h][HrcHartCtrlFetchEnLsb];
      hart_ctrl_o[h].quiesce_req = ctrl_q[h][HrcHartCtrlQuiesceLsb];
      hart_ctrl_o[h].boot_pc     = boot_pc_q[h] & HrcHartBootPcRdMask;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Read data and response
  // ------------------------------------------------------------------------------------------
  logic [31:0] status_word;
  logic [31:0] rdata;
  logic        rsp_valid_q;
  logic        rsp_err_q;
  logic [31:0] rsp_rdata_q;

  always_comb begin
    status_word = '0;
    for (int unsigned h = 0; h < NumHarts; h++) begin
      if (slot == SlotW'(h)) begin
        status_word[HrcHartStatusRunningLsb]  = hart_status_i[h].running;
        status_word[HrcHartStatusSleepingLsb] = hart_status_i[h].sleeping;
        status_word[HrcHartStatusQuiescedLsb] = hart_status_i[h].quiesced;
        status_word[HrcHartStatusHaltedLsb]   = hart_status_i[h].halted;
      end
    end
  end

  always_comb begin
    rdata = '0;
    for (int unsigned h = 0; h < NumHarts; h++) begin
      if (slot == SlotW'(h)) begin
        unique case (reg_sel)
          RegCtrl:      rdata = ctrl_q[h] & HrcHartCtrlRdMask;
          RegBootPc:    rdata = boot_pc_q[h] & HrcHartBootPcRdMask;
          RegStatus:    rdata = status_word;
          RegRestartPc: rdata = restart_pc_q[h] & HrcHartRestartPcRdMask;
          default:      rdata = '0;
        endcase
      end
    end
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
  assign rsp_o.err   = rsp_err_q;

  // Address bits above the block offset are decoded by the crossbar.
  logic unused_req;
  assign unused_req = ^{req_i.addr[31:12], req_i.src.hart};

  `IDSCP_ASSERT_KNOWN(ReqValidKnown, req_valid_i)
  `IDSCP_ASSERT_KNOWN_IF(ReqKnown, req_i, req_valid_i)
  `IDSCP_ASSERT_KNOWN(RspValidKnown, rsp_valid_o)
  `IDSCP_ASSERT_KNOWN_IF(RspKnown, rsp_o, rsp_valid_o)
  `IDSCP_ASSERT_KNOWN(HartCtrlKnown, hart_ctrl_o)
  `IDSCP_ASSERT(RspOneCycle, req_valid_i |=> rsp_valid_o)

endmodule
