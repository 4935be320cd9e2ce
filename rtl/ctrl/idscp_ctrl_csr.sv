// Control-core CSRs, privilege, trap entry and return, interrupts and counters.
//
// Holds the machine CSRs of the control core (see the control-core unit page for the list),
// the current privilege level, the four PMP entries and the mtmrerr voter-disagreement
// counter. A CSR is read combinationally by address (MEM/WB registers the value) and written
// in the cycle the CSR instruction commits. A trap writes mepc, mcause, mtval and mstatus and
// enters machine mode; MRET restores the privilege from MPP and MIE from MPIE. The interrupt
// lines are registered once (mip); the highest-priority enabled pending interrupt is offered
// to MEM/WB with its vector. All registers are triplicated; writes take effect on the next
// edge.
// Timing: CSR read mux (about 0.6 ns); trap vector adder mtvec + 4 * cause (about 1.1 ns).
module idscp_ctrl_csr
  import idscp_pkg::*;
  import idscp_ctrl_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    // CSR access from MEM/WB
    input  logic          [      11:0]       csr_addr_i,
    output logic          [      31:0]       csr_rdata_o,
    input  logic                             csr_we_i,
    input  logic          [      31:0]       csr_wdata_i,
    // Trap entry and return, retirement
    input  logic                             trap_i,
    input  logic          [      31:0]       trap_cause_i,
    input  logic          [      31:1]       trap_epc_i,
    input  logic          [      31:0]       trap_tval_i,
    input  logic                             mret_i,
    input  logic                             retire_i,
    // Interrupt lines and voter status
    input  idscp_irq_t                       irq_i,
    input  logic                             tmr_mismatch_i,  // a voter disagreed (registered)
    // State to the pipeline
    output ctrl_priv_e                       priv_o,
    output ctrl_pmp_cfg_t [NumPmp-1:0]       pmp_cfg_o,
    output logic          [NumPmp-1:0][31:0] pmp_addr_o,
    output logic                             irq_pending_o,
    output logic          [       4:0]       irq_cause_o,
    output logic                             wfi_wake_o,
    output logic          [      31:1]       exc_target_o,
    output logic          [      31:1]       irq_target_o,
    output logic          [      31:1]       mepc_o,
    // Voter status
    output logic                             mismatch_o
);

  `include "idscp_assert.svh"

  localparam int unsigned NumMm = 16 + NumPmp;

  logic          [ NumMm-1:0] mm;

  // ------------------------------------------------------------------------------------------
  // Registers
  // ------------------------------------------------------------------------------------------
  logic                       priv_m_q;  // 1: machine mode, 0: user mode
  logic                       priv_m_d;
  logic                       mstatus_mie_q;
  logic                       mstatus_mpie_q;
  logic                       mstatus_mpp_m_q;
  logic                       mstatus_mie_d;
  logic                       mstatus_mpie_d;
  logic                       mstatus_mpp_m_d;
  ctrl_irq_vec_t              mie_q;
  ctrl_irq_vec_t              mie_d;
  ctrl_irq_vec_t              mip_q;
  ctrl_irq_vec_t              mip_d;
  logic          [      31:2] mtvec_base_q;
  logic                       mtvec_vectored_q;
  logic          [      31:0] mscratch_q;
  logic          [      31:1] mepc_q;
  logic          [      31:1] mepc_d;
  logic          [      31:0] mcause_q;
  logic          [      31:0] mcause_d;
  logic          [      31:0] mtval_q;
  logic          [      31:0] mtval_d;
  logic                       inhibit_cy_q;
  logic                       inhibit_ir_q;
  logic          [      63:0] mcycle_q;
  logic          [      63:0] mcycle_d;
  logic          [      63:0] minstret_q;
  logic          [      63:0] minstret_d;
  ctrl_pmp_cfg_t [NumPmp-1:0] pmp_cfg_q;
  ctrl_pmp_cfg_t [NumPmp-1:0] pmp_cfg_d;
  logic          [      31:0] pmp_addr_q                                 [NumPmp];
  logic          [NumPmp-1:0] pmp_addr_en;
  logic          [      15:0] mtmrerr_q;
  logic          [      15:0] mtmrerr_d;

  // Write strobes by address
  logic                       we_mstatus;
  logic                       we_mie;
  logic                       we_mtvec;
  logic                       we_mcountinhibit;
  logic                       we_mscratch;
  logic                       we_mepc;
  logic                       we_mcause;
  logic                       we_mtval;
  logic                       we_pmpcfg;
  logic                       we_mcycle;
  logic                       we_mcycleh;
  logic                       we_minstret;
  logic                       we_minstreth;

  assign we_mstatus       = csr_we_i && (csr_addr_i == CsrMstatus);
  assign we_mie           = csr_we_i && (csr_addr_i == CsrMie);
  assign we_mtvec         = csr_we_i && (csr_addr_i == CsrMtvec) && !csr_wdata_i[1];
  assign we_mcountinhibit = csr_we_i && (csr_addr_i == CsrMcountinhibit);
  assign we_mscratch      = csr_we_i && (csr_addr_i == CsrMscratch);
  assign we_mepc          = csr_we_i && (csr_addr_i == CsrMepc);
  assign we_mcause        = csr_we_i && (csr_addr_i == CsrMcause);
  assign we_mtval         = csr_we_i && (csr_addr_i == CsrMtval);
  assign we_pmpcfg        = csr_we_i && (csr_addr_i == CsrPmpcfg0);
  assign we_mcycle        = csr_we_i && (csr_addr_i == CsrMcycle);
  assign we_mcycleh       = csr_we_i && (csr_addr_i == CsrMcycleh);
  assign we_minstret      = csr_we_i && (csr_addr_i == CsrMinstret);
  assign we_minstreth     = csr_we_i && (csr_addr_i == CsrMinstreth);

  // ------------------------------------------------------------------------------------------
  // Privilege and mstatus: trap entry, MRET, CSR write
  // ------------------------------------------------------------------------------------------
  always_comb begin : p_mstatus
    priv_m_d        = priv_m_q;
    mstatus_mie_d   = mstatus_mie_q;
    mstatus_mpie_d  = mstatus_mpie_q;
    mstatus_mpp_m_d = mstatus_mpp_m_q;
    if (trap_i) begin
      priv_m_d        = 1'b1;
      mstatus_mpie_d  = mstatus_mie_q;
      mstatus_mie_d   = 1'b0;
      mstatus_mpp_m_d = priv_m_q;
    end else if (mret_i) begin
      priv_m_d        = mstatus_mpp_m_q;
      mstatus_mie_d   = mstatus_mpie_q;
      mstatus_mpie_d  = 1'b1;
      mstatus_mpp_m_d = 1'b0;
    end else if (we_mstatus) begin
      mstatus_mie_d  = csr_wdata_i[3];
      mstatus_mpie_d = csr_wdata_i[7];
      // MPP is WARL: only machine (11) and user (00) are legal; others leave it unchanged.
      if (csr_wdata_i[12:11] == PrivMachine) begin
        mstatus_mpp_m_d = 1'b1;
      end else if (csr_wdata_i[12:11] == PrivUser) begin
        mstatus_mpp_m_d = 1'b0;
      end
    end
  end

  idscp_tmr_reg #(
      .Width(4),
      .ResetVal(4'b1000)
  ) u_mstatus_q (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       ({priv_m_d, mstatus_mie_d, mstatus_mpie_d, mstatus_mpp_m_d}),
      .q_o       ({priv_m_q, mstatus_mie_q, mstatus_mpie_q, mstatus_mpp_m_q}),
      .mismatch_o(mm[0])
  );

  // ------------------------------------------------------------------------------------------
  // Interrupts
  // ------------------------------------------------------------------------------------------
  always_comb begin : p_irq_regs
    mip_d.ferr = irq_i.ferr;
    mip_d.mei  = irq_i.meip;
    mip_d.msi  = irq_i.msip;
    mip_d.mti  = irq_i.mtip;
    mie_d.ferr = csr_wdata_i[MipFerrBit];
    mie_d.mei  = csr_wdata_i[MipMeiBit];
    mie_d.msi  = csr_wdata_i[MipMsiBit];
    mie_d.mti  = csr_wdata_i[MipMtiBit];
  end

  idscp_tmr_reg #(
      .Width($bits(ctrl_irq_vec_t))
  ) u_mip_q (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (mip_d),
      .q_o       (mip_q),
      .mismatch_o(mm[1])
  );

  idscp_tmr_reg #(
      .Width($bits(ctrl_irq_vec_t))
  ) u_mie_q (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (we_mie),
      .d_i       (mie_d),
      .q_o       (mie_q),
      .mismatch_o(mm[2])
  );

  // Priority: firmware-first error, external, software, timer.
  always_comb begin : p_irq_select
    ctrl_irq_vec_t active;
    active        = mip_q & mie_q;
    wfi_wake_o    = |active;
    irq_pending_o = wfi_wake_o && (mstatus_mie_q || !priv_m_q);
    if (active.ferr) begin
      irq_cause_o = IrqFerr;
    end else if (active.mei) begin
      irq_cause_o = IrqMei;
    end else if (active.msi) begin
      irq_cause_o = IrqMsi;
    end else begin
      irq_cause_o = IrqMti;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Trap CSRs
  // ------------------------------------------------------------------------------------------
  idscp_tmr_reg #(
      .Width(30 + 1)
  ) u_mtvec_q (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (we_mtvec),
      .d_i       ({csr_wdata_i[31:2], csr_wdata_i[0]}),
      .q_o       ({mtvec_base_q, mtvec_vectored_q}),
      .mismatch_o(mm[3])
  );

  idscp_tmr_reg #(
      .Width(32)
  ) u_mscratch_q (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (we_mscratch),
      .d_i       (csr_wdata_i),
      .q_o       (mscratch_q),
      .mismatch_o(mm[4])
  );

  always_comb begin : p_trap_csrs
    mepc_d   = trap_i ? trap_epc_i : csr_wdata_i[31:1];
    mcause_d = trap_i ? trap_cause_i : csr_wdata_i;
    mtval_d  = trap_i ? trap_tval_i : csr_wdata_i;
  end

  idscp_tmr_reg #(
      .Width(31)
  ) u_mepc_q (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (trap_i || we_mepc),
      .d_i       (mepc_d),
      .q_o       (mepc_q),
      .mismatch_o(mm[5])
  );

  idscp_tmr_reg #(
      .Width(32)
  ) u_mcause_q (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (trap_i || we_mcause),
      .d_i       (mcause_d),
      .q_o       (mcause_q),
      .mismatch_o(mm[6])
  );

  idscp_tmr_reg #(
      .Width(32)
  ) u_mtval_q (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (trap_i || we_mtval),
      .d_i       (mtval_d),
      .q_o       (mtval_q),
      .mismatch_o(mm[7])
  );

  assign exc_target_o = {mtvec_base_q, 1'b0};
  assign irq_target_o = mtvec_vectored_q ? {mtvec_base_q + {25'b0, irq_cause_o}, 1'b0} :
                                           {mtvec_base_q, 1'b0};
  assign mepc_o = mepc_q;

  // ------------------------------------------------------------------------------------------
  // Counters
  // ------------------------------------------------------------------------------------------
  idscp_tmr_reg #(
      .Width(2)
  ) u_mcountinhibit_q (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (we_mcountinhibit),
      .d_i       ({csr_wdata_i[2], csr_wdata_i[0]}),
      .q_o       ({inhibit_ir_q, inhibit_cy_q}),
      .mismatch_o(mm[8])
  );

  // A CSR write to a counter half replaces that half of the value the count would have had.
  always_comb begin : p_counters
    logic [63:0] cycle_next;
    logic [63:0] instret_next;
    cycle_next   = mcycle_q + 64'(!inhibit_cy_q);
    instret_next = minstret_q + 64'(retire_i && !inhibit_ir_q);
    mcycle_d     = cycle_next;
    minstret_d   = instret_next;
    if (we_mcycle) begin
      mcycle_d[31:0] = csr_wdata_i;
    end
    if (we_mcycleh) begin
      mcycle_d[63:32] = csr_wdata_i;
    end
    if (we_minstret) begin
      minstret_d[31:0] = csr_wdata_i;
    end
    if (we_minstreth) begin
      minstret_d[63:32] = csr_wdata_i;
    end
  end

  idscp_tmr_reg #(
      .Width(64)
  ) u_mcycle_q (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (mcycle_d),
      .q_o       (mcycle_q),
      .mismatch_o(mm[9])
  );

  idscp_tmr_reg #(
      .Width(64)
  ) u_minstret_q (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (minstret_d),
      .q_o       (minstret_q),
      .mismatch_o(mm[10])
  );

  // Saturating count of cycles with a voter disagreement.
  assign mtmrerr_d = (mtmrerr_q == 16'hFFFF) ? mtmrerr_q : mtmrerr_q + 16'd1;

  idscp_tmr_reg #(
      .Width(16)
  ) u_mtmrerr_q (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (tmr_mismatch_i),
      .d_i       (mtmrerr_d),
      .q_o       (mtmrerr_q),
      .mismatch_o(mm[11])
  );

  // ------------------------------------------------------------------------------------------
  // PMP registers
  // ------------------------------------------------------------------------------------------
  // A pmpcfg byte is written unless locked or reserved (W without R).
  always_comb begin : p_pmp_cfg
    for (int unsigned i = 0; i < NumPmp; i++) begin
      logic [4:0] wbyte;
      wbyte        = csr_wdata_i[8*i+:5];
      pmp_cfg_d[i] = pmp_cfg_q[i];
      if (we_pmpcfg && !pmp_cfg_q[i].lock && !(wbyte[1] && !wbyte[0])) begin
        pmp_cfg_d[i].lock = csr_wdata_i[8*i+7];
        pmp_cfg_d[i].mode = ctrl_pmp_mode_e'(wbyte[4:3]);
        pmp_cfg_d[i].x    = wbyte[2];
        pmp_cfg_d[i].w    = wbyte[1];
        pmp_cfg_d[i].r    = wbyte[0];
      end
    end
  end

  idscp_tmr_reg #(
      .Width($bits(ctrl_pmp_cfg_t) * NumPmp)
  ) u_pmpcfg_q (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (we_pmpcfg),
      .d_i       (pmp_cfg_d),
      .q_o       (pmp_cfg_q),
      .mismatch_o(mm[12])
  );

  // pmpaddr i is locked by its own entry, and by entry i + 1 when that is a locked TOR.
  for (genvar i = 0; i < NumPmp; i++) begin : gen_pmpaddr
    logic locked_above;
    if (i + 1 < NumPmp) begin : gen_above
      assign locked_above = pmp_cfg_q[i+1].lock && (pmp_cfg_q[i+1].mode == PmpTor);
    end else begin : gen_top
      assign locked_above = 1'b0;
    end
    assign pmp_addr_en[i] = csr_we_i && (csr_addr_i == (CsrPmpaddr0 + 12'(i))) &&
                            !pmp_cfg_q[i].lock && !locked_above;
    idscp_tmr_reg #(
        .Width(32)
    ) u_pmpaddr_q (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .en_i      (pmp_addr_en[i]),
        .d_i       (csr_wdata_i),
        .q_o       (pmp_addr_q[i]),
        .mismatch_o(mm[16+i])
    );
    assign pmp_addr_o[i] = pmp_addr_q[i];
  end

  assign pmp_cfg_o = pmp_cfg_q;
  assign priv_o    = priv_m_q ? PrivMachine : PrivUser;

  // ------------------------------------------------------------------------------------------
  // Read mux
  // ------------------------------------------------------------------------------------------
  function automatic logic [31:0] irq_bits(ctrl_irq_vec_t v);
    logic [31:0] bits;
    bits             = '0;
    bits[MipFerrBit] = v.ferr;
    bits[MipMeiBit]  = v.mei;
    bits[MipMsiBit]  = v.msi;
    bits[MipMtiBit]  = v.mti;
    return bits;
  endfunction

  always_comb begin : p_read
    csr_rdata_o = '0;
    unique case (csr_addr_i)
      CsrMstatus: begin
        csr_rdata_o[3]     = mstatus_mie_q;
        csr_rdata_o[7]     = mstatus_mpie_q;
        csr_rdata_o[12:11] = {2{mstatus_mpp_m_q}};
      end
      CsrMisa:          csr_rdata_o = MisaValue;
      CsrMie:           csr_rdata_o = irq_bits(mie_q);
      CsrMtvec:         csr_rdata_o = {mtvec_base_q, 1'b0, mtvec_vectored_q};
      CsrMcountinhibit: csr_rdata_o = {29'b0, inhibit_ir_q, 1'b0, inhibit_cy_q};
      CsrMscratch:      csr_rdata_o = mscratch_q;
      CsrMepc:          csr_rdata_o = {mepc_q, 1'b0};
      CsrMcause:        csr_rdata_o = mcause_q;
      CsrMtval:         csr_rdata_o = mtval_q;
      CsrMip:           csr_rdata_o = irq_bits(mip_q);
      CsrPmpcfg0: begin
        for (int unsigned i = 0; i < NumPmp; i++) begin
          csr_rdata_o[8*i+:8] = {
            pmp_cfg_q[i].lock,
            2'b00,
            pmp_cfg_q[i].mode,
            pmp_cfg_q[i].x,
            pmp_cfg_q[i].w,
            pmp_cfg_q[i].r
          };
        end
      end
      CsrPmpaddr0:      csr_rdata_o = pmp_addr_q[0];
      CsrPmpaddr1:      csr_rdata_o = pmp_addr_q[1];
      CsrPmpaddr2:      csr_rdata_o = pmp_addr_q[2];
      CsrPmpaddr3:      csr_rdata_o = pmp_addr_q[3];
      CsrMcycle:        csr_rdata_o = mcycle_q[31:0];
      CsrMcycleh:       csr_rdata_o = mcycle_q[63:32];
      CsrMinstret:      csr_rdata_o = minstret_q[31:0];
      CsrMinstreth:     csr_rdata_o = minstret_q[63:32];
      CsrMtmrerr:       csr_rdata_o = {16'b0, mtmrerr_q};
      // mstatush, mvendorid, marchid, mimpid, mhartid read zero.
      default:          csr_rdata_o = '0;
    endcase
  end

  // The hand-over interrupt belongs to compute harts; reserved pmpcfg bits are not stored.
  logic unused_inputs;
  assign unused_inputs = irq_i.handover ^ (^csr_wdata_i[6:5]) ^ (^csr_wdata_i[14:13]) ^
                         (^csr_wdata_i[22:21]) ^ (^csr_wdata_i[30:29]);

  assign mm[15:13] = '0;
  assign mismatch_o = |mm;

  `IDSCP_PARAM_CHECK(gen_pmp_count, NumPmp == 4, "idscp_ctrl_csr: pmpcfg0 holds four entries")
  `IDSCP_ASSERT(TrapNotWithCsr, trap_i |-> !(csr_we_i || mret_i || retire_i))
  `IDSCP_ASSERT_KNOWN(PrivKnown, priv_o)
  `IDSCP_ASSERT_KNOWN(IrqPendingKnown, irq_pending_o)
  `IDSCP_ASSERT_KNOWN(WakeKnown, wfi_wake_o)

endmodule
