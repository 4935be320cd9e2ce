// Idaho-SCP reference model: the control core (RV32EMC, machine and user modes, 4 PMP
// regions, mhartid 0, local interrupt 16 = firmware-first error).
//
// Access rules: instructions are fetched from the ITCM only; data accesses reach the ITCM,
// the DTCM (including the private window), the peripheral region through the private
// register port and both AXI4 windows, uncached. Loads from the peripheral region and the
// device window come from the DUT. The PMP applies to fetches (X), loads (R) and stores (W);
// an access that crosses a region boundary faults. The custom CSR mtmrerr (0x7C0, the voter
// disagreement count) is read from the DUT (a write is not modelled); mtmrthr (0x7C1) and
// mtimeout (0x7C2, reset 1024) are 16-bit read/write registers. An access time-out is an
// access fault of a device access, taken from the DUT like a bus error. An AXI4 error on a
// store is a precise store access fault (stores wait for B). Triggers: set_trigger() gives
// the configuration of trigger t (TRIG_CTRL layout: exec 0, load 1, store 2, action 4); only
// the breakpoint-exception action is visible to the model (an enter-debug halt leaves no
// retirement record).
//
// mstatus has TW (bit 21: WFI in user mode is illegal while set, and waits otherwise) and MPRV
// (bit 17: machine-mode loads and stores are checked by the PMP with the privilege in MPP;
// MRET to user mode clears it); all implemented mstatus fields reset to 0. Read as zero with
// writes ignored: mcounteren (so user mode has no counters), mstatush, mhpmevent3-31,
// mhpmcounter3-31(h), pmpcfg1-3 and pmpaddr4-15 (PMP entries 4-15). mconfigptr reads 0 and,
// being read-only, traps on a write. cycle, time and instret do not exist (illegal in both
// modes).
class idscp_model_ctrl extends idscp_model_hart;

  localparam logic [11:0] CsrMtmrerr = 12'h7C0;
  localparam logic [11:0] CsrMtmrthr = 12'h7C1;
  localparam logic [11:0] CsrMtimeout = 12'h7C2;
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
  logic [15:0] mtmrthr;
  logic [15:0] mtimeout;
  logic [31:0] trig_addr[4];
  logic [4:0] trig_ctrl[4];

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
    mtmrthr  = 16'h0;
    mtimeout = 16'd1024;
    foreach (trig_addr[t]) begin
      trig_addr[t] = 32'h0;
      trig_ctrl[t] = 5'h0;
    end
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

  function void set_trigger(int unsigned t, logic [31:0] addr, logic [31:0] ctrl);
    trig_addr[t] = addr;
    trig_ctrl[t] = ctrl[4:0];
  endfunction

  // Breakpoint-exception triggers (action bit 4 set).
  virtual function bit trig_exec_hit(logic [31:0] addr);
    foreach (trig_addr[t]) begin
      if (trig_ctrl[t][0] && trig_ctrl[t][4] && (trig_addr[t] == addr)) return 1'b1;
    end
    return 1'b0;
  endfunction

  virtual function bit trig_data_hit(logic [31:0] addr, int unsigned nbytes, acc_kind_e kind);
    bit as_load;
    bit as_store;
    as_load  = (kind == AccLoad) || (kind == AccLr) || (kind == AccAmo) || (kind == AccSc);
    as_store = (kind == AccStore) || (kind == AccAmo) || (kind == AccSc);
    foreach (trig_addr[t]) begin
      if (trig_ctrl[t][4] && ((trig_ctrl[t][1] && as_load) || (trig_ctrl[t][2] && as_store)) &&
          (trig_addr[t][31:2] == addr[31:2]) && (trig_addr[t] >= addr) &&
          (trig_addr[t] < addr + nbytes)) begin
        return 1'b1;
      end
    end
    return 1'b0;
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
    if (pmp.is_pmp_csr(
            csr
        ) || (csr == CsrMtmrerr) || (csr == CsrMtmrthr) || (csr == CsrMtimeout) || csr_zero(
            csr
        )) begin
      return 1'b1;
    end
    return super.csr_exists(csr);
  endfunction

  virtual function logic [31:0] csr_read(logic [11:0] csr, idscp_pkg::idscp_trace_t dut,
                                         logic [4:0] rd);
    if (pmp.is_pmp_csr(csr)) return pmp.read_csr(csr);
    if (csr_zero(csr)) return 32'h0;
    if (csr == CsrMtmrerr) return dut_value(dut, rd, "mtmrerr");
    if (csr == CsrMtmrthr) return {16'h0, mtmrthr};
    if (csr == CsrMtimeout) return {16'h0, mtimeout};
    return super.csr_read(csr, dut, rd);
  endfunction

  virtual function void csr_write(logic [11:0] csr, logic [31:0] value);
    if (pmp.is_pmp_csr(csr)) pmp.write_csr(csr, value);
    else if (csr == CsrMtmrthr) mtmrthr = value[15:0];
    else if (csr == CsrMtimeout) mtimeout = value[15:0];
    else if (csr == CsrMtmrerr) return;
    else if (!csr_zero(csr)) super.csr_write(csr, value);
  endfunction

endclass
