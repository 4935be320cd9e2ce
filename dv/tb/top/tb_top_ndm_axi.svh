// Top-level testbench, included in module tb_top: the AXI4 ports across a reset of the complex
// that the SoC does not share (integration guide, "AXI4 ports across NDMRESET", and the AXI4
// subordinate's ready outputs after rst_core_ni). The requester agent on s_axi and the memory
// agent on m_axi stand for the SoC: neither is reset by NDMRESET. Expected values come from the
// integration guide, the AXI4 subordinate page and the register map (the ID register, the
// responses of bursts cut by the reset, the readiness after the release) and from the values
// the test wrote; none is read from the design. ndm_axi_end_checks() runs at the end of every
// test and checks only the tests this file names.
//
// AXI4 protocol checks, on in these tests: on s_axi, B and R held with a stable payload until
// their ready, every accepted AR and AW answered (by ID, in order, R beats up to RLAST), no R or
// B without an accepted request; on m_axi, AW, W and AR held with a stable payload until their
// ready. A reset on rst_core_ni ends every transaction on both sides.
//
// top_ndm_sub_hold (program top_ndm_ctrl.c): NDMRESET is set; 10 cycles later the SoC presents
// a read of ID and a write of a DTCM word; no address is taken while NDMRESET is set; after the
// release both are answered (ID value, OKAY) and the word reads back as written.
// top_ndm_sub_cut (top_ndm_ctrl.c): a 16-beat INCR read of DTCM words written before, with
// rready low, a 4-beat write with bready low, and a 2-beat write whose W beats are withheld;
// NDMRESET for 20 cycles; then every burst is answered: the read with 16 beats, RLAST on the
// last, a prefix of OKAY beats with the words written and SLVERR after it (at least one: the R
// FIFO holds four beats), the first write OKAY or SLVERR, the write without W beats SLVERR.
// top_rst_sub_edge (top_boot_ctrl.c): before the boot load, three times: rst_core_ni low for 10
// cycles, then a read of ID and a write of DOORBELL presented from the k-th edge after the
// release (k = 1, 2, 3); both answered (ID value, OKAY) and doorbell_o high; the first edge at
// which each ready output is high is printed and checked against the integration guide.
// top_ndm_mgr_orphan (top_ndm_ctrl.c): first a system bus write whose W beat the SoC does not
// take; NDMRESET ends it (kind 1); the W beat stays valid, and once the SoC takes it its B is
// taken and reaches no access. Then the SoC holds every R; a system bus read of a
// memory-window word is sent on m_axi; NDMRESET ends it (SB_STATUS kind 1); after the release
// a system bus read of a device-window word with the same ID is sent; the SoC then answers both
// in order: SB_DATA holds the second word, SB_STATUS no error.
// top_ndm_mgr_orphan_cmp (top_ndm_ctrl.c): the same with compute hart 0's uncached loads (ID
// class 4, index 0), the hart released by the debugger through system bus access with code the
// test writes into memory: the load of A is taken by the SoC and held; NDMRESET; the hart,
// released again, loads B; the SoC answers A, then B; the hart stores B's word.

localparam logic [31:0] NaSysctrlId = 32'h0200_0000;
localparam logic [31:0] NaIdValue = 32'h1D5C_0100;  // register map, system control ID
localparam logic [31:0] NaDoorbell = 32'h0200_0040;
localparam logic [31:0] NaMemWinBase = 32'h0200_000C;
localparam logic [31:0] NaTcmInit = 32'h0200_0044;
localparam logic [11:0] NaDbgCtrl = 12'h00C;
localparam logic [31:0] NaDbgNdm = 32'h0000_0101;  // NDMRESET, HALT_ON_RESET of the control core
localparam logic [31:0] NaDbgNdmOff = 32'h0000_0100;
// DTCM words of the tests: in the public part (above the private quarter) of both sizes.
localparam logic [31:0] NaDtcmWord = DtcmBase + 32'(Cfg.DtcmBytes / 2) + 32'h100;
localparam logic [31:0] NaDtcmRd = DtcmBase + 32'(Cfg.DtcmBytes / 2) + 32'h200;
localparam logic [31:0] NaDtcmWr = DtcmBase + 32'(Cfg.DtcmBytes / 2) + 32'h300;
localparam logic [31:0] NaDtcmWr2 = DtcmBase + 32'(Cfg.DtcmBytes / 2) + 32'h380;
// System bus access words on m_axi: the first in the memory window, the second in the device
// window after the reset (identity mapping, register map DEV_WIN_BASE reset value 1).
localparam logic [31:0] NaSbaMem = 32'h8000_0F00;
localparam logic [31:0] NaSbaDev = 32'h4020_0000;
localparam logic [31:0] NaSbaMemData = 32'hAAAA_0001;
localparam logic [31:0] NaSbaDevData = 32'hBBBB_0002;
localparam logic [MgrIdW-1:0] NaSbaId = MgrIdW'({3'(IdClassDebug), 3'd0});
localparam int unsigned NaWait = 40000;  // cycles: past the longest zero fill with margin

