// Base of the watchdog tests: register accesses through the driver (each waits for its checked
// answer), the control core's configuration, kick and status accesses, a hart's heartbeat,
// and waits counted in aon edges.
class wdt_test_base extends idscp_dv_test;

  localparam bit [11:0] OffCtrl = wdt_model::OffCtrl;
  localparam bit [11:0] OffTimeout = wdt_model::OffTimeout;
  localparam bit [11:0] OffSecond = wdt_model::OffSecond;
  localparam bit [11:0] OffKick = wdt_model::OffKick;
  localparam bit [11:0] OffStatus = wdt_model::OffStatus;
  localparam bit [11:0] OffCount = wdt_model::OffCount;
  localparam bit [11:0] OffWindow = wdt_model::OffWindow;
  localparam bit [11:0] OffBeat = wdt_model::OffBeat;
  localparam bit [31:0] KickKey = wdt_model::KickKey;
  localparam bit [31:0] CtrlEn = 32'h1;
  localparam bit [31:0] CtrlRstEn = 32'h100;
  localparam bit [31:0] CtrlWinEn = 32'h200;
  localparam bit [31:0] CtrlLock = 32'h1000;

  wdt_env           env_w;
  wdt_model         model;
  virtual tb_wdt_if vif;
  int unsigned      nh;

  function new(string name, wdt_env env_w);
    super.new(name);
    this.env_w = env_w;
    this.env   = env_w;
    model      = env_w.model;
    vif        = env_w.vif;
    nh         = env_w.nh;
  endfunction

  function bit [31:0] hart_en_bits(bit [3:0] m);
    return 32'(m & model.hmask) << 4;
  endfunction

  task wait_core(int unsigned n);
    repeat (n) @(posedge vif.clk_core_i);
  endtask

  task wait_aon(int unsigned n);
    int unsigned target = env_w.ae + n;
    while (env_w.ae < target) @(posedge vif.clk_aon_i);
  endtask

  // Waits until the model has passed aon edge e.
  task wait_aon_edge(int unsigned e);
    while (env_w.ae < e) @(posedge vif.clk_aon_i);
  endtask

  task access (idscp_pkg::idscp_src_kind_e kind, bit [1:0] hart, bit [11:0] off, bit we,
               bit [31:0] wdata, output wdt_cross_txn t, input bit [3:0] be = 4'hF,
               input int unsigned perform_edge = 0);
    t = new(kind, hart, off, we, wdata, be);
    t.perform_edge = perform_edge;
    env_w.reg_agent.access(t);
  endtask

  task rd(bit [11:0] off, output bit [31:0] v);
    wdt_cross_txn t;
    access (idscp_pkg::SrcCtrl, 2'd0, off, 1'b0, '0, t);
    v = t.rdata;
  endtask

  // A control-core write; returns the err bit of its answer.
  task wr(bit [11:0] off, bit [31:0] v, output bit err);
    wdt_cross_txn t;
    access (idscp_pkg::SrcCtrl, 2'd0, off, 1'b1, v, t);
    err = t.err;
  endtask

  task wr_ok(bit [11:0] off, bit [31:0] v);
    bit err;
    wr(off, v, err);
    void'(check(!err, $sformatf("write %03h = %08h answered with err", off, v)));
  endtask

  task kick(output wdt_cross_txn t, input int unsigned perform_edge = 0);
    access (idscp_pkg::SrcCtrl, 2'd0, OffKick, 1'b1, KickKey, t, 4'hF, perform_edge);
  endtask

  task beat(int unsigned h, output wdt_cross_txn t, input int unsigned perform_edge = 0);
    access (idscp_pkg::SrcHart, 2'(h), OffBeat + 12'(4 * h), 1'b1, 32'h1, t, 4'hF, perform_edge);
  endtask

  // Configuration of the first stage: timeout, second stage, window, then CTRL.
  task setup(bit [31:0] tmo, bit [31:0] sec, bit [31:0] ctrl);
    wr_ok(OffTimeout, tmo);
    wr_ok(OffSecond, sec);
    wr_ok(OffCtrl, ctrl);
  endtask

endclass
