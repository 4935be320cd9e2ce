// Test ctq_forbidden: every access the page forbids, each answered with err and without side
// effect (the model checks every later read): writes of CONFIG, DATA, ABORT and SRC_ADDR by
// the AXI4 subordinate, the debug module and a compute hart; STATUS and CONFIG reads by a
// compute hart; pops and acknowledgements by the control core, another hart, the subordinate
// and the debug module; HART_AVAIL writes and another hart's HART_AVAIL read; unmapped
// offsets; a push while idle, into a full queue, past COUNT and in source-reader mode; a pop
// by a non-destination hart, with no word available and in register-loader mode. CONFIG
// writes with an empty mask (or only absent harts), COUNT 0, 33 and 63, and LOAD without BCAST
// to two harts are refused and not stored; a CONFIG write while BUSY is ignored without err.
class test_ctq_forbidden extends ctq_test_base;

  int unsigned n_refused = 0;

  function new(ctq_env env_c);
    super.new("ctq_forbidden", env_c);
  endfunction

  task refused(idscp_pkg::idscp_src_kind_e kind, bit [1:0] hart, bit [11:0] off, bit we,
               string what, input bit [31:0] wdata = 32'hFFFF_FFFF);
    idscp_reg_txn t;
    access (kind, hart, off, we, we ? wdata : '0, t);
    void'(check(
        t.err && t.rdata == 0,
        $sformatf(
            "%s (%s/%0d %s %03h) not refused", what, kind.name(), hart, we ? "write" : "read", off)
    ));
    n_refused++;
  endtask

  task accepted_noerr(idscp_pkg::idscp_src_kind_e kind, bit [1:0] hart, bit [11:0] off, bit we,
                      bit [31:0] wdata, string what);
    idscp_reg_txn t;
    access (kind, hart, off, we, wdata, t);
    void'(check(!t.err, $sformatf("%s answered with err", what)));
  endtask

  // A CONFIG value the page refuses: err, CONFIG unchanged, BUSY stays clear.
  task config_refused(bit [31:0] v, string what);
    bit [31:0] cfg_before;
    bit [31:0] cfg_after;
    ctrl_rd(OffConfig, cfg_before);
    refused(idscp_pkg::SrcCtrl, 2'd0, OffConfig, 1'b1, {"CONFIG with ", what}, v);
    ctrl_rd(OffConfig, cfg_after);
    void'(check(
        cfg_after == cfg_before, $sformatf("CONFIG with %s stored: %08h", what, cfg_after)
    ));
    expect_status(1'b0, {"CONFIG with ", what});
  endtask

  task expect_status(bit busy, string what);
    bit [31:0] s;
    ctrl_rd(OffStatus, s);
    void'(check(s[8] == busy, $sformatf("%s: BUSY %0b, expected %0b", what, s[8], busy)));
  endtask

  virtual task run();
    bit [31:0] words[$];
    bit [31:0] v;
    idscp_reg_txn t;
    longint unsigned acc;
    idscp_pkg::idscp_src_kind_e others[2] = '{idscp_pkg::SrcAxiSub, idscp_pkg::SrcDebug};
    bit [3:0] all = 4'((1 << nh) - 1);
    bit [11:0] ctrl_only[4] = '{OffConfig, OffData, OffAbort, OffSrcAddr};
    bit [11:0] unmapped[6] = '{12'h014, 12'h018, 12'h080, 12'h10C, 12'h200, 12'hFFC};
    env_c.reg_drv.idle_pct = 0;
    // Wrong requester kinds
    foreach (others[k]) begin
      foreach (ctrl_only[i]) refused(others[k], 2'd0, ctrl_only[i], 1'b1, "write");
      refused(others[k], 2'd0, OffPop, 1'b0, "pop");
      refused(others[k], 2'd0, OffAck, 1'b1, "acknowledge");
      refused(others[k], 2'd0, OffData, 1'b0, "DATA read");
    end
    for (int h = 0; h < int'(nh); h++) begin
      foreach (ctrl_only[i]) refused(idscp_pkg::SrcHart, 2'(h), ctrl_only[i], 1'b1, "hart write");
      refused(idscp_pkg::SrcHart, 2'(h), OffStatus, 1'b0, "hart STATUS read");
      refused(idscp_pkg::SrcHart, 2'(h), OffConfig, 1'b0, "hart CONFIG read");
      refused(idscp_pkg::SrcHart, 2'(h), OffSrcAddr, 1'b0, "hart SRC_ADDR read");
      refused(idscp_pkg::SrcHart, 2'(h), OffAvail + 12'(16 * h), 1'b1, "HART_AVAIL write");
      if (nh > 1) begin
        int o = (h + 1) % nh;
        refused(idscp_pkg::SrcHart, 2'(h), OffPop + 12'(16 * o), 1'b0, "other hart's pop");
        refused(idscp_pkg::SrcHart, 2'(h), OffAck + 12'(16 * o), 1'b1, "other hart's ack");
        refused(idscp_pkg::SrcHart, 2'(h), OffAvail + 12'(16 * o), 1'b0, "other hart's HART_AVAIL");
      end
      refused(idscp_pkg::SrcCtrl, 2'd0, OffPop + 12'(16 * h), 1'b0, "control-core pop");
      refused(idscp_pkg::SrcCtrl, 2'd0, OffAck + 12'(16 * h), 1'b1, "control-core ack");
    end
    foreach (unmapped[i]) begin
      refused(idscp_pkg::SrcCtrl, 2'd0, unmapped[i], 1'b0, "unmapped read");
      refused(idscp_pkg::SrcCtrl, 2'd0, unmapped[i], 1'b1, "unmapped write");
    end
    // Windows of absent harts read zero without err.
    for (int h = nh; h < 4; h++) begin
      accepted_noerr(idscp_pkg::SrcHart, 2'(h), OffPop + 12'(16 * h), 1'b0, '0, "absent pop");
      accepted_noerr(idscp_pkg::SrcCtrl, 2'd0, OffAvail + 12'(16 * h), 1'b0, '0, "absent avail");
    end
    // Push while idle
    refused(idscp_pkg::SrcCtrl, 2'd0, OffData, 1'b1, "push while idle");
    // Illegal CONFIG values: answered with err, not stored, nothing starts.
    accepted_noerr(idscp_pkg::SrcCtrl, 2'd0, OffConfig, 1'b1, cfg_word(4'h1, 8, 1, 0, 0),
                   "legal CONFIG");
    ctrl_wr(OffAbort, 32'h1, t);
    config_refused(cfg_word(4'h0, 8, 1, 0, 0), "empty mask");
    if (nh < 4) config_refused(cfg_word(4'hC, 8, 1, 0, 0), "absent harts only");
    config_refused(cfg_word(all, 0, 1, 0, 0), "COUNT 0");
    config_refused(cfg_word(all, 33, 1, 0, 0), "COUNT 33");
    config_refused(cfg_word(all, 63, 1, 0, 0), "COUNT 63");
    if (nh > 1) config_refused(cfg_word(4'h3, 8, 0, 1, 0), "LOAD without BCAST to two harts");
    // Push past COUNT, then into a full queue, with a non-destination hart's pop.
    start(4'b0001, 3, 1'b1, 1'b0, 1'b0, '0, acc);
    rand_words(3, words);
    push_words(words, 0);
    refused(idscp_pkg::SrcCtrl, 2'd0, OffData, 1'b1, "push past COUNT");
    if (nh > 1) refused(idscp_pkg::SrcHart, 2'd1, OffPop + 12'h10, 1'b0, "non-destination pop");
    // CONFIG while BUSY: ignored, no err, CONFIG unchanged.
    accepted_noerr(idscp_pkg::SrcCtrl, 2'd0, OffConfig, 1'b1, cfg_word(all, 5, 0, 0, 0),
                   "CONFIG while busy");
    ctrl_rd(OffConfig, v);
    void'(check(
        v == cfg_word(
            4'b0001, 3, 1, 0, 0
        ),
        $sformatf(
            "CONFIG changed by a write while busy: %08h", v)
    ));
    sw_handler(0, 3, 1'b0);
    refused(idscp_pkg::SrcHart, 2'd0, OffPop, 1'b0, "pop with no word left");
    wait_not_busy();
    start(all, 32, 1'b1, 1'b0, 1'b0, '0, acc);
    rand_words(ne, words);
    push_words(words, 0);
    refused(idscp_pkg::SrcCtrl, 2'd0, OffData, 1'b1, "push into a full queue");
    ctrl_rd(OffStatus, v);
    void'(check(
        v[4:0] == 5'(ne), $sformatf("LEVEL %0d in a full queue, expected %0d", v[4:0], ne)
    ));
    ctrl_wr(OffAbort, 32'h0, t);
    void'(check(!t.err, "ABORT write of 0 answered with err"));
    expect_status(1'b1, "cfg_after an ABORT write of 0");
    ctrl_wr(OffAbort, 32'h1, t);
    expect_status(1'b0, "cfg_after ABORT");
    ctrl_wr(OffAbort, 32'h1, t);
    void'(check(!t.err, "ABORT while idle answered with err"));
    for (int h = 0; h < int'(nh); h++) begin
      access (idscp_pkg::SrcHart, 2'(h), OffAck + 12'(16 * h), 1'b1, 32'h1, t);
    end
    // Source-reader mode: pushes refused; register-loader mode: pops refused.
    fill_buffer(32'h0010_0000, 4, words);
    start(4'b0001, 4, 1'b1, 1'b0, 1'b1, 32'h0010_0000, acc);
    refused(idscp_pkg::SrcCtrl, 2'd0, OffData, 1'b1, "push in source-reader mode");
    sw_handler(0, 4, 1'b0);
    wait_not_busy();
    start(4'b0001, 4, 1'b1, 1'b1, 1'b1, 32'h0010_0000, acc);
    refused(idscp_pkg::SrcHart, 2'd0, OffPop, 1'b0, "pop in register-loader mode");
    wait_not_busy();
    idscp_dv_report::info(name, $sformatf("%0d forbidden accesses refused", n_refused));
  endtask

endclass