bit na_on;  // one of this file's tests runs
bit na_done;
string na_name;
// Protocol monitor state.
int unsigned na_rd_beats[int unsigned][$];  // per ID: beats owed per read
int unsigned na_wr_open[int unsigned];  // per ID: B owed
bit na_b_stall;
bit na_r_stall;
logic [31:0] na_b_prev;
logic [63:0] na_r_prev;
bit na_maw_stall;
bit na_mw_stall;
bit na_mar_stall;
logic [63:0] na_maw_prev;
logic [95:0] na_mw_prev;
logic [63:0] na_mar_prev;
bit na_ax_closed;  // the test expects awready and arready low
int unsigned na_sba_ars;  // ARs of the debug ID accepted on m_axi
int unsigned na_sba_rs;  // R beats of the debug ID accepted on m_axi
int unsigned na_sba_ws;  // W beats accepted on m_axi
int unsigned na_sba_bs;  // B of the debug ID accepted on m_axi
// Readiness after a release of rst_core_ni: edges counted and the first edge of each ready.
int unsigned na_rel_edge;
int unsigned na_first_aw;
int unsigned na_first_w;
int unsigned na_first_ar;

initial begin
  na_on        = 1'b0;
  na_done      = 1'b0;
  na_ax_closed = 1'b0;
  na_sba_ars   = 0;
  na_sba_rs    = 0;
  na_sba_ws    = 0;
  na_sba_bs    = 0;
  na_rel_edge  = 0;
  na_first_aw  = 0;
  na_first_w   = 0;
  na_first_ar  = 0;
  na_b_stall   = 1'b0;
  na_r_stall   = 1'b0;
  na_maw_stall = 1'b0;
  na_mw_stall  = 1'b0;
  na_mar_stall = 1'b0;
end

function automatic void na_fail(string msg);
  idscp_dv_report::error(na_name, msg);
endfunction

function automatic void na_expect(string what, logic [31:0] got, logic [31:0] exp);
  checks++;
  if (got !== exp) na_fail($sformatf("%s: %08h, expected %08h", what, got, exp));
endfunction

function automatic int unsigned na_open();
  int unsigned n = 0;
  foreach (na_rd_beats[id]) n += na_rd_beats[id].size();
  foreach (na_wr_open[id]) n += na_wr_open[id];
  return n;
endfunction

