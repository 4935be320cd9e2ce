// Idaho-SCP reference model: the control core (RV32EMC, machine and user modes, 4 PMP
// regions, mhartid 0, local interrupt 16 = firmware-first error).
//
// Access rules: instructions are fetched from the ITCM only; data accesses reach the ITCM,
// the DTCM (including the private window), the peripheral region through the private
// register port and both AXI4 windows, uncached. Loads from the peripheral region and the
// device window come from the DUT. The PMP applies to fetches (X), loads (R) and stores (W);
// an access that crosses a region boundary faults. The custom read-only CSR mtmrerr (0xFC0,
// the voter disagreement count) comes from the DUT. An AXI4 error on a store is a precise store
// access fault (stores wait for B).
//
// mstatus has TW (bit 21: WFI in user mode is illegal while set, and waits otherwise) and MPRV
// (bit 17: machine-mode loads and stores are checked by the PMP with the privilege in MPP;
// MRET to user mode clears it); all implemented mstatus fields reset to 0. Read as zero with
// writes ignored: mcounteren (so user mode has no counters), mstatush, mhpmevent3-31,
// mhpmcounter3-31(h), pmpcfg1-3 and pmpaddr4-15 (PMP entries 4-15). mconfigptr reads 0 and,
// being read-only, traps on a write. cycle, time and instret do not exist (illegal in both
// modes).
class idscp_model_ctrl extends idscp_model_hart;

  localparam logic [11:0] CsrMtmrerr = 12'hFC0;
  localparam logic [11:0] CsrMcounteren = 12'h306;
  localparam logic [11:0] CsrMhpmevent3 = 12'h323;
  localparam logic [11:0] CsrMhpmevent31 = 12'h33F;
  localparam logic [11:0] CsrPmpcfg1 = 12'h3A1;
  localparam logic [11:0] CsrPmpcfg3 = 12'h3A3;
  localparam logic [11:0] CsrPmpaddr4 = 12'h3B4;
  localparam logic [11:0] CsrPmpaddr15 = 12'h3BF;
  localparam logic [11:0] CsrMhpmcounter3 = 12'hB03;
  localparam logic [11:0] CsrMhpmcounter31 = 12'hB1F;
  localparam logic [11:0] CsrMhpmcounter3h = 12'hB83;
  localparam logic [11:0] CsrMhpmcounter31h = 12'hB9F;
  localparam logic [11:0] CsrMconfigptr = 12'hF15;
  localparam logic [31:0] MisaCtrl = 32'h4010_1014;  // MXL 32, E, M, C, U

  idscp_model_pmp pmp;

  function new(idscp_model_mem mem_i);
    super.new("ctrl", 0, mem_i);
    rve            = 1'b1;
    has_a          = 1'b0;
    has_user       = 1'b1;
    misa_value     = MisaCtrl;
    local_irq      = 32'(idscp_pkg::IrqCauseFerr);
    wfi_user_ill   = 1'b0;
    has_tw_mprv    = 1'b1;
    axi_wr_precise = 1'b1;
    pmp            = new();
  endfunction

  virtual function void reset(logic [31:0] boot_pc);
    super.reset(boot_pc);
    mstatus_mpp = 2'b00;
    if (pmp != null) pmp.reset();
  endfunction

  virtual function chk_e access_check(logic [31:0] addr, int unsigned nbytes, acc_kind_e kind);
    idscp_pkg::idscp_region_e r;
    int                       pmp_kind;
    r = mem.region(addr);
    if (mem.region(addr + nbytes - 1) != r) return ChkFault;
    pmp_kind = (kind == AccFetch) ? 2 : ((kind == AccLoad) || (kind == AccLr)) ? 0 : 1;
    if (!pmp.check(addr, nbytes, pmp_kind, (kind == AccFetch) ? priv_m : data_priv_m())) begin
      return ChkFault;
    end
    if (kind == AccFetch) return (r == idscp_pkg::RegionItcm) ? ChkOk : ChkFault;
    unique case (r)
      idscp_pkg::RegionItcm, idscp_pkg::RegionDtcm, idscp_pkg::RegionMem: return ChkOk;
      idscp_pkg::RegionPeriph, idscp_pkg::RegionDev: return ChkDevice;
      default: return ChkFault;
    endcase
  endfunction

  // Implemented CSRs that read 0 and ignore writes.
  function bit csr_zero(logic [11:0] csr);
    return (csr == CsrMcounteren) || (csr == CsrMconfigptr) ||
        ((csr >= CsrMhpmevent3) && (csr <= CsrMhpmevent31)) ||
        ((csr >= CsrPmpcfg1) && (csr <= CsrPmpcfg3)) ||
        ((csr >= CsrPmpaddr4) && (csr <= CsrPmpaddr15)) ||
        ((csr >= CsrMhpmcounter3) && (csr <= CsrMhpmcounter31)) ||
        ((csr >= CsrMhpmcounter3h) && (csr <= CsrMhpmcounter31h));
  endfunction

  virtual function bit csr_exists(logic [11:0] csr);
    if (pmp.is_pmp_csr(csr) || (csr == CsrMtmrerr) || csr_zero(csr)) return 1'b1;
    return super.csr_exists(csr);
  endfunction

  virtual function logic [31:0] csr_read(logic [11:0] csr, idscp_pkg::idscp_trace_t dut,
                                         logic [4:0] rd);
    if (pmp.is_pmp_csr(csr)) return pmp.read_csr(csr);
    if (csr_zero(csr)) return 32'h0;
    if (csr == CsrMtmrerr) return dut_value(dut, rd, "mtmrerr");
    return super.csr_read(csr, dut, rd);
  endfunction

  virtual function void csr_write(logic [11:0] csr, logic [31:0] value);
    if (pmp.is_pmp_csr(csr)) pmp.write_csr(csr, value);
    else if (!csr_zero(csr)) super.csr_write(csr, value);
  endfunction

endclass
