// Idaho-SCP reference model: instruction-set model of one hart.
//
// Executes one instruction per step() and returns the retirement record the hart must produce
// (idscp_pkg::idscp_trace_t): RV32I or RV32E, M, C, Zicsr and Zifencei, A when has_a is set and
// the Zilsd register-pair LD and SD when has_zilsd is set (otherwise they are illegal);
// machine mode and, when has_user is set, user mode; the machine-mode CSRs of the architecture
// specification; exceptions (misaligned, access fault, illegal, breakpoint, ECALL from M and U)
// and interrupts; mstatus.TW and mstatus.MPRV when has_tw_mprv is set (the control core). The
// memory map and the access rules of the core are in access_check(), which the control-core
// and compute-hart classes override.
//
// ECC: a poisoned TCM word faults every read until a write of the whole word; a poisoned
// memory-window word (a data-cache double-bit error) faults one read or AMO, after which the
// line is refilled clean (see idscp_model_mem).
//
// Values the model cannot know are taken from the DUT record passed to step() and the record
// is flagged (from_dut): implementation-defined identification CSRs (id_from_dut), loads from
// the peripheral region and the device window, and access faults of those accesses (a
// register block or the bus may refuse them), and loads, LR and AMOs of the memory's volatile
// ranges (idscp_model_mem::add_volatile).
//
// Counters and mip are predicted, from the testbench's own cycle count and interrupt lines:
// * the testbench sets now_cycle (its cycle count at the edge where it samples the record,
//   which is combinational from the commit stage, so the commit cycle is now_cycle - 1) before
//   each record, calls counters_from() when it releases the hart's reset, and irq_sample()
//   every cycle with the lines it drives;
// * minstret(h) is exact: instructions retired by this hart (a trap or an interrupt is not
//   retired), not counting while mcountinhibit.IR is set; a CSR write replaces the written half
//   instead of the increment, the other half takes the value the count would have had; the
//   instruction that changes IR may count or not (one of two values until the next read);
// * mcycle(h) counts every cycle from the reset release (mcountinhibit.CY stops it). The value
//   read must lie between the cycle in which the read can first happen and the commit cycle:
//   csr_read_at_commit set (compute pipeline: CSRs are read in WB, the commit cycle) or clear
//   (control core: CSRs are read in MEM/WB, a stage the instruction enters no earlier than the
//   cycle after the previous commit). One cycle of margin on each side for the edge at which
//   the core sees a reset release, a counter write or an mcountinhibit change;
// * mip: every implemented bit read as one must have been high, and every bit read as zero
//   low, on the lines in some cycle from three cycles before the previous record of the hart
//   to this record (mip registers the lines once, so it shows a line one cycle late).
//
// Triggers: trig_exec_hit() and trig_data_hit() (none in this class; the control-core class
// models its trigger registers) give a breakpoint exception (mcause 3, mtval the pc or the data
// address) before the instruction executes or before the access; trig_skip, set by the
// testbench at a debug resume, suppresses them for the next instruction.
//
// Interrupts: the testbench keeps irq_lines current and calls interrupt() when the DUT record
// is an interrupt; the model checks that the interrupt was enabled and pending, and enters
// the trap. Exception priorities follow the privileged specification: fetch access fault,
// illegal instruction, ECALL/EBREAK, then address-misaligned before access fault.
class idscp_model_hart;

  typedef enum int {
    AccFetch = 0,
    AccLoad  = 1,
    AccStore = 2,
    AccAmo   = 3,  // AMO (faults as a store)
    AccLr    = 4,  // LR (faults as a load)
    AccSc    = 5   // SC (faults as a store)
  } acc_kind_e;

  typedef enum int {
    ChkOk     = 0,
    ChkFault  = 1,
    ChkDevice = 2   // performed outside the model: the result comes from the DUT
  } chk_e;

  // Exception causes.
  localparam logic [31:0] ExcInsnFault = 32'd1;
  localparam logic [31:0] ExcIllegal = 32'd2;
  localparam logic [31:0] ExcBreakpoint = 32'd3;
  localparam logic [31:0] ExcLoadMisal = 32'd4;
  localparam logic [31:0] ExcLoadFault = 32'd5;
  localparam logic [31:0] ExcStoreMisal = 32'd6;
  localparam logic [31:0] ExcStoreFault = 32'd7;
  localparam logic [31:0] ExcEcallU = 32'd8;
  localparam logic [31:0] ExcEcallM = 32'd11;

  // CSR addresses.
  localparam logic [11:0] CsrMstatus = 12'h300;
  localparam logic [11:0] CsrMisa = 12'h301;
  localparam logic [11:0] CsrMie = 12'h304;
  localparam logic [11:0] CsrMtvec = 12'h305;
  localparam logic [11:0] CsrMstatush = 12'h310;
  localparam logic [11:0] CsrMcountinh = 12'h320;
  localparam logic [11:0] CsrMscratch = 12'h340;
  localparam logic [11:0] CsrMepc = 12'h341;
  localparam logic [11:0] CsrMcause = 12'h342;
  localparam logic [11:0] CsrMtval = 12'h343;
  localparam logic [11:0] CsrMip = 12'h344;
  localparam logic [11:0] CsrMcycle = 12'hB00;
  localparam logic [11:0] CsrMinstret = 12'hB02;
  localparam logic [11:0] CsrMcycleh = 12'hB80;
  localparam logic [11:0] CsrMinstreth = 12'hB82;
  localparam logic [11:0] CsrMvendorid = 12'hF11;
  localparam logic [11:0] CsrMarchid = 12'hF12;
  localparam logic [11:0] CsrMimpid = 12'hF13;
  localparam logic [11:0] CsrMhartid = 12'hF14;

  // Opcodes.
  localparam logic [6:0] OpLoad = 7'b0000011;
  localparam logic [6:0] OpMisc = 7'b0001111;
  localparam logic [6:0] OpImm = 7'b0010011;
  localparam logic [6:0] OpAuipc = 7'b0010111;
  localparam logic [6:0] OpStore = 7'b0100011;
  localparam logic [6:0] OpAmo = 7'b0101111;
  localparam logic [6:0] OpReg = 7'b0110011;
  localparam logic [6:0] OpLui = 7'b0110111;
  localparam logic [6:0] OpBranch = 7'b1100011;
  localparam logic [6:0] OpJalr = 7'b1100111;
  localparam logic [6:0] OpJal = 7'b1101111;
  localparam logic [6:0] OpSystem = 7'b1110011;

  // Identity and features.
  string core_name;
  int unsigned hartid;
  bit rve;
  bit has_a;
  bit has_zilsd;  // LD and SD (Zilsd): 8-byte register-pair accesses
  bit has_user;
  bit id_from_dut;  // mvendorid, marchid, mimpid: take them from the DUT
  bit wfi_user_ill;  // WFI in user mode is an illegal instruction
  bit has_tw_mprv;  // mstatus.TW (WFI in user mode illegal while set) and mstatus.MPRV
  bit axi_wr_precise;  // an AXI4 write error is a precise store access fault
  logic [31:0] misa_value;
  int unsigned local_irq;  // cause of the core's local interrupt (16 or 17)
  idscp_model_mem mem;
  idscp_model_complex owner;  // the complex this hart belongs to (may be null)

  // Architectural state.
  logic [31:0] x[32];
  logic [31:0] pc;
  bit priv_m;
  bit mstatus_mie;
  bit mstatus_mpie;
  logic [1:0] mstatus_mpp;
  bit mstatus_mprv;
  bit mstatus_tw;
  logic [31:0] mie;
  logic [31:0] mtvec;
  logic [31:0] mscratch;
  logic [31:0] mepc;
  logic [31:0] mcause;
  logic [31:0] mtval;
  logic [31:0] mcountinhibit;
  bit resv_valid;
  logic [31:0] resv_addr;

  // Interrupt lines, kept current by the testbench.
  idscp_pkg::idscp_irq_t irq_lines;

  // No trigger fires on the instruction a debug resume starts with.
  bit trig_skip;
  bit trig_skip_now;  // trig_skip as it was at the start of this step

  // Result of the last step.
  bit from_dut;
  string note;
  longint unsigned retired;

  // Counter prediction (see the header). Times are testbench cycles. While counting, mcycle
  // in cycle k is k - base with base in [cy_base_lo, cy_base_hi]; while stopped by
  // mcountinhibit.CY it lies in [cy_frz_lo, cy_frz_hi]. minstret lies in [ir_lo, ir_hi].
  longint now_cycle;
  longint prev_cycle;
  bit csr_read_at_commit;
  bit cy_counting;
  longint cy_base_lo;
  longint cy_base_hi;
  longint cy_frz_lo;
  longint cy_frz_hi;
  longint ir_lo;
  longint ir_hi;
  bit ir_written;  // this instruction wrote minstret(h): no increment
  // A write of one counter half takes precedence over that cycle's increment of the whole
  // counter (compute pipeline: the other half keeps its value, no carry); clear: the written
  // half replaces its part of the increment and the other half counts (control core).
  bit cnt_write_freezes;
  bit ir_changed;  // this instruction changed mcountinhibit.IR: it may count or not

  // Interrupt lines over the window of the next mip read.
  idscp_pkg::idscp_irq_t irq_hist[3];
  idscp_pkg::idscp_irq_t irq_win_hi;
  idscp_pkg::idscp_irq_t irq_win_lo;

  function new(string core_name_i, int unsigned hartid_i, idscp_model_mem mem_i);
    core_name          = core_name_i;
    hartid             = hartid_i;
    mem                = mem_i;
    owner              = null;
    rve                = 1'b0;
    has_a              = 1'b0;
    has_zilsd          = 1'b0;
    has_user           = 1'b1;
    id_from_dut        = 1'b0;
    wfi_user_ill       = 1'b0;
    has_tw_mprv        = 1'b0;
    axi_wr_precise     = 1'b0;
    misa_value         = 32'h4000_0000;
    local_irq          = 16;
    csr_read_at_commit = 1'b0;
    cnt_write_freezes  = 1'b0;
    reset(32'h0);
  endfunction

  virtual function void reset(logic [31:0] boot_pc);
    for (int i = 0; i < 32; i++) x[i] = 32'h0;
    pc            = boot_pc;
    priv_m        = 1'b1;
    mstatus_mie   = 1'b0;
    mstatus_mpie  = 1'b0;
    mstatus_mpp   = 2'b11;
    mstatus_mprv  = 1'b0;
    mstatus_tw    = 1'b0;
    mie           = 32'h0;
    mtvec         = 32'h0;
    mscratch      = 32'h0;
    mepc          = 32'h0;
    mcause        = 32'h0;
    mtval         = 32'h0;
    mcountinhibit = 32'h0;
    resv_valid    = 1'b0;
    resv_addr     = 32'h0;
    irq_lines     = '0;
    retired       = 0;
    trig_skip     = 1'b0;
    counters_from(0);
    foreach (irq_hist[i]) irq_hist[i] = '0;
    irq_window_restart();
  endfunction

  // The hart leaves reset: the testbench wrote the release after its edge `cycle`, so the
  // counter is 0 in cycle `cycle` and counts from the next edge. Two cycles of margin: the
  // testbench's write and the core's first counting edge may each fall one edge either way.
  function void counters_from(longint cycle);
    now_cycle   = cycle;
    prev_cycle  = cycle;
    cy_counting = 1'b1;
    cy_base_lo  = cycle - 2;
    cy_base_hi  = cycle + 2;
    cy_frz_lo   = 0;
    cy_frz_hi   = 0;
    ir_lo       = 0;
    ir_hi       = 0;
    ir_written  = 1'b0;
    ir_changed  = 1'b0;
  endfunction

  // Called by the testbench once a cycle with the lines it drives to the hart.
  function void irq_sample(idscp_pkg::idscp_irq_t lines);
    irq_hist[2] = irq_hist[1];
    irq_hist[1] = irq_hist[0];
    irq_hist[0] = lines;
    irq_win_hi  = irq_win_hi | lines;
    irq_win_lo  = irq_win_lo | ~lines;
  endfunction

  function void irq_window_restart();
    irq_win_hi = irq_hist[0] | irq_hist[1] | irq_hist[2];
    irq_win_lo = ~irq_hist[0] | ~irq_hist[1] | ~irq_hist[2];
  endfunction

  // Range of mcycle over the cycles in which this instruction can read it.
  function void cycle_range(output longint lo, output longint hi);
    longint first;
    longint last;
    last  = now_cycle - 1;
    first = csr_read_at_commit ? last : prev_cycle;
    if (cy_counting) begin
      lo = first - cy_base_hi;
      hi = last - cy_base_lo;
    end else begin
      lo = cy_frz_lo;
      hi = cy_frz_hi;
    end
    if ((lo < 0) && (hi >= 0)) lo = 0;
  endfunction

  // Value of mcycle after the edge that ends the commit cycle, as a range.
  function void cycle_after_commit(output longint lo, output longint hi);
    if (cy_counting) begin
      lo = now_cycle - 1 - cy_base_hi;
      hi = now_cycle - cy_base_lo;
    end else begin
      lo = cy_frz_lo;
      hi = cy_frz_hi;
    end
  endfunction

  // A DUT value of one half of a 64-bit counter, checked against the range [lo, hi]. Returns
  // the DUT's value when it lies in the range, the nearest bound's half otherwise.
  function logic [31:0] counter_checked(idscp_pkg::idscp_trace_t dut, logic [4:0] rd, longint lo,
                                        longint hi, bit high, string what);
    logic [31:0] v;
    logic [31:0] lo_h;
    logic [31:0] hi_h;
    lo_h = high ? lo[63:32] : lo[31:0];
    hi_h = high ? hi[63:32] : hi[31:0];
    if (!(dut.rd_we && (dut.rd == rd))) return lo_h;
    v = dut.rd_wdata;
    if (high ? ((v >= lo_h) && (v <= hi_h)) : ((longint'(32'(v - lo_h))) <= (hi - lo))) begin
      return v;
    end
    note = $sformatf("%s %08h outside %08h..%08h", what, v, lo_h, hi_h);
    return (high ? (v < lo_h) : (32'(lo_h - v) < 32'(v - hi_h))) ? lo_h : hi_h;
  endfunction

  function logic [31:0] minstret_read(idscp_pkg::idscp_trace_t dut, logic [4:0] rd, bit high);
    logic [31:0] v;
    v = counter_checked(dut, rd, ir_lo, ir_hi, high, high ? "minstreth" : "minstret");
    // A read of the low half resolves a range of two values.
    if (!high && (ir_lo != ir_hi) && (ir_lo[63:32] == ir_hi[63:32]) && dut.rd_we &&
        (dut.rd == rd) && (v == dut.rd_wdata)) begin
      ir_lo = {ir_lo[63:32], v};
      ir_hi = ir_lo;
    end
    return v;
  endfunction

  function logic [31:0] mcycle_read(idscp_pkg::idscp_trace_t dut, logic [4:0] rd, bit high);
    longint lo;
    longint hi;
    cycle_range(lo, hi);
    return counter_checked(dut, rd, lo, hi, high, high ? "mcycleh" : "mcycle");
  endfunction

  // mip as read: each implemented bit must have had its value on the lines in the window.
  function logic [31:0] mip_read(idscp_pkg::idscp_trace_t dut, logic [4:0] rd);
    logic [31:0] v;
    logic [31:0] can1;
    logic [31:0] can0;
    logic [31:0] exp;
    idscp_pkg::idscp_irq_t lines;
    lines     = irq_lines;
    irq_lines = irq_win_hi;
    can1      = mip_value();
    irq_lines = ~irq_win_lo;
    can0      = ~mip_value();
    irq_lines = lines;
    exp       = can1 & ~can0;  // bits that were only ever high
    if (!(dut.rd_we && (dut.rd == rd))) return exp;
    v = dut.rd_wdata;
    if (((v & ~can1) == 0) && ((~v & irq_mask() & ~can0) == 0)) return v;
    note = $sformatf("mip %08h, lines allowed high %08h, low %08h", v, can1, can0 & irq_mask());
    return (v & can1) | (exp & irq_mask());
  endfunction

  // A CSR write of a counter half, at the commit of this instruction.
  function void counter_write(logic [11:0] csr, logic [31:0] value);
    longint lo;
    longint hi;
    longint w;
    longint delta;
    if ((csr == CsrMinstret) || (csr == CsrMinstreth)) begin
      // The other half takes the value the count would have had (this one included), unless
      // the write freezes the whole counter for its cycle.
      if (!cnt_write_freezes && (!mcountinhibit[2] || ir_changed)) begin
        ir_hi = ir_hi + 1;
        if (!ir_changed) ir_lo = ir_lo + 1;
      end
      if (csr == CsrMinstret) begin
        w = ir_lo;
        w[31:0] = value;
        ir_lo = w;
        ir_hi = w;
      end else begin
        // The low half keeps its range; only the high half is replaced.
        w = ir_lo;
        w[63:32] = value;
        delta = w - ir_lo;
        ir_lo = ir_lo + delta;
        ir_hi = ir_hi + delta;
      end
      ir_written = 1'b1;
      return;
    end
    // A freezing write: the counter does not count in the commit cycle.
    if (cnt_write_freezes && cy_counting) begin
      cy_base_lo = cy_base_lo + 1;
      cy_base_hi = cy_base_hi + 1;
    end
    cycle_after_commit(lo, hi);
    if (csr == CsrMcycle) begin
      w = lo;
      w[31:0] = value;
      if (cy_counting) begin
        // The counter holds w in the cycle after the commit (now_cycle).
        cy_base_lo = now_cycle - w - 1;
        cy_base_hi = now_cycle - w + 1;
      end else begin
        cy_frz_lo = w;
        cy_frz_hi = w;
      end
    end else begin
      // The low half keeps counting with its range; only the high half is replaced.
      w = lo;
      w[63:32] = value;
      delta = w - lo;
      cy_base_lo = cy_base_lo - delta;
      cy_base_hi = cy_base_hi - delta;
      cy_frz_lo = cy_frz_lo + delta;
      cy_frz_hi = cy_frz_hi + delta;
    end
  endfunction

  // A CSR write of mcountinhibit (CY bit 0, IR bit 2).
  function void countinhibit_write(logic [31:0] value);
    longint lo;
    longint hi;
    if (value[0] && cy_counting) begin
      cycle_after_commit(lo, hi);
      cy_frz_lo   = lo - 1;
      cy_frz_hi   = hi;
      cy_counting = 1'b0;
    end else if (!value[0] && !cy_counting) begin
      // Frozen through the commit cycle, counting again from its end edge or the next one.
      cy_base_lo  = now_cycle - cy_frz_hi - 1;
      cy_base_hi  = now_cycle - cy_frz_lo + 1;
      cy_counting = 1'b1;
    end
    if (value[2] != mcountinhibit[2]) ir_changed = 1'b1;
  endfunction

  // End of a record of this hart: the instruction retired or not.
  function void record_done(bit did_retire);
    if (did_retire && !ir_written) begin
      if (ir_changed) ir_hi = ir_hi + 1;
      else if (!mcountinhibit[2]) begin
        ir_lo = ir_lo + 1;
        ir_hi = ir_hi + 1;
      end
    end
    ir_written = 1'b0;
    ir_changed = 1'b0;
    prev_cycle = now_cycle;
    irq_window_restart();
  endfunction

  // Writable interrupt-enable and pending bits: software, timer, external and the local one.
  function logic [31:0] irq_mask();
    return (32'h1 << 3) | (32'h1 << 7) | (32'h1 << 11) | (32'h1 << local_irq);
  endfunction

  virtual function logic [31:0] mip_value();
    logic [31:0] v;
    v = '0;
    v[3] = irq_lines.msip;
    v[7] = irq_lines.mtip;
    v[11] = irq_lines.meip;
    if (local_irq == 16) v[16] = irq_lines.ferr;
    if (local_irq == 17) v[17] = irq_lines.handover;
    return v;
  endfunction

  function logic [31:0] mstatus_value();
    logic [31:0] v;
    v        = '0;
    v[3]     = mstatus_mie;
    v[7]     = mstatus_mpie;
    v[12:11] = mstatus_mpp;
    v[17]    = has_tw_mprv && mstatus_mprv;
    v[21]    = has_tw_mprv && mstatus_tw;
    return v;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Memory access rules. The base class allows everything in the model's memory; the core
  // classes override this with their own map.
  // ------------------------------------------------------------------------------------------
  virtual function chk_e access_check(logic [31:0] addr, int unsigned nbytes, acc_kind_e kind);
    return ChkOk;
  endfunction

  // Privilege of loads and stores: with mstatus.MPRV set, machine mode accesses data with the
  // privilege in MPP (fetch always uses the current privilege).
  function bit data_priv_m();
    if (priv_m && has_tw_mprv && mstatus_mprv) return mstatus_mpp == 2'b11;
    return priv_m;
  endfunction

  function bit fetch_ok(logic [31:0] addr);
    if (access_check(addr, 2, AccFetch) != ChkOk) return 1'b0;
    if (mem.is_poisoned(addr, 2)) return 1'b0;
    return 1'b1;
  endfunction

  // ------------------------------------------------------------------------------------------
  // CSRs. csr_exists() lists the implemented CSRs; csr_read()/csr_write() implement them.
  // ------------------------------------------------------------------------------------------
  virtual function bit csr_exists(logic [11:0] csr);
    unique case (csr)
      CsrMstatus, CsrMisa, CsrMie, CsrMtvec, CsrMstatush, CsrMcountinh, CsrMscratch, CsrMepc,
      CsrMcause, CsrMtval, CsrMip, CsrMcycle, CsrMinstret, CsrMcycleh, CsrMinstreth,
      CsrMvendorid, CsrMarchid, CsrMimpid, CsrMhartid:
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  // Returns the CSR value; sets from_dut when the value is taken from the DUT record.
  virtual function logic [31:0] csr_read(logic [11:0] csr, idscp_pkg::idscp_trace_t dut,
                                         logic [4:0] rd);
    unique case (csr)
      CsrMstatus:   return mstatus_value();
      CsrMisa:      return misa_value;
      CsrMie:       return mie;
      CsrMtvec:     return mtvec;
      CsrMstatush:  return 32'h0;
      CsrMcountinh: return mcountinhibit;
      CsrMscratch:  return mscratch;
      CsrMepc:      return mepc;
      CsrMcause:    return mcause;
      CsrMtval:     return mtval;
      CsrMhartid:   return hartid;
      CsrMinstret:  return minstret_read(dut, rd, 1'b0);
      CsrMinstreth: return minstret_read(dut, rd, 1'b1);
      CsrMcycle:    return mcycle_read(dut, rd, 1'b0);
      CsrMcycleh:   return mcycle_read(dut, rd, 1'b1);
      CsrMip:       return mip_read(dut, rd);
      CsrMvendorid, CsrMarchid, CsrMimpid: begin
        if (!id_from_dut) return 32'h0;
        return dut_value(dut, rd, $sformatf("csr %03h", csr));
      end
      default:      return dut_value(dut, rd, $sformatf("csr %03h", csr));
    endcase
  endfunction

  virtual function void csr_write(logic [11:0] csr, logic [31:0] value);
    unique case (csr)
      CsrMstatus: begin
        mstatus_mie  = value[3];
        mstatus_mpie = value[7];
        // MPP holds only implemented modes; other values leave it unchanged.
        if ((value[12:11] == 2'b11) || ((value[12:11] == 2'b00) && has_user)) begin
          mstatus_mpp = value[12:11];
        end
        if (has_tw_mprv) begin
          mstatus_mprv = value[17];
          mstatus_tw   = value[21];
        end
      end
      CsrMie:                                           mie = value & irq_mask();
      CsrMtvec:                                         if (value[1:0] < 2) mtvec = value;
      CsrMcountinh: begin
        countinhibit_write(value);
        mcountinhibit = value & 32'h5;
      end
      CsrMcycle, CsrMcycleh, CsrMinstret, CsrMinstreth: counter_write(csr, value);
      CsrMscratch:                                      mscratch = value;
      CsrMepc:                                          mepc = value & ~32'h1;
      CsrMcause:                                        mcause = value;
      CsrMtval:                                         mtval = value;
      default:                                          ;  // mstatush, mip (read-only bits)
    endcase
  endfunction

  function logic [31:0] dut_value(idscp_pkg::idscp_trace_t dut, logic [4:0] rd, string what);
    from_dut = 1'b1;
    note     = what;
    if (dut.rd_we && (dut.rd == rd)) return dut.rd_wdata;
    return 32'h0;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Traps.
  // ------------------------------------------------------------------------------------------
  function void take_trap(ref idscp_pkg::idscp_trace_t rec, input logic [31:0] cause,
                          input logic [31:0] tval);
    rec.trap         = 1'b1;
    rec.cause        = cause;
    rec.tval         = tval;
    rec.rd_we        = 1'b0;
    rec.rd           = '0;
    rec.rd_wdata     = '0;
    rec.mem_valid    = 1'b0;
    rec.mem_we       = 1'b0;
    rec.mem_addr     = '0;
    rec.mem_wdata    = '0;
    rec.rd_pair_we   = 1'b0;
    rec.rd_wdata_hi  = '0;
    rec.mem_wdata_hi = '0;
    mepc             = pc;
    mcause           = cause;
    mtval            = tval;
    mstatus_mpie     = mstatus_mie;
    mstatus_mie      = 1'b0;
    mstatus_mpp      = priv_m ? 2'b11 : 2'b00;
    priv_m           = 1'b1;
    if (cause[31] && mtvec[0]) pc = {mtvec[31:2], 2'b00} + {cause[29:0], 2'b00};
    else pc = {mtvec[31:2], 2'b00};
  endfunction

  // Is the interrupt with this cause enabled and pending now?
  function bit irq_legal(logic [31:0] cause);
    int unsigned code;
    if (!cause[31] || (cause[30:0] > 31)) return 1'b0;
    code = 32'(cause[4:0]);
    if (!mie[code] || !mip_value() [code]) return 1'b0;
    return priv_m ? mstatus_mie : 1'b1;
  endfunction

  // The DUT took an interrupt before the instruction at pc. Returns 1 when it was legal.
  function bit interrupt(input logic [31:0] cause, output idscp_pkg::idscp_trace_t rec);
    bit legal;
    legal = irq_legal(cause);
    trig_skip = 1'b0;
    rec   = '0;
    rec.valid = 1'b1;
    rec.pc    = pc;
    take_trap(rec, cause, 32'h0);
    resv_valid = 1'b0;
    record_done(1'b0);
    return legal;
  endfunction

  // Triggers with the breakpoint-exception action; the base class has none.
  virtual function bit trig_exec_hit(logic [31:0] addr);
    return 1'b0;
  endfunction

  virtual function bit trig_data_hit(logic [31:0] addr, int unsigned nbytes, acc_kind_e kind);
    return 1'b0;
  endfunction

  // ------------------------------------------------------------------------------------------
  // One instruction.
  // ------------------------------------------------------------------------------------------
  function void step(input idscp_pkg::idscp_trace_t dut, output idscp_pkg::idscp_trace_t rec);
    longint unsigned retired_before;
    retired_before = retired;
    step_one(dut, rec);
    record_done(retired != retired_before);
  endfunction

  function void step_one(input idscp_pkg::idscp_trace_t dut, output idscp_pkg::idscp_trace_t rec);
    logic [15:0] lo;
    logic [15:0] hi;
    logic [31:0] raw;
    logic [31:0] insn;
    bit          illegal;
    bit          is_c;
    from_dut      = 1'b0;
    note          = "";
    rec           = '0;
    rec.valid     = 1'b1;
    rec.pc        = pc;
    trig_skip_now = trig_skip;
    trig_skip     = 1'b0;
    if (!fetch_ok(pc)) begin
      take_trap(rec, ExcInsnFault, pc);
      return;
    end
    lo = 16'(mem.read(pc, 2));
    if (lo[1:0] != 2'b11) begin
      is_c = 1'b1;
      raw  = {16'h0, lo};
      idscp_model_rvc::expand(lo, insn, illegal);
    end else begin
      is_c = 1'b0;
      if (!fetch_ok(pc + 2)) begin
        take_trap(rec, ExcInsnFault, pc + 2);
        return;
      end
      hi      = 16'(mem.read(pc + 2, 2));
      raw     = {hi, lo};
      insn    = raw;
      illegal = 1'b0;
    end
    rec.insn = raw;
    if (!trig_skip_now && trig_exec_hit(pc)) begin
      take_trap(rec, ExcBreakpoint, pc);
      return;
    end
    if (illegal) begin
      take_trap(rec, ExcIllegal, raw);
      return;
    end
    execute(insn, raw, is_c, dut, rec);
  endfunction

  // Register fields an instruction uses, for the RV32E limit (x16-x31 are illegal).
  function bit regs_legal(logic [31:0] insn);
    logic [6:0] op;
    bit         use_rd;
    bit         use_rs1;
    bit         use_rs2;
    if (!rve) return 1'b1;
    op      = insn[6:0];
    use_rd  = 1'b0;
    use_rs1 = 1'b0;
    use_rs2 = 1'b0;
    unique case (op)
      OpLui, OpAuipc, OpJal: use_rd = 1'b1;
      OpJalr, OpLoad, OpImm: begin
        use_rd  = 1'b1;
        use_rs1 = 1'b1;
      end
      OpStore, OpBranch: begin
        use_rs1 = 1'b1;
        use_rs2 = 1'b1;
      end
      OpReg, OpAmo: begin
        use_rd  = 1'b1;
        use_rs1 = 1'b1;
        use_rs2 = 1'b1;
      end
      OpSystem: begin
        if (insn[14:12] != 3'b000) begin
          use_rd  = 1'b1;
          use_rs1 = !insn[14];
        end
      end
      default: ;
    endcase
    if (use_rd && insn[11]) return 1'b0;
    if (use_rs1 && insn[19]) return 1'b0;
    if (use_rs2 && insn[24]) return 1'b0;
    return 1'b1;
  endfunction

  static function logic [31:0] sext(logic [31:0] v, int unsigned bits);
    logic [31:0] m;
    m = 32'h1 << (bits - 1);
    return (v ^ m) - m;
  endfunction

  function logic [31:0] mul_op(logic [2:0] f3, logic [31:0] a, logic [31:0] b);
    logic signed [63:0] ss;
    logic signed [63:0] su;
    logic        [63:0] uu;
    ss = $signed({{32{a[31]}}, a}) * $signed({{32{b[31]}}, b});
    su = $signed({{32{a[31]}}, a}) * $signed({32'h0, b});
    uu = {32'h0, a} * {32'h0, b};
    unique case (f3)
      3'b000: return ss[31:0];  // MUL
      3'b001: return ss[63:32];  // MULH
      3'b010: return su[63:32];  // MULHSU
      3'b011: return uu[63:32];  // MULHU
      3'b100: begin  // DIV
        if (b == 0) return 32'hFFFF_FFFF;
        if ((a == 32'h8000_0000) && (b == 32'hFFFF_FFFF)) return a;
        return $signed(a) / $signed(b);
      end
      3'b101: begin  // DIVU
        if (b == 0) return 32'hFFFF_FFFF;
        return a / b;
      end
      3'b110: begin  // REM
        if (b == 0) return a;
        if ((a == 32'h8000_0000) && (b == 32'hFFFF_FFFF)) return 32'h0;
        return $signed(a) % $signed(b);
      end
      default: begin  // REMU
        if (b == 0) return a;
        return a % b;
      end
    endcase
  endfunction

  function logic [31:0] alu_op(logic [2:0] f3, bit alt, logic [31:0] a, logic [31:0] b);
    unique case (f3)
      3'b000:  return alt ? a - b : a + b;
      3'b001:  return a << b[4:0];
      3'b010:  return {31'h0, $signed(a) < $signed(b)};
      3'b011:  return {31'h0, a < b};
      3'b100:  return a ^ b;
      3'b101:  return alt ? 32'($signed(a) >>> b[4:0]) : a >> b[4:0];
      3'b110:  return a | b;
      default: return a & b;
    endcase
  endfunction

  static function logic [31:0] store_mask(int unsigned nbytes);
    return (nbytes >= 4) ? 32'hFFFF_FFFF : ((32'h1 << (8 * nbytes)) - 1);
  endfunction

  // Data access common to loads, stores and AMOs: misalignment, access rules, poison and bus
  // errors, and the DUT's verdict on device accesses. Returns 1 when the access trapped.
  function bit data_access_faults(
      ref idscp_pkg::idscp_trace_t rec, input idscp_pkg::idscp_trace_t dut, input logic [31:0] addr,
      input int unsigned nbytes, input acc_kind_e kind, output bit device);
    bit          as_load;
    logic [31:0] misal;
    logic [31:0] fault;
    chk_e        chk;
    as_load = (kind == AccLoad) || (kind == AccLr);
    misal   = as_load ? ExcLoadMisal : ExcStoreMisal;
    fault   = as_load ? ExcLoadFault : ExcStoreFault;
    device  = 1'b0;
    if (!trig_skip_now && trig_data_hit(addr, nbytes, kind)) begin
      take_trap(rec, ExcBreakpoint, addr);
      return 1'b1;
    end
    if ((addr & (nbytes - 1)) != 0) begin
      take_trap(rec, misal, addr);
      return 1'b1;
    end
    chk = access_check(addr, nbytes, kind);
    if (chk == ChkFault) begin
      take_trap(rec, fault, addr);
      return 1'b1;
    end
    if (chk == ChkDevice) begin
      device = 1'b1;
      if (dut.trap && (dut.cause == fault) && (dut.pc == pc)) begin
        from_dut = 1'b1;
        note     = "device access fault";
        take_trap(rec, fault, dut.tval);
        return 1'b1;
      end
      return 1'b0;
    end
    if (as_load || (kind == AccAmo) || mem.is_partial(addr, nbytes)) begin
      if (mem.is_poisoned(addr, nbytes)) begin
        take_trap(rec, fault, addr);
        // The data cache drops the line: both words of a register pair are refilled clean.
        if (mem.region(addr) == idscp_pkg::RegionMem) begin
          mem.clear_poison(addr);
          if (nbytes == 8) mem.clear_poison(addr + 4);
        end
        return 1'b1;
      end
    end
    if ((as_load || axi_wr_precise) && (mem.is_axi_err(
            addr
        ) || ((nbytes == 8) && mem.is_axi_err(
            addr + 4
        )))) begin
      take_trap(rec, fault, addr);
      return 1'b1;
    end

    return 1'b0;
  endfunction

  // Called after this hart wrote memory, so that the complex can clear other harts'
  // reservations of the same word.
  function void stored(logic [31:0] addr);
    if (owner != null) owner.store_seen(this, addr);
  endfunction

  function void execute(input logic [31:0] insn, input logic [31:0] raw, input bit is_c,
                        input idscp_pkg::idscp_trace_t dut, ref idscp_pkg::idscp_trace_t rec);
    logic [ 6:0] op;
    logic [ 4:0] rd;
    logic [ 4:0] rs1;
    logic [ 4:0] rs2;
    logic [ 2:0] f3;
    logic [ 6:0] f7;
    logic [31:0] a;
    logic [31:0] b;
    logic [31:0] imm_i;
    logic [31:0] imm_s;
    logic [31:0] imm_b;
    logic [31:0] imm_u;
    logic [31:0] imm_j;
    logic [31:0] next_pc;
    logic [31:0] result;
    bit          wr;
    bit          illegal;
    op      = insn[6:0];
    rd      = insn[11:7];
    f3      = insn[14:12];
    rs1     = insn[19:15];
    rs2     = insn[24:20];
    f7      = insn[31:25];
    a       = x[rs1];
    b       = x[rs2];
    imm_i   = sext({20'h0, insn[31:20]}, 12);
    imm_s   = sext({20'h0, insn[31:25], insn[11:7]}, 12);
    imm_b   = sext({19'h0, insn[31], insn[7], insn[30:25], insn[11:8], 1'b0}, 13);
    imm_u   = {insn[31:12], 12'h0};
    imm_j   = sext({11'h0, insn[31], insn[19:12], insn[20], insn[30:21], 1'b0}, 21);
    next_pc = pc + (is_c ? 32'd2 : 32'd4);
    result  = '0;
    wr      = 1'b0;
    illegal = !regs_legal(insn);
    if (!illegal) begin
      unique case (op)
        OpLui: begin
          result = imm_u;
          wr     = 1'b1;
        end
        OpAuipc: begin
          result = pc + imm_u;
          wr     = 1'b1;
        end
        OpJal: begin
          result  = next_pc;
          wr      = 1'b1;
          next_pc = pc + imm_j;
        end
        OpJalr: begin
          if (f3 != 3'b000) begin
            illegal = 1'b1;
          end else begin
            result  = next_pc;
            wr      = 1'b1;
            next_pc = (a + imm_i) & ~32'h1;
          end
        end
        OpBranch: begin
          bit taken;
          unique case (f3)
            3'b000: taken = (a == b);
            3'b001: taken = (a != b);
            3'b100: taken = ($signed(a) < $signed(b));
            3'b101: taken = ($signed(a) >= $signed(b));
            3'b110: taken = (a < b);
            3'b111: taken = (a >= b);
            default: begin
              taken   = 1'b0;
              illegal = 1'b1;
            end
          endcase
          if (taken) next_pc = pc + imm_b;
        end
        OpImm: begin
          if ((f3 == 3'b001) && (f7 != 7'b0)) illegal = 1'b1;
          if ((f3 == 3'b101) && (f7 != 7'b0) && (f7 != 7'b0100000)) illegal = 1'b1;
          result = alu_op(f3, (f3 == 3'b101) && f7[5], a,
                          (f3[1:0] == 2'b01) ? {27'h0, insn[24:20]} : imm_i);
          wr = 1'b1;
        end
        OpReg: begin
          if (f7 == 7'b0000001) begin
            result = mul_op(f3, a, b);
          end else if ((f7 == 7'b0) || ((f7 == 7'b0100000) &&
                                         ((f3 == 3'b000) || (f3 == 3'b101)))) begin
            result = alu_op(f3, f7[5], a, b);
          end else begin
            illegal = 1'b1;
          end
          wr = 1'b1;
        end
        OpLoad: begin
          int unsigned nbytes;
          bit          device;
          unique case (f3)
            3'b000, 3'b100: nbytes = 1;
            3'b001, 3'b101: nbytes = 2;
            3'b010:         nbytes = 4;
            3'b011: begin  // LD (Zilsd): an odd rd is reserved
              nbytes  = 8;
              illegal = !has_zilsd || rd[0];
            end
            default: begin
              nbytes  = 4;
              illegal = 1'b1;
            end
          endcase
          if (!illegal && (nbytes == 8)) begin
            execute_ld(rd, a + imm_i, dut, rec);
            return;
          end
          if (!illegal) begin
            logic [31:0] addr;
            addr = a + imm_i;
            if (data_access_faults(rec, dut, addr, nbytes, AccLoad, device)) return;
            if (device || mem.is_volatile(addr)) begin
              result = dut_value(dut, rd, device ? "device load" : "volatile load");
            end else begin
              result = mem.read(addr, nbytes);
              if (!f3[2] && (nbytes < 4)) result = sext(result, 8 * nbytes);
            end
            wr            = 1'b1;
            rec.mem_valid = 1'b1;
            rec.mem_addr  = addr;
          end
        end
        OpStore: begin
          int unsigned nbytes;
          bit          device;
          unique case (f3)
            3'b000: nbytes = 1;
            3'b001: nbytes = 2;
            3'b010: nbytes = 4;
            3'b011: begin  // SD (Zilsd): an odd rs2 is reserved
              nbytes  = 8;
              illegal = !has_zilsd || rs2[0];
            end
            default: begin
              nbytes  = 4;
              illegal = 1'b1;
            end
          endcase
          if (!illegal && (nbytes == 8)) begin
            execute_sd(rs2, a + imm_s, dut, rec);
            return;
          end
          if (!illegal) begin
            logic [31:0] addr;
            addr = a + imm_s;
            if (data_access_faults(rec, dut, addr, nbytes, AccStore, device)) return;
            if (!device) begin
              mem.write(addr, nbytes, b);
              stored(addr);
            end
            rec.mem_valid = 1'b1;
            rec.mem_we    = 1'b1;
            rec.mem_addr  = addr;
            rec.mem_wdata = b & store_mask(nbytes);
          end
        end
        OpAmo: begin
          if (!has_a || (f3 != 3'b010)) begin
            illegal = 1'b1;
          end else if (!execute_amo(insn, a, b, dut, rec, result)) begin
            return;
          end else begin
            wr = 1'b1;
          end
        end
        OpMisc: begin
          if ((f3 != 3'b000) && (f3 != 3'b001)) illegal = 1'b1;  // FENCE, FENCE.I
        end
        OpSystem: begin
          if (f3 == 3'b000) begin
            unique case (insn)
              32'h0000_0073: begin  // ECALL
                take_trap(rec, priv_m ? ExcEcallM : ExcEcallU, 32'h0);
                return;
              end
              32'h0010_0073: begin  // EBREAK
                take_trap(rec, ExcBreakpoint, pc);
                return;
              end
              32'h3020_0073: begin  // MRET
                if (!priv_m) begin
                  illegal = 1'b1;
                end else begin
                  next_pc = mepc;
                  priv_m  = (mstatus_mpp == 2'b11);
                  // MPRV is cleared when MRET leaves machine mode.
                  if (!priv_m) mstatus_mprv = 1'b0;
                  mstatus_mie  = mstatus_mpie;
                  mstatus_mpie = 1'b1;
                  mstatus_mpp  = has_user ? 2'b00 : 2'b11;
                end
              end
              32'h1050_0073: begin  // WFI: retires; the DUT waits for an interrupt
                if (!priv_m && (wfi_user_ill || (has_tw_mprv && mstatus_tw))) illegal = 1'b1;
              end
              default: illegal = 1'b1;
            endcase
          end else if (f3 == 3'b100) begin
            illegal = 1'b1;
          end else begin
            logic [11:0] csr;
            logic [31:0] src;
            logic [31:0] old;
            bit          do_write;
            csr      = insn[31:20];
            src      = f3[2] ? {27'h0, rs1} : a;
            do_write = (f3[1:0] == 2'b01) || (rs1 != 5'd0);
            if (!csr_exists(
                    csr
                ) || ((csr[9:8] == 2'b11) && !priv_m) || (do_write && (csr[11:10] == 2'b11))) begin
              illegal = 1'b1;
            end else begin
              old = csr_read(csr, dut, rd);
              if (do_write) begin
                unique case (f3[1:0])
                  2'b01:   csr_write(csr, src);
                  2'b10:   csr_write(csr, old | src);
                  default: csr_write(csr, old & ~src);
                endcase
              end
              result = old;
              wr     = 1'b1;
            end
          end
        end
        default: illegal = 1'b1;
      endcase
    end
    if (illegal) begin
      take_trap(rec, ExcIllegal, raw);
      return;
    end
    if (wr && (rd != 5'd0)) begin
      x[rd]        = result;
      rec.rd_we    = 1'b1;
      rec.rd       = rd;
      rec.rd_wdata = result;
    end
    pc = next_pc;
    retired++;
  endfunction

  // Zilsd LD (compute pipeline specification, "Register-pair loads and stores"): one 8-byte
  // access at an 8-byte-aligned address into {x[rd + 1], x[rd]}, the even register holding the
  // word at the lower address. rd = x0 performs the access and writes no register. A fault
  // (misaligned, access, poison in either word, bus error) writes neither register.
  function void execute_ld(input logic [4:0] rd, input logic [31:0] addr,
                           input idscp_pkg::idscp_trace_t dut, ref idscp_pkg::idscp_trace_t rec);
    logic [31:0] lo;
    logic [31:0] hi;
    bit          device;
    if (data_access_faults(rec, dut, addr, 8, AccLoad, device)) return;
    if (device) begin
      // The device window answers with one 8-byte beat the model cannot know.
      from_dut = 1'b1;
      note     = "device LD";
      lo       = dut.rd_wdata;
      hi       = dut.rd_wdata_hi;
    end else begin
      lo = mem.read(addr, 4);
      hi = mem.read(addr + 4, 4);
    end
    rec.mem_valid = 1'b1;
    rec.mem_addr  = addr;
    if (rd != 5'd0) begin
      x[rd]           = lo;
      x[rd+1]         = hi;
      rec.rd_we       = 1'b1;
      rec.rd          = rd;
      rec.rd_wdata    = lo;
      rec.rd_pair_we  = 1'b1;
      rec.rd_wdata_hi = hi;
    end
    pc = pc + 32'd4;
    retired++;
  endfunction

  // Zilsd SD: {x[rs2 + 1], x[rs2]} to 8 bytes at an 8-byte-aligned address; rs2 = x0 stores
  // eight zero bytes. A fault stores nothing.
  function void execute_sd(input logic [4:0] rs2, input logic [31:0] addr,
                           input idscp_pkg::idscp_trace_t dut, ref idscp_pkg::idscp_trace_t rec);
    logic [31:0] lo;
    logic [31:0] hi;
    bit          device;
    lo = (rs2 == 5'd0) ? 32'h0 : x[rs2];
    hi = (rs2 == 5'd0) ? 32'h0 : x[rs2+1];
    if (data_access_faults(rec, dut, addr, 8, AccStore, device)) return;
    if (!device) begin
      mem.write(addr, 4, lo);
      mem.write(addr + 4, 4, hi);
      stored(addr);
      stored(addr + 4);
    end
    rec.mem_valid    = 1'b1;
    rec.mem_we       = 1'b1;
    rec.mem_addr     = addr;
    rec.mem_wdata    = lo;
    rec.mem_wdata_hi = hi;
    pc               = pc + 32'd4;
    retired++;
  endfunction

  // LR, SC and AMOs. Returns 0 when the instruction trapped (rec holds the trap).
  function bit execute_amo(input logic [31:0] insn, input logic [31:0] a, input logic [31:0] b,
                           input idscp_pkg::idscp_trace_t dut, ref idscp_pkg::idscp_trace_t rec,
                           output logic [31:0] result);
    logic [ 4:0] funct5;
    logic [31:0] old;
    logic [31:0] value;
    bit          device;
    funct5 = insn[31:27];
    result = '0;
    if (funct5 == 5'b00010) begin  // LR.W
      if (insn[24:20] != 5'd0) begin
        take_trap(rec, ExcIllegal, insn);
        return 1'b0;
      end
      if (data_access_faults(rec, dut, a, 4, AccLr, device)) return 1'b0;
      if (device || mem.is_volatile(a)) result = dut_value(dut, insn[11:7], "device LR");
      else result = mem.read(a, 4);
      resv_valid    = 1'b1;
      resv_addr     = a;
      rec.mem_valid = 1'b1;
      rec.mem_addr  = a;
      return 1'b1;
    end
    if (funct5 == 5'b00011) begin  // SC.W
      if (data_access_faults(rec, dut, a, 4, AccSc, device)) return 1'b0;
      if (resv_valid && (resv_addr == a)) begin
        if (!device) begin
          mem.write(a, 4, b);
          stored(a);
        end
        rec.mem_valid = 1'b1;
        rec.mem_we    = 1'b1;
        rec.mem_addr  = a;
        rec.mem_wdata = b;
        result        = 32'h0;
      end else begin
        result = 32'h1;
      end
      resv_valid = 1'b0;
      return 1'b1;
    end
    unique case (funct5)
      5'b00001, 5'b00000, 5'b00100, 5'b01100, 5'b01000, 5'b10000, 5'b10100, 5'b11000, 5'b11100: ;
      default: begin
        take_trap(rec, ExcIllegal, insn);
        return 1'b0;
      end
    endcase
    if (data_access_faults(rec, dut, a, 4, AccAmo, device)) return 1'b0;
    if (device || mem.is_volatile(a)) old = dut_value(dut, insn[11:7], "device AMO");
    else old = mem.read(a, 4);
    unique case (funct5)
      5'b00001: value = b;  // AMOSWAP
      5'b00000: value = old + b;  // AMOADD
      5'b00100: value = old ^ b;  // AMOXOR
      5'b01100: value = old & b;  // AMOAND
      5'b01000: value = old | b;  // AMOOR
      5'b10000: value = ($signed(old) < $signed(b)) ? old : b;  // AMOMIN
      5'b10100: value = ($signed(old) > $signed(b)) ? old : b;  // AMOMAX
      5'b11000: value = (old < b) ? old : b;  // AMOMINU
      default:  value = (old > b) ? old : b;  // AMOMAXU
    endcase
    if (!device) begin
      mem.write(a, 4, value);
      stored(a);
    end
    rec.mem_valid = 1'b1;
    rec.mem_we    = 1'b1;
    rec.mem_addr  = a;
    rec.mem_wdata = b;
    result        = old;
    return 1'b1;
  endfunction

endclass
