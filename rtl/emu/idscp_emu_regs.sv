// Error management unit: register block, interrupt causes and injection registers.
//
// Register target on the peripheral crossbar (layout: the register description, "Error
// management unit"), through the shared register-target front end: always ready, the response
// one cycle after acceptance, from flops. Every register may be read by the control core, the
// AXI4 subordinate and the debug module, and written by the control core and the debug module
// only; another requester, an unmapped offset, a write to a read-only register or to the
// injection register of an array the configuration does not have gets err and has no effect.
// Banks past ErrBanks read zero and ignore writes. Writes take effect at the end of the
// accepting cycle. IRQ_STATUS and STATUS.OVERFLOW are set by the unit's strobes of the cycle
// (a set wins over a write-1 clear of the same cycle); ferr_o is registered from the next state
// of IRQ_STATUS and IRQ_ENABLE, so a cause strobed in cycle n raises ferr_o in n + 1. inj_o
// comes from the INJ_CTRL registers; inj_done_i clears ARM, and a write of the same cycle wins.
module idscp_emu_regs
  import idscp_pkg::*;
  import idscp_reg_pkg::*;
  import idscp_emu_pkg::*;
#(
    parameter int unsigned ErrBanks = 8,
    parameter int unsigned NumHarts = 4
) (
    input  logic                                       clk_i,
    // verilator lint_off SYNCASYNCNET
    input  logic                                       rst_ni,        // also sampled by asserts
    // verilator lint_on SYNCASYNCNET
    // Register target port
    input  logic                                       req_valid_i,
    output logic                                       req_ready_o,
    input  idscp_reg_req_t                             req_i,
    output logic                                       rsp_valid_o,
    output idscp_reg_rsp_t                             rsp_o,
    // Capture and counters
    input  logic           [   NumSev-1:0]             arrived_i,     // per severity
    input  logic                                       cap_lost_i,    // a hold was occupied
    input  logic                                       thr_hit_i,
    input  logic           [NumGroups-1:0][CountW-1:0] count_i,
    input  logic           [NumGroups-1:0][CountW-1:0] thresh_i,
    output logic           [NumGroups-1:0]             cnt_wr_o,
    output logic           [NumGroups-1:0]             thr_wr_o,
    output logic           [   CountW-1:0]             cnt_wdata_o,
    output logic           [   CountW-1:0]             thr_wdata_o,
    // Record banks
    input  logic                                       alloc_lost_i,
    input  logic           [ ErrBanks-1:0]             rec_valid_i,
    input  emu_rec_t       [ ErrBanks-1:0]             rec_i,
    input  logic           [ ErrBanks-1:0][CountW-1:0] rec_ovf_i,
    input  logic                                       uncorr_i,
    input  logic                                       fatal_i,
    output logic           [ ErrBanks-1:0]             clear_o,
    // Interrupt and injection
    output logic                                       ferr_o,
    output idscp_err_inj_t [   NumInj-1:0]             inj_o,
    input  logic           [   NumInj-1:0]             inj_done_i
);

  `include "idscp_assert.svh"

  localparam int unsigned OffsetW = 12;

  `IDSCP_PARAM_CHECK(gen_banks_check, (ErrBanks >= 1) && (ErrBanks <= MaxBanks),
                     "idscp_emu_regs: ErrBanks must be 1 to 8")
  `IDSCP_PARAM_CHECK(gen_harts_check, (NumHarts >= 1) && (NumHarts <= MaxHarts),
                     "idscp_emu_regs: NumHarts must be 1 to 4")
  // The decode assumes the layout and field positions of the register description.
  localparam bit LayoutOk = (EmuCntBase == 16'h0040) && (EmuCntStride == 16'h0008)
      && (EmuCntCount == NumGroups) && (EmuRecBase == 16'h0100) && (EmuRecStride == 16'h0020)
      && (EmuRecCount == MaxBanks) && (EmuInjBase == 16'h0200) && (EmuInjStride == 16'h0004)
      && (EmuInjCount == NumInj) && (NumInj <= 16);
  localparam bit FieldsOk = (EmuCorrCountCountLsb == 0) && (EmuCorrCountCountWidth == CountW)
      && (EmuCorrThreshThreshLsb == 0) && (EmuCorrThreshThreshWidth == CountW)
      && (EmuRecOverflowCountWidth == CountW) && (EmuStatusValidWidth == MaxBanks)
      && (EmuIrqEnableWrMask == EmuIrqStatusWrMask)
      && (EmuIrqEnableCorrThrLsb == EmuIrqStatusCorrThrLsb)
      && (EmuIrqEnableUncorrLsb == EmuIrqStatusUncorrLsb)
      && (EmuIrqEnableFatalLsb == EmuIrqStatusFatalLsb)
      && (EmuIrqEnableOverflowLsb == EmuIrqStatusOverflowLsb)
      && (EmuIrqEnableCorrLsb == EmuIrqStatusCorrLsb);

  `IDSCP_PARAM_CHECK(gen_layout_check, LayoutOk,
                     "idscp_emu_regs: the decode assumes the register description's layout")
  `IDSCP_PARAM_CHECK(gen_field_check, FieldsOk,
                     "idscp_emu_regs: the field layout does not match the unit")

  // Injection registers that exist: all but the register files of harts past NumHarts.
  function automatic logic [NumInj-1:0] inj_present();
    logic [NumInj-1:0] present;
    present = '1;
    for (int unsigned h = NumHarts; h < MaxHarts; h++) begin
      present[InjRegfile0+h] = 1'b0;
    end
    return present;
  endfunction

  localparam logic [NumInj-1:0] InjPresent = inj_present();

  // ------------------------------------------------------------------------------------------
  // Front end and decode
  // ------------------------------------------------------------------------------------------
  logic                     acc_valid;
  logic                     acc_we;
  logic       [OffsetW-1:0] acc_offset;
  logic       [       31:0] acc_wdata;
  logic       [       31:0] acc_be_bits;
  idscp_src_t               acc_src;
  logic                     acc_err;
  logic       [       31:0] acc_rdata;

  idscp_reg_target #(
      .OffsetW(OffsetW)
  ) u_target (
      .clk_i,
      .rst_ni,
      .req_valid_i,
      .req_ready_o,
      .req_i,
      .rsp_valid_o,
      .rsp_o,
      .acc_valid_o  (acc_valid),
      .acc_we_o     (acc_we),
      .acc_offset_o (acc_offset),
      .acc_wdata_o  (acc_wdata),
      .acc_be_bits_o(acc_be_bits),
      .acc_src_o    (acc_src),
      .acc_err_i    (acc_err),
      .acc_rdata_i  (acc_rdata)
  );

  typedef enum logic [3:0] {
    RegStatus,
    RegIrqEnable,
    RegIrqStatus,
    RegCorrCount,
    RegCorrThresh,
    RegRecSource,
    RegRecAddrLo,
    RegRecAddrHi,
    RegRecSyndrome,
    RegRecHart,
    RegRecOverflow,
    RegRecClear,
    RegInjCtrl,
    RegNone
  } emu_reg_e;

  emu_reg_e        reg_sel;
  logic     [ 2:0] grp;  // counter group of a CNT access
  logic     [ 2:0] bank;  // bank of a REC access
  logic     [ 3:0] inj_idx;  // array of an INJ access
  logic     [ 7:0] rd_src_mask;
  logic     [ 7:0] wr_src_mask;
  logic     [31:0] wr_mask;
  logic            rec_absent;
  logic            inj_absent;
  logic            wr_fire;

  assign grp     = acc_offset[5:3];
  assign bank    = acc_offset[7:5];
  assign inj_idx = acc_offset[5:2];

  always_comb begin
    reg_sel = RegNone;
    if (acc_offset[11:4] == '0) begin
      unique case (acc_offset[3:0])
        EmuStatusOffs[3:0]:    reg_sel = RegStatus;
        EmuIrqEnableOffs[3:0]: reg_sel = RegIrqEnable;
        EmuIrqStatusOffs[3:0]: reg_sel = RegIrqStatus;
        default:               reg_sel = RegNone;
      endcase
    end else if (acc_offset[11:6] == EmuCntBase[11:6]) begin
      unique case (acc_offset[2:0])
        EmuCorrCountOffs[2:0]:  reg_sel = RegCorrCount;
        EmuCorrThreshOffs[2:0]: reg_sel = RegCorrThresh;
        default:                reg_sel = RegNone;
      endcase
    end else if (acc_offset[11:8] == EmuRecBase[11:8]) begin
      unique case (acc_offset[4:0])
        EmuRecSourceOffs[4:0]:   reg_sel = RegRecSource;
        EmuRecAddrLoOffs[4:0]:   reg_sel = RegRecAddrLo;
        EmuRecAddrHiOffs[4:0]:   reg_sel = RegRecAddrHi;
        EmuRecSyndromeOffs[4:0]: reg_sel = RegRecSyndrome;
        EmuRecHartOffs[4:0]:     reg_sel = RegRecHart;
        EmuRecOverflowOffs[4:0]: reg_sel = RegRecOverflow;
        EmuRecClearOffs[4:0]:    reg_sel = RegRecClear;
        default:                 reg_sel = RegNone;
      endcase
    end else if ((acc_offset[11:6] == EmuInjBase[11:6]) && (acc_offset[1:0] == '0)
                 && (32'(inj_idx) < NumInj)) begin
      reg_sel = RegInjCtrl;
    end
  end

  // Per-register access rights and writable bits, from the register description.
  always_comb begin
    unique case (reg_sel)
      RegStatus: begin
        rd_src_mask = EmuStatusRdSrcMask;
        wr_src_mask = EmuStatusWrSrcMask;
        wr_mask     = EmuStatusWrMask;
      end
      RegIrqEnable: begin
        rd_src_mask = EmuIrqEnableRdSrcMask;
        wr_src_mask = EmuIrqEnableWrSrcMask;
        wr_mask     = EmuIrqEnableWrMask;
      end
      RegIrqStatus: begin
        rd_src_mask = EmuIrqStatusRdSrcMask;
        wr_src_mask = EmuIrqStatusWrSrcMask;
        wr_mask     = EmuIrqStatusWrMask;
      end
      RegCorrCount: begin
        rd_src_mask = EmuCorrCountRdSrcMask;
        wr_src_mask = EmuCorrCountWrSrcMask;
        wr_mask     = EmuCorrCountWrMask;
      end
      RegCorrThresh: begin
        rd_src_mask = EmuCorrThreshRdSrcMask;
        wr_src_mask = EmuCorrThreshWrSrcMask;
        wr_mask     = EmuCorrThreshWrMask;
      end
      RegRecSource: begin
        rd_src_mask = EmuRecSourceRdSrcMask;
        wr_src_mask = EmuRecSourceWrSrcMask;
        wr_mask     = EmuRecSourceWrMask;
      end
      RegRecAddrLo: begin
        rd_src_mask = EmuRecAddrLoRdSrcMask;
        wr_src_mask = EmuRecAddrLoWrSrcMask;
        wr_mask     = EmuRecAddrLoWrMask;
      end
      RegRecAddrHi: begin
        rd_src_mask = EmuRecAddrHiRdSrcMask;
        wr_src_mask = EmuRecAddrHiWrSrcMask;
        wr_mask     = EmuRecAddrHiWrMask;
      end
      RegRecSyndrome: begin
        rd_src_mask = EmuRecSyndromeRdSrcMask;
        wr_src_mask = EmuRecSyndromeWrSrcMask;
        wr_mask     = EmuRecSyndromeWrMask;
      end
      RegRecHart: begin
        rd_src_mask = EmuRecHartRdSrcMask;
        wr_src_mask = EmuRecHartWrSrcMask;
        wr_mask     = EmuRecHartWrMask;
      end
      RegRecOverflow: begin
        rd_src_mask = EmuRecOverflowRdSrcMask;
        wr_src_mask = EmuRecOverflowWrSrcMask;
        wr_mask     = EmuRecOverflowWrMask;
      end
      RegRecClear: begin
        // Write-1 command: the offset is mapped for reads too (they return zero).
        rd_src_mask = EmuRecClearRdSrcMask;
        wr_src_mask = EmuRecClearWrSrcMask;
        wr_mask     = EmuRecClearWrMask;
      end
      RegInjCtrl: begin
        rd_src_mask = EmuInjCtrlRdSrcMask;
        wr_src_mask = EmuInjCtrlWrSrcMask;
        wr_mask     = EmuInjCtrlWrMask;
      end
      default: begin
        rd_src_mask = '0;
        wr_src_mask = '0;
        wr_mask     = '0;
      end
    endcase
  end

  // A bank past ErrBanks ignores every write without err, even to its read-only registers; an
  // absent injection register answers a write with err.
  assign rec_absent = (reg_sel inside {RegRecSource, RegRecAddrLo, RegRecAddrHi, RegRecSyndrome,
                                       RegRecHart, RegRecOverflow, RegRecClear})
                      && (32'(bank) >= ErrBanks);
  assign inj_absent = (reg_sel == RegInjCtrl) && !InjPresent[inj_idx];
  assign acc_err = (reg_sel == RegNone)
                   || (acc_we ? (!wr_src_mask[acc_src.kind] || ((wr_mask == '0) && !rec_absent)
                                 || inj_absent)
                              : !rd_src_mask[acc_src.kind]);
  assign wr_fire = acc_valid && acc_we && !acc_err;

  // ------------------------------------------------------------------------------------------
  // Counter, threshold and bank-clear strobes
  // ------------------------------------------------------------------------------------------
  logic [31:0] count_word;
  logic [31:0] thresh_word;
  logic [31:0] cnt_new;
  logic [31:0] thr_new;

  assign count_word  = 32'(count_i[grp]);
  assign thresh_word = 32'(thresh_i[grp]);
  assign cnt_new     = reg_write_masked(count_word, acc_wdata, acc_be_bits, EmuCorrCountWrMask);
  assign thr_new     = reg_write_masked(thresh_word, acc_wdata, acc_be_bits, EmuCorrThreshWrMask);
  assign cnt_wdata_o = cnt_new[CountW-1:0];
  assign thr_wdata_o = thr_new[CountW-1:0];

  for (genvar g = 0; g < NumGroups; g++) begin : gen_cnt_wr
    assign cnt_wr_o[g] = wr_fire && (reg_sel == RegCorrCount) && (grp == 3'(g));
    assign thr_wr_o[g] = wr_fire && (reg_sel == RegCorrThresh) && (grp == 3'(g));
  end

  logic clear_bit;

  assign clear_bit = acc_wdata[EmuRecClearClearLsb] && acc_be_bits[EmuRecClearClearLsb];

  for (genvar b = 0; b < ErrBanks; b++) begin : gen_clear
    assign clear_o[b] = wr_fire && (reg_sel == RegRecClear) && (bank == 3'(b)) && clear_bit;
  end

  // ------------------------------------------------------------------------------------------
  // STATUS.OVERFLOW, IRQ_ENABLE, IRQ_STATUS and ferr
  // ------------------------------------------------------------------------------------------
  logic        ovf_set;
  logic        ovf_q;
  logic        ovf_d;
  logic [31:0] irq_enable_q;
  logic [31:0] irq_enable_d;
  logic [31:0] irq_status_q;
  logic [31:0] irq_status_d;
  logic [31:0] irq_set;
  logic [31:0] irq_clr;
  logic        ferr_q;

  assign ovf_set = cap_lost_i || alloc_lost_i;

  always_comb begin
    ovf_d = ovf_q;
    if (wr_fire && (reg_sel == RegStatus) && acc_wdata[EmuStatusOverflowLsb]
        && acc_be_bits[EmuStatusOverflowLsb]) begin
      ovf_d = 1'b0;
    end
    if (ovf_set) begin
      ovf_d = 1'b1;
    end
  end

  always_comb begin
    irq_set = '0;
    irq_set[EmuIrqStatusCorrThrLsb] = thr_hit_i;
    irq_set[EmuIrqStatusUncorrLsb] = arrived_i[SevUncorrectable];
    irq_set[EmuIrqStatusFatalLsb] = arrived_i[SevFatal];
    irq_set[EmuIrqStatusOverflowLsb] = ovf_set;
    irq_set[EmuIrqStatusCorrLsb] = arrived_i[SevCorrectable];
  end

  assign irq_clr = (wr_fire && (reg_sel == RegIrqStatus)) ?
      (acc_wdata & acc_be_bits & EmuIrqStatusWrMask) : '0;
  assign irq_status_d = ((irq_status_q & ~irq_clr) | irq_set) & EmuIrqStatusWrMask;
  assign irq_enable_d = (wr_fire && (reg_sel == RegIrqEnable)) ? reg_write_masked(
      irq_enable_q, acc_wdata, acc_be_bits, EmuIrqEnableWrMask
  ) : irq_enable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ovf_q        <= 1'b0;
      irq_enable_q <= EmuIrqEnableReset;
      irq_status_q <= EmuIrqStatusReset;
      ferr_q       <= 1'b0;
    end else begin
      ovf_q        <= ovf_d;
      irq_enable_q <= irq_enable_d;
      irq_status_q <= irq_status_d;
      ferr_q       <= |(irq_status_d & irq_enable_d);
    end
  end

  assign ferr_o = ferr_q;

  // ------------------------------------------------------------------------------------------
  // Injection registers
  // ------------------------------------------------------------------------------------------
  logic [NumInj-1:0][31:0] inj_q;

  for (genvar k = 0; k < NumInj; k++) begin : gen_inj
    if (InjPresent[k]) begin : gen_present
      logic [31:0] inj_d;
      logic        inj_wr;

      assign inj_wr = wr_fire && (reg_sel == RegInjCtrl) && (inj_idx == 4'(k));

      always_comb begin
        inj_d = inj_q[k];
        if (inj_wr) begin
          inj_d = reg_write_masked(inj_q[k], acc_wdata, acc_be_bits, EmuInjCtrlWrMask);
        end else if (inj_done_i[k]) begin
          inj_d = inj_q[k] & ~EmuInjCtrlArmMask;
        end
      end

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          inj_q[k] <= EmuInjCtrlReset;
        end else begin
          inj_q[k] <= inj_d;
        end
      end

      always_comb begin
        inj_o[k].arm        = inj_q[k][EmuInjCtrlArmLsb];
        inj_o[k].double_err = inj_q[k][EmuInjCtrlDoubleLsb];
        inj_o[k].bit_a      = inj_q[k][EmuInjCtrlBitALsb+:EmuInjCtrlBitAWidth];
        inj_o[k].bit_b      = inj_q[k][EmuInjCtrlBitBLsb+:EmuInjCtrlBitBWidth];
      end
    end else begin : gen_absent
      assign inj_q[k] = '0;
      assign inj_o[k] = ErrInjNone;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Read data
  // ------------------------------------------------------------------------------------------
  logic [31:0] status_word;
  logic [31:0] rec_word;
  logic [31:0] inj_word;

  always_comb begin
    status_word = '0;
    status_word[EmuStatusValidLsb+:MaxBanks] = MaxBanks'(rec_valid_i);
    status_word[EmuStatusOverflowLsb] = ovf_q;
    status_word[EmuStatusUncorrLsb] = uncorr_i;
    status_word[EmuStatusFatalLsb] = fatal_i;
  end

  // Record registers of the addressed bank; a free bank reads zero.
  always_comb begin
    rec_word = '0;
    for (int unsigned b = 0; b < ErrBanks; b++) begin
      if ((bank == 3'(b)) && rec_valid_i[b]) begin
        unique case (reg_sel)
          RegRecSource: begin
            rec_word[EmuRecSourceSrcLsb+:EmuRecSourceSrcWidth] = rec_i[b].src;
            rec_word[EmuRecSourceSevLsb+:EmuRecSourceSevWidth] = rec_i[b].sev;
            rec_word[EmuRecSourceValidLsb] = 1'b1;
          end
          RegRecAddrLo:   rec_word = rec_i[b].addr[31:0];
          RegRecAddrHi:   rec_word = 32'(rec_i[b].addr[PhysAddrW-1:32]);
          RegRecSyndrome: rec_word = 32'(rec_i[b].syndrome);
          RegRecHart: begin
            rec_word[EmuRecHartKindLsb+:EmuRecHartKindWidth] = rec_i[b].requester.kind;
            rec_word[EmuRecHartHartLsb+:EmuRecHartHartWidth] = rec_i[b].requester.hart;
          end
          RegRecOverflow: rec_word = 32'(rec_ovf_i[b]);
          default:        rec_word = '0;
        endcase
      end
    end
  end

  always_comb begin
    inj_word = '0;
    for (int unsigned k = 0; k < NumInj; k++) begin
      if (inj_idx == 4'(k)) begin
        inj_word = inj_q[k] & EmuInjCtrlRdMask;
      end
    end
  end

  always_comb begin
    unique case (reg_sel)
      RegStatus:     acc_rdata = status_word & EmuStatusRdMask;
      RegIrqEnable:  acc_rdata = irq_enable_q & EmuIrqEnableRdMask;
      RegIrqStatus:  acc_rdata = irq_status_q & EmuIrqStatusRdMask;
      RegCorrCount:  acc_rdata = count_word & EmuCorrCountRdMask;
      RegCorrThresh: acc_rdata = thresh_word & EmuCorrThreshRdMask;
      RegInjCtrl:    acc_rdata = inj_word;
      default:       acc_rdata = rec_word;
    endcase
  end

  // The requester's hart index plays no part in the rights of this block; counter and
  // threshold words have no bits above the field.
  logic unused_bits;
  assign unused_bits = ^{acc_src.hart, cnt_new[31:CountW], thr_new[31:CountW]};

  `IDSCP_ASSERT(FerrOnlyEnabled, ferr_o == (|(irq_status_q & irq_enable_q)))
  `IDSCP_ASSERT(FerrAfterUncorr,
                arrived_i[SevUncorrectable] && irq_enable_d[EmuIrqEnableUncorrLsb] |=> ferr_o)
  `IDSCP_ASSERT(FerrAfterFatal,
                arrived_i[SevFatal] && irq_enable_d[EmuIrqEnableFatalLsb] |=> ferr_o)
  `IDSCP_ASSERT(NoWriteEffectOnErr,
                acc_valid && acc_err |-> (cnt_wr_o == '0) && (thr_wr_o == '0) && (clear_o == '0))
  `IDSCP_ASSERT(ClearOneHot, $onehot0(clear_o))
  `IDSCP_ASSERT_KNOWN(FerrKnown, ferr_o)
  `IDSCP_ASSERT_KNOWN(InjKnown, inj_o)
  `IDSCP_ASSERT_KNOWN(InjDoneKnown, inj_done_i)
  `IDSCP_ASSERT_KNOWN(StrobesKnown, {cnt_wr_o, thr_wr_o, clear_o})

endmodule
