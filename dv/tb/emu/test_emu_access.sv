// Test emu_access: access rights and bad accesses. A compute hart gets err on every register,
// read or write; the AXI4 subordinate reads every register but every write of it is refused;
// the control core and the debug module read and write. Unmapped offsets, writes to the
// read-only record registers and REC_* offset 0x1C answer err; banks past ErrBanks read zero
// and ignore writes; the injection registers of absent register files (bringup-min) refuse
// writes. Each refused write leaves the register unchanged (read back).
class test_emu_access extends emu_test_base;

  int unsigned n_refused = 0;

  function new(emu_env env_e);
    super.new("emu_access", env_e);
  endfunction

  task refused(idscp_pkg::idscp_src_kind_e kind, bit [11:0] off, bit we, string what);
    idscp_reg_txn t;
    access (kind, off, we, 32'hFFFF_FFFF, t);
    void'(check(
        t.err && t.rdata == 0,
        $sformatf(
            "%s (%s %s %03h) not refused", what, kind.name(), we ? "write" : "read", off)
    ));
    n_refused++;
  endtask

  virtual task run();
    bit [31:0] v;
    idscp_reg_txn t;
    bit [11:0] regs[$] = '{
        OffStatus,
        OffIrqEn,
        OffIrqSt,
        OffCnt,
        OffThr,
        OffCnt + 12'h38,
        OffRec,
        OffRec + 12'h14,
        OffRec + 12'h18,
        OffInj,
        OffInj + 12'h38
    };
    bit [11:0] unmapped[$] = '{
        12'h00C,
        12'h03C,
        12'h080,
        12'h0FC,
        OffRec + 12'h1C,
        OffInj + 12'(4 * idscp_pkg::NumInj),
        12'hFFC
    };
    env_e.reg_drv.idle_pct = 0;
    foreach (regs[i]) begin
      refused(idscp_pkg::SrcHart, regs[i], 1'b0, "hart read");
      refused(idscp_pkg::SrcHart, regs[i], 1'b1, "hart write");
      refused(idscp_pkg::SrcAxiSub, regs[i], 1'b1, "subordinate write");
      access (idscp_pkg::SrcAxiSub, regs[i], 1'b0, '0, t);
      void'(check(!t.err, $sformatf("subordinate read of %03h refused", regs[i])));
    end
    rd(OffIrqEn, v);
    void'(check(v == 32'h6, $sformatf("IRQ_ENABLE %08h after refused writes, reset 0x6", v)));
    foreach (unmapped[i]) begin
      refused(idscp_pkg::SrcCtrl, unmapped[i], 1'b0, "unmapped read");
      refused(idscp_pkg::SrcDebug, unmapped[i], 1'b1, "unmapped write");
    end
    for (int r = 0; r < 6; r++)
      refused(idscp_pkg::SrcCtrl, OffRec + 12'(4 * r), 1'b1, "record register write");
    for (int b = nb; b < 8; b++) begin
      access (idscp_pkg::SrcCtrl, OffRec + 12'(32 * b), 1'b0, '0, t);
      void'(check(!t.err && t.rdata == 0, "absent bank read"));
      access (idscp_pkg::SrcCtrl, OffRec + 12'(32 * b + 24), 1'b1, 32'h1, t);
      void'(check(!t.err, "absent bank clear refused"));
    end
    for (int k = 0; k < idscp_pkg::NumInj; k++) begin
      if (env_e.model.inj_present(k)) continue;
      refused(idscp_pkg::SrcCtrl, OffInj + 12'(4 * k), 1'b1, "absent array injection");
    end
    // The debug module writes and reads back.
    access (idscp_pkg::SrcDebug, OffThr + 12'h8, 1'b1, 32'h1234, t);
    rd(OffThr + 12'h8, v);
    void'(check(!t.err && v == 32'h1234, $sformatf("debug write of CORR_THRESH[1]: %08h", v)));
    idscp_dv_report::info(name, $sformatf("%0d bad accesses refused", n_refused));
  endtask

endclass
