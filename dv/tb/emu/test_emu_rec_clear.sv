// Test emu_rec_clear: REC_CLEAR racing allocations. An event is presented in cycle E and a
// REC_CLEAR of bank 0 is accepted in cycle E + d for d = 0 to 4 (E + 2 is the allocation
// cycle), in two situations: bank 0 valid and another bank free (the allocation in the clear's
// cycle sees bank 0 still valid and uses the free bank), and every bank full with a record of
// the event's source in bank 0 (the overflow-count update and the clear meet: the clear wins
// and STATUS.OVERFLOW is set). Then the writes that beat a clear of the same cycle: every bank
// full of correctable records and an uncorrectable event whose rule-2 overwrite of bank 0 meets
// the clear of bank 0 (the new record is kept), and a clear of the already free bank the
// allocation writes (kept as well). The model checks every read; the test checks the outcome.
class test_emu_rec_clear extends emu_test_base;

  function new(emu_env env_e);
    super.new("emu_rec_clear", env_e);
  endfunction

  virtual task run();
    bit [31:0] v;
    bit [31:0] rec[6];
    idscp_reg_txn t;
    env_e.reg_drv.idle_pct = 0;
    for (int fi = 0; fi < 2; fi++) begin
      bit full = (fi == 1);
      for (int d = 0; d <= 4; d++) begin
        longint unsigned e_cyc;
        clear_all();
        wait_cycles(3);
        // Bank 0 (and, when full, every bank) holds a record of the DTCM source.
        for (int b = 0; b < (full ? int'(nb) : 1); b++) begin
          event_at(2 * b, 1, idscp_pkg::ErrSrcDtcm, idscp_pkg::SevCorrectable);
        end
        wait_cycles(2 * nb + 2);
        drain();
        wr(OffStatus, 32'h100);
        e_cyc = env_e.cyc + 4;
        event_at(4, 1, idscp_pkg::ErrSrcDtcm, idscp_pkg::SevCorrectable);
        access (idscp_pkg::SrcCtrl, OffRec + 12'd24, 1'b1, 32'h1, t, e_cyc + 64'(d));
        void'(check(
            t.acc_cycle == e_cyc + 64'(d),
            $sformatf(
                "REC_CLEAR accepted at E + %0d, wanted E + %0d", t.acc_cycle - e_cyc, d)
        ));
        drain();
        rd(OffStatus, v);
        if (!full) begin
          // The event's record is in bank 0 if the clear came before the allocation cycle,
          // else in bank 1 (bank 0 freed by the clear).
          read_rec((d < 2 || nb == 1) ? 0 : 1, rec);
          void'(check(
              rec[0][31] && rec[0][4:0] == idscp_pkg::ErrSrcDtcm,
              $sformatf(
                  "clear at E + %0d: record not in the expected bank (STATUS %08h)", d, v)
          ));
        end else if (d < 2) begin
          // The clear freed bank 0 before the allocation cycle: the event takes it.
          read_rec(0, rec);
          void'(check(
              rec[0][31] && rec[5] == 0 && !v[8],
              $sformatf(
                  "full banks, clear at E + %0d: bank 0 %08h, STATUS %08h", d, rec[0], v)
          ));
        end else begin
          // Allocation at E + 2 finds the banks full: lost (OVERFLOW); at E + 2 the clear wins
          // over the overflow count of bank 0.
          void'(check(v[8], $sformatf("clear at E + %0d with full banks: OVERFLOW clear", d)));
          read_rec(0, rec);
          void'(check(
              !rec[0][31], $sformatf("full banks, clear at E + %0d: bank 0 still valid", d)
          ));
        end
        idscp_dv_report::info(
            name, $sformatf(
            "%s, clear at E + %0d: STATUS %08h", full ? "full banks" : "free bank", d, v));
      end
    end
    void'(check(env_e.model.n_clear_race > 0, "no clear raced an overflow-count update"));
    for (int fi = 0; fi < 2; fi++) begin
      longint unsigned e_cyc;
      clear_all();
      wait_cycles(3);
      // fi = 0: every bank correctable, the event is uncorrectable (rule 2 over bank 0);
      // fi = 1: every bank free, the event takes bank 0 (rule 1).
      if (fi == 0) begin
        for (int b = 0; b < int'(nb); b++) begin
          event_at(2 * b, 1, idscp_pkg::ErrSrcDtcm, idscp_pkg::SevCorrectable);
        end
        wait_cycles(2 * nb + 2);
        drain();
      end
      e_cyc = env_e.cyc + 4;
      event_at(4, 12, idscp_pkg::ErrSrcBusRead, idscp_pkg::SevUncorrectable);
      access (idscp_pkg::SrcCtrl, OffRec + 12'd24, 1'b1, 32'h1, t, e_cyc + 2);
      void'(check(t.acc_cycle == e_cyc + 2, "REC_CLEAR not accepted in the allocation cycle"));
      drain();
      read_rec(0, rec);
      void'(check(
          rec[0] == ((32'(1) << 31) | (32'(idscp_pkg::SevUncorrectable) << 8) |
                             32'(idscp_pkg::ErrSrcBusRead)),
          $sformatf(
              "%s: bank 0 after a clear in the allocation cycle: %08h",
              (fi == 0) ? "overwrite" : "free bank",
              rec[0])
      ));
      void'(check(vif.err_unc === 1'b1, "uncorrectable output low with the kept record"));
    end
  endtask

endclass