// AXI4 protocol checks on both ports, sampled at every clk_core edge.
always @(posedge clk_core) begin
  if (!rst_core_n) begin
    na_rd_beats.delete();
    na_wr_open.delete();
    na_b_stall   = 1'b0;
    na_r_stall   = 1'b0;
    na_maw_stall = 1'b0;
    na_mw_stall  = 1'b0;
    na_mar_stall = 1'b0;
    na_rel_edge  = 0;
  end else if (na_on) begin
    // s_axi: responses held until ready.
    if (na_b_stall && !(s_bvalid && {s_bid, s_bresp} == na_b_prev[5:0])) begin
      na_fail("s_axi: B withdrawn or changed before BREADY");
    end
    if (na_r_stall && !(s_rvalid && {s_rid, s_rdata, s_rresp, s_rlast} == na_r_prev[38:0])) begin
      na_fail("s_axi: R withdrawn or changed before RREADY");
    end
    na_b_stall = s_bvalid && !s_if.b_ready;
    na_b_prev  = 32'({s_bid, s_bresp});
    na_r_stall = s_rvalid && !s_if.r_ready;
    na_r_prev  = 64'({s_rid, s_rdata, s_rresp, s_rlast});
    // s_axi: no address while the test expects the address channels closed.
    checks++;
    if (na_ax_closed && ((s_if.aw_valid && s_awready) || (s_if.ar_valid && s_arready))) begin
      na_fail("s_axi: an address was taken while NDMRESET was set");
    end
    // s_axi: every accepted request answered, by ID and in order.
    if (s_if.ar_valid && s_arready) begin
      na_rd_beats[int'(s_if.ar_id)].push_back(int'(s_if.ar_len) + 1);
    end
    if (s_if.aw_valid && s_awready) begin
      if (!na_wr_open.exists(int'(s_if.aw_id))) na_wr_open[int'(s_if.aw_id)] = 0;
      na_wr_open[int'(s_if.aw_id)]++;
    end
    if (s_rvalid && s_if.r_ready) begin
      if (!na_rd_beats.exists(int'(s_rid)) || na_rd_beats[int'(s_rid)].size() == 0) begin
        na_fail($sformatf("s_axi: R of ID %0h with no read accepted", s_rid));
      end else begin
        na_rd_beats[int'(s_rid)][0]--;
        if (s_rlast != (na_rd_beats[int'(s_rid)][0] == 0)) begin
          na_fail($sformatf(
                  "s_axi: RLAST %0d with %0d beats owed", s_rlast, na_rd_beats[int'(s_rid)][0]));
        end
        if (na_rd_beats[int'(s_rid)][0] == 0) void'(na_rd_beats[int'(s_rid)].pop_front());
      end
    end
    if (s_bvalid && s_if.b_ready) begin
      if (!na_wr_open.exists(int'(s_bid)) || na_wr_open[int'(s_bid)] == 0) begin
        na_fail($sformatf("s_axi: B of ID %0h with no write accepted", s_bid));
      end else begin
        na_wr_open[int'(s_bid)]--;
      end
    end
    // m_axi: requests held until ready.
    if (na_maw_stall && !(m_awvalid && {m_awid, m_awaddr, m_awlen} == na_maw_prev[53:0])) begin
      na_fail("m_axi: AW withdrawn or changed before AWREADY");
    end
    if (na_mw_stall && !(m_wvalid && {m_wdata, m_wstrb, m_wlast} == na_mw_prev[72:0])) begin
      na_fail("m_axi: W withdrawn or changed before WREADY");
    end
    if (na_mar_stall && !(m_arvalid && {m_arid, m_araddr, m_arlen} == na_mar_prev[53:0])) begin
      na_fail("m_axi: AR withdrawn or changed before ARREADY");
    end
    na_maw_stall = m_awvalid && !m_if.aw_ready;
    na_maw_prev  = 64'({m_awid, m_awaddr, m_awlen});
    na_mw_stall  = m_wvalid && !m_if.w_ready;
    na_mw_prev   = 96'({m_wdata, m_wstrb, m_wlast});
    na_mar_stall = m_arvalid && !m_if.ar_ready;
    na_mar_prev  = 64'({m_arid, m_araddr, m_arlen});
    if (m_arvalid && m_if.ar_ready && m_arid == NaSbaId) na_sba_ars++;
    if (m_if.r_valid && m_rready && m_if.r_id[MgrIdW-1:0] == NaSbaId) na_sba_rs++;
    if (m_wvalid && m_if.w_ready) na_sba_ws++;
    if (m_if.b_valid && m_bready && m_if.b_id[MgrIdW-1:0] == NaSbaId) na_sba_bs++;
  end
  // Readiness after a release: edges counted from the first edge with rst_core_ni high.
  if (rst_core_n) begin
    na_rel_edge++;
    if (na_first_aw == 0 && s_awready) na_first_aw = na_rel_edge;
    if (na_first_w == 0 && s_wready) na_first_w = na_rel_edge;
    if (na_first_ar == 0 && s_arready) na_first_ar = na_rel_edge;
  end
end

// Every request the SoC had accepted is answered within limit cycles.
task automatic na_wait_answered(int unsigned limit, string what);
  for (int unsigned i = 0; i < limit && na_open() != 0; i++) @(posedge clk_core);
  checks++;
  if (na_open() != 0)
    na_fail($sformatf("%s: %0d accepted s_axi transfers never answered", what, na_open()));
endtask

task automatic na_wait_txn(idscp_axi_txn t, int unsigned limit, string what);
  for (int unsigned i = 0; i < limit && !t.done; i++) @(posedge clk_core);
  checks++;
  if (!t.done) na_fail($sformatf("%s: no answer within %0d cycles", what, limit));
endtask

function automatic idscp_axi_txn na_burst(bit we, logic [31:0] addr, int unsigned beats,
                                          logic [31:0] first_word, bit [7:0] id);
  idscp_axi_txn t = new();
  t.is_write   = we;
  t.id         = id;
  t.addr       = 64'(addr);
  t.len        = 8'(beats - 1);
  t.size       = 3'd2;
  t.burst      = 2'b01;
  t.data_bytes = 4;
  if (we) begin
    for (int unsigned b = 0; b < beats; b++) begin
      t.data.push_back(64'(first_word + 32'(b)));
      t.strb.push_back(8'h0F);
    end
  end
  return t;
endfunction

task automatic na_sub_rd(logic [31:0] addr, output logic [31:0] v, output logic [1:0] resp);
  bit [63:0] d;
  bit [ 1:0] r;
  sub_agent.read_word(64'(addr), d, r);
  v    = d[31:0];
  resp = r;
endtask

task automatic na_fill_done();
  logic [31:0] v;
  for (int i = 0; i < IntegPollLimit; i++) begin
    integ_sba_rd(NaTcmInit, v);
    if (v[0]) return;
    repeat (20) @(posedge clk_core);
  end
  na_fail("TCM_INIT_STATUS never read DONE");
endtask

// The end of every NDMRESET test: the control core halted on reset, the image loaded again,
// the second run of top_ndm_ctrl.c ends the test.
task automatic na_finish();
  integ_wait_ctrl_halted(IntegFillCycles * 4 + 4000);
  na_wait_answered(NaWait, "end");
  boot_load(tcm_image_g);
  integ_sba_wr(IntegRun, IntegRunMagic);
  dbg_wr(NaDbgCtrl, 32'h0);
  dbg_resume(0, 1'b0);
  na_done = 1'b1;
endtask

task automatic na_sub_hold();
  idscp_axi_txn rd;
  idscp_axi_txn wr;
  logic [31:0] v;
  logic [1:0] resp;
  integ_wait_word(IntegState, 32'd1, "first run");
  dbg_wr(NaDbgCtrl, NaDbgNdm);
  na_ax_closed = 1'b1;
  repeat (10) @(posedge clk_core);
  rd = sub_agent.single(1'b0, 64'(NaSysctrlId), '0, '0);
  wr = sub_agent.single(1'b1, 64'(NaDtcmWord), 64'h5A5A_0001, 8'h0F);
  sub_agent.driver.seq_mbx.put(rd);
  sub_agent.driver.seq_mbx.put(wr);
  repeat (200) @(posedge clk_core);
  na_ax_closed = 1'b0;
  dbg_wr(NaDbgCtrl, NaDbgNdmOff);
  na_wait_txn(rd, NaWait, "read of ID presented during NDMRESET");
  na_wait_txn(wr, NaWait, "DTCM write presented during NDMRESET");
  if (rd.done) begin
    na_expect("RRESP of the read of ID", 32'(rd.resp[0]), 32'h0);
    na_expect("RDATA of the read of ID", rd.data[0][31:0], NaIdValue);
  end
  if (wr.done) na_expect("BRESP of the DTCM write", 32'(wr.resp[0]), 32'h0);
  na_sub_rd(NaDtcmWord, v, resp);
  na_expect("DTCM word written during NDMRESET, read back", v, 32'h5A5A_0001);
  na_expect("RRESP of the read back", 32'(resp), 32'h0);
  na_finish();
endtask

task automatic na_sub_cut();
  idscp_axi_txn wr0;
  idscp_axi_txn rd;
  idscp_axi_txn wr;
  idscp_axi_txn wr2;
  int unsigned  okay;
  bit           err_seen;
  integ_wait_word(IntegState, 32'd1, "first run");
  // The words the read will return.
  wr0 = na_burst(1'b1, NaDtcmRd, 16, 32'hC0DE_0000, 8'h1);
  sub_agent.driver.do_txn(wr0);
  na_expect("BRESP of the words written first", 32'(wr0.resp[0]), 32'h0);
  // Read with rready low, write with bready low, both address handshakes done.
  sub_agent.cfg.r_ready_pct = 0;
  sub_agent.cfg.b_ready_pct = 0;
  rd = na_burst(1'b0, NaDtcmRd, 16, '0, 8'h2);
  wr = na_burst(1'b1, NaDtcmWr, 4, 32'h0000_7700, 8'h3);
  sub_agent.driver.seq_mbx.put(rd);
  sub_agent.driver.seq_mbx.put(wr);
  for (int i = 0; i < 200 && !(rd.aw_sent && wr.aw_sent && sub_agent.driver.w_cur == null); i++)
    @(posedge clk_core);
  // A write whose W beats come only after the reset.
  sub_agent.cfg.w_valid_pct = 0;
  wr2 = na_burst(1'b1, NaDtcmWr2, 2, 32'h0000_9900, 8'h4);
  sub_agent.driver.seq_mbx.put(wr2);
  for (int i = 0; i < 200 && !wr2.aw_sent; i++) @(posedge clk_core);
  checks++;
  if (!(rd.aw_sent && wr.aw_sent && wr2.aw_sent)) na_fail("the bursts' addresses were not taken");
  repeat (40) @(posedge clk_core);
  dbg_wr(NaDbgCtrl, NaDbgNdm);
  repeat (20) @(posedge clk_core);
  dbg_wr(NaDbgCtrl, NaDbgNdmOff);
  sub_agent.cfg.r_ready_pct = 100;
  sub_agent.cfg.b_ready_pct = 100;
  sub_agent.cfg.w_valid_pct = 100;
  na_wait_txn(rd, NaWait, "16-beat read cut by NDMRESET");
  na_wait_txn(wr, NaWait, "4-beat write with bready low over NDMRESET");
  na_wait_txn(wr2, NaWait, "2-beat write whose W beats followed NDMRESET");
  if (rd.done) begin
    na_expect("R beats of the 16-beat read", rd.data.size(), 16);
    okay     = 0;
    err_seen = 1'b0;
    foreach (rd.resp[b]) begin
      if (rd.resp[b] == 2'b00) begin
        if (err_seen) na_fail($sformatf("read beat %0d OKAY after an SLVERR beat", b));
        else okay++;
        na_expect($sformatf("RDATA of OKAY beat %0d", b), rd.data[b][31:0], 32'hC0DE_0000 + b);
      end else begin
        err_seen = 1'b1;
        na_expect($sformatf("RRESP of cut beat %0d", b), 32'(rd.resp[b]), 32'h2);
      end
    end
    checks++;
    if (okay > 4) na_fail($sformatf("%0d beats OKAY, more than the R FIFO holds", okay));
    checks++;
    if (rd.last.size() != 16 || !rd.last[15]) na_fail("RLAST not on the 16th beat");
    idscp_dv_report::info(na_name, $sformatf(
                          "16-beat read: %0d beats OKAY, %0d SLVERR", okay, 16 - okay));
  end
  if (wr.done) begin
    checks++;
    if (!(wr.resp[0] inside {2'b00, 2'b10}))
      na_fail($sformatf("BRESP %0d of the 4-beat write", wr.resp[0]));
  end
  if (wr2.done)
    na_expect("BRESP of the write whose W beats followed the reset", 32'(wr2.resp[0]), 32'h2);
  na_finish();
endtask

task automatic na_mgr_orphan();
  int unsigned ws0;
  logic [31:0] st;
  logic [31:0] v;
  integ_wait_word(IntegState, 32'd1, "first run");
  // Known window base, and the two words the SoC returns.
  integ_sba_wr(NaMemWinBase, 32'(mem_win_base >> 31));
  for (int unsigned b = 0; b < 4; b++) begin
    mem_agent.mem.write_byte(soc_addr(NaSbaMem) + longint'(b), NaSbaMemData[8*b+:8]);
    mem_agent.mem.write_byte(longint'(NaSbaDev) + longint'(b), NaSbaDevData[8*b+:8]);
  end
  // A system bus write whose W beat the SoC does not take: NDMRESET ends the access; the W
  // beat stays valid until WREADY, and the write's B is taken from the SoC afterwards.
  mem_cfg.w_ready_pct = 0;
  ws0                 = na_sba_ws;
  dbg_wr(DbgSbAddrOffs, NaSbaMem + 32'h40);
  dbg_wr(DbgSbDataOffs, 32'h1234_5678);
  dbg_wr(DbgSbCmdOffs, 32'h12);
  for (int i = 0; i < 2000 && !m_wvalid; i++) @(posedge clk_core);
  na_expect("m_axi W valid of the system bus write", 32'(m_wvalid), 32'h1);
  dbg_wr(NaDbgCtrl, NaDbgNdm);
  dbg_rd(DbgSbStatusOffs, st);
  na_expect("SB_STATUS of the write after NDMRESET (ERR, kind 1, not busy)", st & 32'h33, 32'h12);
  dbg_wr(DbgSbStatusOffs, 32'h2);
  repeat (20) @(posedge clk_core);
  dbg_wr(NaDbgCtrl, NaDbgNdmOff);
  repeat (20) @(posedge clk_core);
  mem_cfg.w_ready_pct = 100;
  for (int i = 0; i < 2000 && na_sba_bs == 0; i++) @(posedge clk_core);
  na_expect("W beats of the system bus write taken by the SoC", na_sba_ws - ws0, 1);
  na_expect("B of the system bus write taken from the SoC", na_sba_bs, 1);
  dbg_rd(DbgSbStatusOffs, st);
  na_expect("SB_STATUS after the late B (no error, not busy)", st & 32'h3, 32'h0);
  // The SoC takes the first read and holds its R.
  mem_cfg.r_valid_pct = 0;
  dbg_wr(DbgSbAddrOffs, NaSbaMem);
  dbg_wr(DbgSbCmdOffs, 32'h2);
  for (int i = 0; i < 2000 && na_sba_ars == 0; i++) @(posedge clk_core);
  na_expect("system bus reads taken by the SoC before NDMRESET", na_sba_ars, 1);
  dbg_wr(NaDbgCtrl, NaDbgNdm);
  dbg_rd(DbgSbStatusOffs, st);
  na_expect("SB_STATUS after NDMRESET (ERR, kind 1, not busy)", st & 32'h33, 32'h12);
  dbg_wr(DbgSbStatusOffs, 32'h2);
  repeat (10) @(posedge clk_core);
  dbg_wr(NaDbgCtrl, NaDbgNdmOff);
  repeat (40) @(posedge clk_core);
  // The second read, same ID, to the device window.
  dbg_wr(DbgSbAddrOffs, NaSbaDev);
  dbg_wr(DbgSbCmdOffs, 32'h2);
  for (int i = 0; i < 2000 && na_sba_ars < 2; i++) @(posedge clk_core);
  na_expect("system bus reads taken by the SoC", na_sba_ars, 2);
  // The SoC answers both, in the ID's order.
  mem_cfg.r_valid_pct = 100;
  for (int i = 0; i < DbgPollLimit; i++) begin
    dbg_rd(DbgSbStatusOffs, st);
    if (!st[0]) break;
  end
  na_expect("SB_STATUS BUSY and ERR after the read after the reset", st & 32'h3, 32'h0);
  dbg_rd(DbgSbDataOffs, v);
  na_expect("SB_DATA of the read after the reset", v, NaSbaDevData);
  for (int i = 0; i < 200 && na_sba_rs < 2; i++) @(posedge clk_core);
  na_expect("R beats of the debug ID accepted from the SoC", na_sba_rs, 2);
  na_finish();
endtask

// RV32I words of the compute code: lui, lw and sw with a 12-bit signed offset, jal x0, 0.
function automatic logic [31:0] na_lui(int unsigned rd, logic [31:0] value);
  return {value[31:12], 5'(rd), 7'h37};
endfunction

function automatic logic [31:0] na_lw(int unsigned rd, int unsigned rs1, logic [11:0] off);
  return {off, 5'(rs1), 3'b010, 5'(rd), 7'h03};
endfunction

function automatic logic [31:0] na_sw(int unsigned rs2, int unsigned rs1, logic [11:0] off);
  return {off[11:5], 5'(rs2), 5'(rs1), 3'b010, off[4:0], 7'h23};
endfunction

// Writes at hart address code (memory window, SoC address from mem_win_base) the compute code
// that loads the word at addr and stores it at mbox, then loops.
function automatic void na_cmp_code(logic [31:0] code, logic [31:0] addr, logic [31:0] mbox);
  logic [31:0] words[5];
  logic [31:0] mbox_hi = (mbox + 32'h800) & 32'hFFFF_F000;
  logic [31:0] mbox_lo = mbox - mbox_hi;
  words[0] = na_lui(5, addr);
  words[1] = na_lw(6, 5, addr[11:0]);
  words[2] = na_lui(7, mbox_hi);
  words[3] = na_sw(6, 7, mbox_lo[11:0]);
  words[4] = 32'h0000_006F;
  foreach (words[i]) begin
    for (int unsigned b = 0; b < 4; b++) begin
      mem_agent.mem.write_byte(soc_addr(code + 32'(4 * i)) + longint'(b), words[i][8*b+:8]);
    end
  end
endfunction

localparam logic [31:0] NaHartCtrl0 = 32'h0200_1000;
localparam logic [31:0] NaHartBootPc0 = 32'h0200_1004;
localparam logic [31:0] NaCmpCodeA = 32'h8000_2000;
localparam logic [31:0] NaCmpCodeB = 32'h8000_2100;
localparam logic [31:0] NaCmpA = 32'h4010_0000;
localparam logic [31:0] NaCmpB = 32'h4020_0000;
localparam logic [31:0] NaCmpMbox = NaDtcmWord + 32'h40;
localparam logic [MgrIdW-1:0] NaCmpId = MgrIdW'({3'(IdClassCmpUncached), 3'd0});

int unsigned na_cmp_ars;  // ARs of compute hart 0's uncached ID accepted on m_axi

always @(posedge clk_core) begin
  if (!rst_core_n) na_cmp_ars = 0;
  else if (m_arvalid && m_if.ar_ready && m_arid == NaCmpId) na_cmp_ars++;
end

// Compute hart 0 released at pc through system bus access (window base, boot pc, HART_CTRL).
task automatic na_release_hart0(logic [31:0] pc);
  integ_sba_wr(NaMemWinBase, 32'(mem_win_base >> 31));
  integ_sba_wr(NaHartBootPc0, pc);
  integ_sba_wr(NaHartCtrl0, 32'h2);
endtask

task automatic na_mgr_orphan_cmp();
  logic [31:0] v;
  integ_wait_word(IntegState, 32'd1, "first run");
  for (int unsigned b = 0; b < 4; b++) begin
    mem_agent.mem.write_byte(longint'(NaCmpA) + longint'(b), NaSbaMemData[8*b+:8]);
    mem_agent.mem.write_byte(longint'(NaCmpB) + longint'(b), NaSbaDevData[8*b+:8]);
  end
  na_cmp_code(NaCmpCodeA, NaCmpA, NaCmpMbox);
  na_cmp_code(NaCmpCodeB, NaCmpB, NaCmpMbox);
  // The SoC takes hart 0's uncached read of A and holds its R.
  mem_cfg.hold_r_id = 8'(NaCmpId);
  mem_cfg.hold_r    = 1'b1;
  na_release_hart0(NaCmpCodeA);
  for (int i = 0; i < 20000 && na_cmp_ars == 0; i++) @(posedge clk_core);
  na_expect("loads of A taken by the SoC before NDMRESET", na_cmp_ars, 1);
  dbg_wr(NaDbgCtrl, NaDbgNdm);
  repeat (10) @(posedge clk_core);
  dbg_wr(NaDbgCtrl, NaDbgNdmOff);
  na_fill_done();
  // Hart 0 again, now loading B with the same ID; the SoC answers A first, then B.
  na_release_hart0(NaCmpCodeB);
  for (int i = 0; i < 20000 && na_cmp_ars < 2; i++) @(posedge clk_core);
  na_expect("loads taken by the SoC", na_cmp_ars, 2);
  mem_cfg.hold_r = 1'b0;
  for (int i = 0; i < 200; i++) begin
    integ_sba_rd(NaCmpMbox, v);
    if (v != 32'h0) break;
    repeat (20) @(posedge clk_core);
  end
  na_expect("word the load of B returned to hart 0", v, NaSbaDevData);
  integ_sba_wr(NaHartCtrl0, 32'h1);
  na_finish();
endtask

// top_rst_sub_edge, before the boot load: three resets on rst_core_ni, each followed by a read
// of ID and a write of DOORBELL presented from the k-th edge after the release.
task automatic ndm_axi_pre_boot();
  idscp_axi_txn rd;
  idscp_axi_txn wr;
  if (test_name != "top_rst_sub_edge") return;
  na_on   = 1'b1;
  na_name = test_name;
  for (int unsigned k = 1; k <= 3; k++) begin
    @(posedge clk_core);
    rst_core_n = 1'b0;
    repeat (10) @(posedge clk_core);
    na_first_aw = 0;
    na_first_w  = 0;
    na_first_ar = 0;
    rst_core_n  = 1'b1;
    repeat (k - 1) @(posedge clk_core);
    rd = sub_agent.single(1'b0, 64'(NaSysctrlId), '0, '0);
    wr = sub_agent.single(1'b1, 64'(NaDoorbell), 64'h1, 8'h0F);
    rd.id = 8'h5;
    wr.id = 8'h6;
    sub_agent.driver.seq_mbx.put(rd);
    sub_agent.driver.seq_mbx.put(wr);
    na_wait_txn(rd, 4000, $sformatf("read of ID from edge %0d after the release", k));
    na_wait_txn(wr, 4000, $sformatf("DOORBELL write from edge %0d after the release", k));
    if (rd.done && !rd.aborted) begin
      na_expect("RRESP of the read of ID", 32'(rd.resp[0]), 32'h0);
      na_expect("RDATA of the read of ID", rd.data[0][31:0], NaIdValue);
    end
    if (wr.done && !wr.aborted) na_expect("BRESP of the DOORBELL write", 32'(wr.resp[0]), 32'h0);
    repeat (4) @(posedge clk_core);
    na_expect($sformatf("doorbell_o after the write from edge %0d", k), 32'(doorbell), 32'h1);
    na_wait_answered(100, $sformatf("round %0d", k));
    // Integration guide: wready not before the fourth edge, awready and arready not before the
    // eighth (the complex's release), counted from the first edge with rst_core_ni high.
    idscp_dv_report::info(na_name, $sformatf(
                          "round %0d: first high at edge %0d (awready), %0d (wready), %0d (arready)",
                          k,
                          na_first_aw,
                          na_first_w,
                          na_first_ar
                          ));
    checks++;
    if (na_first_w < 4 || na_first_aw < 7 || na_first_ar < 7) begin
      na_fail("a ready output was high before the integration guide allows");
    end
  end
  // A last reset, so that the boot load follows a release of its own.
  @(posedge clk_core);
  rst_core_n = 1'b0;
  repeat (10) @(posedge clk_core);
  rst_core_n = 1'b1;
  repeat (5) @(posedge clk_core);
  na_done = 1'b1;
endtask

initial begin
  wait (apb_agent != null && running);
  if (test_name inside {"top_ndm_sub_hold", "top_ndm_sub_cut", "top_ndm_mgr_orphan",
                        "top_ndm_mgr_orphan_cmp"}) begin
    na_on   = 1'b1;
    na_name = test_name;
    wait (ctrl_fetch_en);
    repeat (20) @(posedge clk_core);
    if (test_name == "top_ndm_sub_hold") na_sub_hold();
    else if (test_name == "top_ndm_sub_cut") na_sub_cut();
    else if (test_name == "top_ndm_mgr_orphan") na_mgr_orphan();
    else na_mgr_orphan_cmp();
  end
end

function automatic void ndm_axi_end_checks();
  if (!na_on) return;
  checks++;
  if (!na_done) na_fail("the sequence did not complete before the end");
  checks++;
  if (na_open() != 0) na_fail($sformatf("%0d accepted s_axi transfers never answered", na_open()));
endfunction
