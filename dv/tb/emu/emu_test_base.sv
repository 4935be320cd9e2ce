// Base of the error management unit tests: register accesses through the driver (waiting for
// the checked response), reads of a whole record, clearing banks, and directed events.
class emu_test_base extends idscp_dv_test;

  emu_env           env_e;
  virtual tb_emu_if vif;
  int unsigned      ni;
  int unsigned      nb;
  int unsigned      nh;
  localparam bit [11:0] OffStatus = 12'h000;
  localparam bit [11:0] OffIrqEn = 12'h004;
  localparam bit [11:0] OffIrqSt = 12'h008;
  localparam bit [11:0] OffCnt = 12'h040;
  localparam bit [11:0] OffThr = 12'h044;
  localparam bit [11:0] OffRec = 12'h100;
  localparam bit [11:0] OffInj = 12'h200;

  function new(string name, emu_env env_e);
    super.new(name);
    this.env_e = env_e;
    this.env   = env_e;
    vif        = env_e.vif;
    ni         = env_e.ni;
    nb         = env_e.nb;
    nh         = env_e.nh;
  endfunction

  task wait_cycles(int unsigned n);
    repeat (n) @(posedge vif.clk_i);
  endtask

  task access (idscp_pkg::idscp_src_kind_e kind, bit [11:0] off, bit we, bit [31:0] wdata,
               output idscp_reg_txn t, input longint unsigned at_cycle = 0);
    bit [1:0] h = 2'($urandom_range(3));
    t = new(kind, h, 16'(off), we, wdata);
    t.not_before = at_cycle;
    env_e.reg_agent.access(t);
  endtask

  task rd(bit [11:0] off, output bit [31:0] v);
    idscp_reg_txn t;
    access (($urandom_range(3) == 0) ? idscp_pkg::SrcDebug : idscp_pkg::SrcCtrl, off, 1'b0, '0, t);
    v = t.rdata;
  endtask

  task wr(bit [11:0] off, bit [31:0] v);
    idscp_reg_txn t;
    access (idscp_pkg::SrcCtrl, off, 1'b1, v, t);
    void'(check(!t.err, $sformatf("write %03h = %08h answered with err", off, v)));
  endtask

  // Reads record b: source word, address, syndrome, requester word, overflow count.
  task read_rec(int b, output bit [31:0] v[6]);
    for (int r = 0; r < 6; r++) rd(OffRec + 12'(32 * b + 4 * r), v[r]);
  endtask

  task clear_all();
    for (int b = 0; b < int'(nb); b++) wr(OffRec + 12'(32 * b + 24), 32'h1);
    wr(OffStatus, 32'h100);
    wr(OffIrqSt, 32'h1F);
  endtask

  // A directed event on input i, n cycles from now.
  function void event_at(int unsigned n, int i, idscp_pkg::idscp_err_src_e src,
                         idscp_pkg::idscp_err_sev_e sev);
    idscp_pkg::idscp_err_event_t e = env_e.ev_drv.rand_event(i);
    e.src = src;
    e.sev = sev;
    env_e.ev_drv.queue_event(32'(env_e.cyc) + n, i, e);
  endfunction

  // Waits until no hold and no candidate is pending (every event allocated or lost).
  task drain();
    int unsigned guard = 0;
    forever begin
      bit any = env_e.model.win_v;
      for (int i = 0; i < int'(ni); i++) if (env_e.model.hold[i].valid) any = 1'b1;
      if (!any) break;
      @(posedge vif.clk_i);
      guard++;
      if (guard > 1000) begin
        void'(check(1'b0, "holds never drained"));
        break;
      end
    end
    wait_cycles(4);
  endtask

endclass
