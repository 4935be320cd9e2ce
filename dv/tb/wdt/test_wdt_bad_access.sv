// Test wdt_bad_access: every requester kind (control core, each compute hart index, AXI4
// subordinate, debug module, scrubber, cache engines) reads and writes every register offset
// and some unmapped ones; KICK with a wrong key and with partial byte enables; HEARTBEAT with
// BEAT = 0 and without byte 0. The model says which are refused and with which code; the test
// also checks the two refusals the requirements name: a heartbeat written by the control core
// and a kick written by a compute hart.
class test_wdt_bad_access extends wdt_test_base;

  function new(wdt_env env_w);
    super.new("wdt_bad_access", env_w);
  endfunction

  virtual task run();
    wdt_cross_txn t;
    idscp_pkg::idscp_src_kind_e kinds[6] = '{
        idscp_pkg::SrcCtrl,
        idscp_pkg::SrcHart,
        idscp_pkg::SrcAxiSub,
        idscp_pkg::SrcDebug,
        idscp_pkg::SrcScrub,
        idscp_pkg::SrcCache
    };
    bit [11:0] offs[15] = '{
        OffCtrl,
        OffTimeout,
        OffSecond,
        OffKick,
        OffStatus,
        OffCount,
        OffWindow,
        OffBeat,
        OffBeat + 12'h4,
        OffBeat + 12'h8,
        OffBeat + 12'hC,
        12'h01C,
        12'h030,
        12'h400,
        12'hFFC
    };
    int unsigned refused = 0;
    int unsigned total = 0;
    // Harmless values: the timeout stays long, nothing is enabled
    setup(32'd100000, 32'd100000, 32'h0);
    foreach (kinds[k]) begin
      int unsigned nhart = (kinds[k] == idscp_pkg::SrcHart) ? 4 : 1;
      for (int unsigned h = 0; h < nhart; h++) begin
        foreach (offs[o]) begin
          for (int we = 0; we < 2; we++) begin
            bit [31:0] wd = (offs[o] == OffKick) ? KickKey :
                (offs[o] >= OffBeat && offs[o] < 12'h030) ? 32'h1 :
                (offs[o] == OffCtrl) ? 32'h0 : (offs[o] == OffStatus) ? 32'h0 : 32'd100000;
            access (kinds[k], 2'(h), offs[o], 1'(we), wd, t);
            total++;
            if (t.err) refused++;
          end
        end
      end
    end
    // Kick with a wrong key, with partial byte enables; heartbeat variants
    wr_ok(OffStatus, 32'h000F_0000);
    access (idscp_pkg::SrcCtrl, 2'd0, OffKick, 1'b1, KickKey ^ 32'h100, t);
    void'(check(t.err, "kick with a wrong key not refused"));
    access (idscp_pkg::SrcCtrl, 2'd0, OffKick, 1'b1, KickKey, t, 4'h7);
    void'(check(t.err, "kick with byte enables 0x7 not refused"));
    access (idscp_pkg::SrcHart, 2'd1, OffKick, 1'b1, KickKey, t);
    void'(check(t.err, "kick by a compute hart not refused"));
    access (idscp_pkg::SrcCtrl, 2'd0, OffBeat, 1'b1, 32'h1, t);
    void'(check(t.err, "heartbeat by the control core not refused"));
    access (idscp_pkg::SrcHart, 2'd0, OffBeat + 12'h4, 1'b1, 32'h1, t);
    void'(check(t.err, "heartbeat of hart 1 by hart 0 not refused"));
    access (idscp_pkg::SrcHart, 2'd1, OffBeat + 12'h4, 1'b1, 32'h0, t);
    void'(check(!t.err && model.beat == 0, "heartbeat with BEAT = 0 refused or taken"));
    access (idscp_pkg::SrcHart, 2'd0, OffBeat, 1'b1, 32'h1, t, 4'hE);
    void'(check(!t.err && model.beat == 0, "heartbeat without byte 0 refused or taken"));
    idscp_dv_report::info(name, $sformatf("%0d of %0d accesses refused", refused, total));
    void'(check(refused > total / 2, "too few refusals: the matrix did not run"));
  endtask

endclass
