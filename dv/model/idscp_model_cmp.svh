// Idaho-SCP reference model: one compute hart (RV32IMAC, machine and user modes, mhartid
// 1 + hart, local interrupt 17 = context hand-over).
//
// Access rules (the TCM firewall and the load-store unit): instructions are fetched from the
// ITCM and the memory window; loads reach the ITCM, the DTCM outside the control core's
// private window and the memory window; stores the DTCM outside the private window and the
// memory window (an ITCM write or any access to the private window faults); AMOs, LR and SC
// the DTCM outside the private window and the memory window. The peripheral region and the
// device window are uncached device accesses whose load data comes from the DUT. An AXI4
// error on a memory-window store is imprecise (the store buffer), so the store retires.
// Zilsd LD and SD are implemented (8-byte accesses); the 32-bit register bus of the peripheral
// region refuses an 8-byte access with an access fault (load-store unit specification,
// "Requests of 8 bytes").
class idscp_model_cmp extends idscp_model_hart;

  localparam logic [31:0] MisaCmp = 32'h4010_1105;  // MXL 32, I, M, A, C, U

  int unsigned hart;

  function new(int unsigned hart_i, idscp_model_mem mem_i);
    super.new("cmp", 1 + hart_i, mem_i);
    hart               = hart_i;
    rve                = 1'b0;
    has_a              = 1'b1;
    has_zilsd          = 1'b1;
    has_user           = 1'b1;
    misa_value         = MisaCmp;
    local_irq          = 32'(idscp_pkg::IrqCauseHandover);
    csr_read_at_commit = 1'b1;
    cnt_write_freezes  = 1'b1;
  endfunction

  // The compute harts implement the CSRs of the compute pipeline's specification, which has
  // neither mcountinhibit nor mstatush.
  virtual function bit csr_exists(logic [11:0] csr);
    if ((csr == CsrMcountinh) || (csr == CsrMstatush)) return 1'b0;
    return super.csr_exists(csr);
  endfunction

  virtual function chk_e access_check(logic [31:0] addr, int unsigned nbytes, acc_kind_e kind);
    idscp_pkg::idscp_region_e r;
    r = mem.region(addr);
    if (mem.region(addr + nbytes - 1) != r) return ChkFault;
    if (mem.in_private(addr) || mem.in_private(addr + nbytes - 1)) return ChkFault;
    if ((nbytes == 8) && (r == idscp_pkg::RegionPeriph)) return ChkFault;
    unique case (kind)
      AccFetch: begin
        return ((r == idscp_pkg::RegionItcm) || (r == idscp_pkg::RegionMem)) ? ChkOk : ChkFault;
      end
      AccLoad: begin
        unique case (r)
          idscp_pkg::RegionItcm, idscp_pkg::RegionDtcm, idscp_pkg::RegionMem: return ChkOk;
          idscp_pkg::RegionPeriph, idscp_pkg::RegionDev: return ChkDevice;
          default: return ChkFault;
        endcase
      end
      AccStore: begin
        unique case (r)
          idscp_pkg::RegionDtcm, idscp_pkg::RegionMem: return ChkOk;
          idscp_pkg::RegionPeriph, idscp_pkg::RegionDev: return ChkDevice;
          default: return ChkFault;
        endcase
      end
      default: begin  // AMO, LR, SC
        return ((r == idscp_pkg::RegionDtcm) || (r == idscp_pkg::RegionMem)) ? ChkOk : ChkFault;
      end
    endcase
  endfunction

endclass
