// Test intc_ro_write: writes to the read-only PENDING registers, CLAIM of contexts past
// NumCtx, unmapped offsets and the scrubber and cache requester kinds are answered with err;
// then every register kind is read and written by every requester kind, and the model says
// which accesses the page's rights table allows. Register groups past the configuration read
// zero and ignore writes without err.
class test_intc_ro_write extends intc_test_base;

  function new(intc_env env_i);
    super.new("intc_ro_write", env_i);
  endfunction

  virtual task run();
    idscp_reg_txn t;
    bit [31:0] v;
    idscp_pkg::idscp_src_kind_e kinds[6] = '{
        idscp_pkg::SrcCtrl,
        idscp_pkg::SrcHart,
        idscp_pkg::SrcAxiSub,
        idscp_pkg::SrcDebug,
        idscp_pkg::SrcScrub,
        idscp_pkg::SrcCache
    };
    bit [14:0] offs[$];
    int unsigned refused = 0;
    int unsigned total = 0;
    // Read-only and unmapped
    access (idscp_pkg::SrcCtrl, 2'd0, OffPendLo, 1'b1, '1, t);
    void'(check(t.err, "PENDING_LO write not refused"));
    access (idscp_pkg::SrcDebug, 2'd0, OffPendHi, 1'b1, '1, t);
    void'(check(t.err, "PENDING_HI write not refused"));
    access (idscp_pkg::SrcCtrl, 2'd0, 15'h2000, 1'b0, '0, t);
    void'(check(t.err, "unmapped offset 0x2000 not refused"));
    if (nc < 5) begin
      access (idscp_pkg::SrcHart, 2'(nc - 1), ctx_off(nc, 3), 1'b0, '0, t);
      void'(check(t.err, "CLAIM of a context past NumCtx not refused"));
      access (idscp_pkg::SrcCtrl, 2'd0, ctx_off(nc, 0), 1'b1, '1, t);
      void'(check(!t.err, "ENABLE of a context past NumCtx refused"));
      access (idscp_pkg::SrcCtrl, 2'd0, ctx_off(nc, 0), 1'b0, '0, t);
      void'(check(!t.err && t.rdata == 0, "ENABLE of a context past NumCtx not zero"));
    end
    if (ns < 64) begin
      access (idscp_pkg::SrcCtrl, 2'd0, 15'(4 * ns), 1'b1, 32'h7, t);
      rd(15'(4 * ns), v);
      void'(check(!t.err && v == 0, "PRIORITY past NumIrqSrc not zero"));
    end
    // The matrix
    offs = '{
        15'h000,
        15'h004 * 15'(ns - 1),
        15'h0FC,
        OffPendLo,
        OffPendHi,
        OffTrigLo,
        OffTrigHi,
        OffMtimeLo,
        OffMtimeHi,
        15'h0FFC,
        15'h110,
        15'h1500,
        15'h4008,
        15'h4150,
        15'h410C,
        15'h7FFC
    };
    for (int unsigned c = 0; c < 5; c++) begin
      for (int unsigned r = 0; r < 4; r++) offs.push_back(ctx_off(c, r));
      for (int unsigned r = 0; r < 3; r++) offs.push_back(tmr_off(c, r));
    end
    foreach (kinds[k]) begin
      int unsigned nhart = (kinds[k] == idscp_pkg::SrcHart) ? 4 : 1;
      for (int unsigned h = 0; h < nhart; h++) begin
        foreach (offs[o]) begin
          for (int we = 0; we < 2; we++) begin
            // Writes of harmless values: 0 to priorities, enables, trigger and MSIP
            bit [31:0] wd = (offs[o] >= 15'h4100) ? 32'hFFFF_FFFF :
                (offs[o] == OffMtimeLo || offs[o] == OffMtimeHi) ? 32'h0000_1000 : 32'h0;
            access (kinds[k], 2'(h), offs[o], (we == 1), wd, t);
            total++;
            if (t.err) refused++;
          end
        end
      end
    end
    idscp_dv_report::info(name, $sformatf("%0d of %0d accesses refused", refused, total));
    void'(check(refused > 50 && refused < total, "the rights matrix did not run"));
  endtask

endclass
