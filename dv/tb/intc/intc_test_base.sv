// Base of the interrupt controller tests: register accesses through the driver (each waits
// for its checked answer), configuration of sources and contexts, claims and completions by
// a context's own hart, and sources raised through the interrupt agent.
class intc_test_base extends idscp_dv_test;

  localparam bit [14:0] OffPendLo = 15'h100;
  localparam bit [14:0] OffPendHi = 15'h104;
  localparam bit [14:0] OffTrigLo = 15'h108;
  localparam bit [14:0] OffTrigHi = 15'h10C;
  localparam bit [14:0] OffMtimeLo = 15'h4000;
  localparam bit [14:0] OffMtimeHi = 15'h4004;

  intc_env           env_i;
  intc_model         model;
  virtual tb_intc_if vif;
  int unsigned       ns;
  int unsigned       nh;
  int unsigned       nc;

  function new(string name, intc_env env_i);
    super.new(name);
    this.env_i = env_i;
    this.env   = env_i;
    model      = env_i.model;
    vif        = env_i.vif;
    ns         = env_i.ns;
    nh         = env_i.nh;
    nc         = env_i.nc;
  endfunction

  function bit [14:0] ctx_off(int unsigned c, int unsigned r);
    return 15'h1000 + 15'(c * 256) + 15'(4 * r);
  endfunction

  function bit [14:0] tmr_off(int unsigned c, int unsigned r);
    return 15'h4100 + 15'(c * 16) + 15'(4 * r);
  endfunction

  function idscp_pkg::idscp_src_kind_e own_kind(int unsigned c);
    return (c == 0) ? idscp_pkg::SrcCtrl : idscp_pkg::SrcHart;
  endfunction

  function bit [1:0] own_hart(int unsigned c);
    return (c == 0) ? 2'd0 : 2'(c - 1);
  endfunction

  task wait_cycles(int unsigned n);
    repeat (n) @(posedge vif.clk_i);
  endtask

  task access (idscp_pkg::idscp_src_kind_e kind, bit [1:0] hart, bit [14:0] off, bit we,
               bit [31:0] wdata, output idscp_reg_txn t, input bit [3:0] be = 4'hF);
    t = new(kind, hart, 16'(off), we, wdata, be);
    env_i.reg_agent.access(t);
  endtask

  task rd(bit [14:0] off, output bit [31:0] v);
    idscp_reg_txn t;
    access (idscp_pkg::SrcCtrl, 2'd0, off, 1'b0, '0, t);
    v = t.rdata;
  endtask

  task wr(bit [14:0] off, bit [31:0] v);
    idscp_reg_txn t;
    access (idscp_pkg::SrcCtrl, 2'd0, off, 1'b1, v, t);
    void'(check(!t.err, $sformatf("write %04h = %08h answered with err", off, v)));
  endtask

  task set_prio(int unsigned s, int unsigned p);
    wr(15'(4 * s), 32'(p));
  endtask

  task enable(int unsigned c, bit [63:0] m);
    wr(ctx_off(c, 0), m[31:0]);
    if (ns > 32) wr(ctx_off(c, 1), m[63:32]);
  endtask

  task thresh(int unsigned c, int unsigned t);
    wr(ctx_off(c, 2), 32'(t));
  endtask

  task set_trigger(bit [63:0] m);
    wr(OffTrigLo, m[31:0]);
    if (ns > 32) wr(OffTrigHi, m[63:32]);
    env_i.irq.driver.edge_mask = m;
  endtask

  // Claim by the context's own hart: returns the CLAIM word.
  task claim(int unsigned c, output bit [31:0] v);
    idscp_reg_txn t;
    access (own_kind(c), own_hart(c), ctx_off(c, 3), 1'b0, '0, t);
    void'(check(!t.err, $sformatf("claim of context %0d answered with err", c)));
    v = t.rdata;
  endtask

  task complete(int unsigned c, int unsigned id);
    idscp_reg_txn t;
    access (own_kind(c), own_hart(c), ctx_off(c, 3), 1'b1, 32'(id), t);
    void'(check(!t.err, $sformatf("completion by context %0d answered with err", c)));
  endtask

  // Raises source s through the agent: a level source until acknowledged, or an edge pulse.
  task raise(int unsigned s, int unsigned width = 2);
    idscp_dv_pkg::idscp_irq_txn t = new();
    t.src   = s;
    t.delay = 0;
    t.width = width;
    void'(env_i.irq.driver.seq_mbx.try_put(t));
  endtask

  // Acknowledges source s at the device (a level source drops its line).
  task ack(int unsigned s);
    env_i.ack_next[s] = 1'b1;
    wait_cycles(2);
  endtask

  task wait_meip(int unsigned c, bit v, string what);
    int unsigned guard = 0;
    while (vif.irq[c].meip !== v && guard < 100) begin
      wait_cycles(1);
      guard++;
    end
    void'(check(vif.irq[c].meip === v, $sformatf("%s: meip of context %0d not %0b", what, c, v)));
  endtask

endclass
