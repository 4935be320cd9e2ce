// Environment of the hart run controller testbench. One loop per cycle: at the rising edge it
// steps the reference model (hrc_model) with the inputs of the ending cycle and gives the
// access taken at that edge the model's answer; at the falling edge it compares every output
// of the controller (hart_ctrl, hart_cancel, req_ready) with the model, lets the hart
// stand-ins (hrc_hart_resp) drive their inputs, and runs the register-bus agent, which checks
// each answer one cycle after acceptance and presents the next queued request. access()
// queues a request and returns its answer.
class hrc_env extends idscp_dv_env;

  virtual tb_hrc_if    vif;
  virtual idscp_reg_if reg_vif;
  hrc_model            model;
  hrc_hart_resp        resp                                               [MaxHarts];
  idscp_dv_scoreboard  sb;
  idscp_reg_driver     reg_drv;
  idscp_reg_agent      reg_agent;
  int unsigned         num_harts;
  longint unsigned     cycle;
  idscp_reg_txn        taken;  // accepted at the edge that ends the cycle

  function new(string name, virtual tb_hrc_if vif, virtual idscp_reg_if reg_vif,
               int unsigned num_harts);
    super.new(name);
    this.vif       = vif;
    this.reg_vif   = reg_vif;
    this.num_harts = num_harts;
    model          = new(num_harts);
    for (int h = 0; h < MaxHarts; h++) resp[h] = new(h);
    sb                   = new(name);
    reg_drv              = new("reg_drv", reg_vif, sb, PeriphBase | 32'(PeriphHrcOffs));
    reg_drv.idle_pct     = 0;
    reg_drv.always_ready = 1'b1;
    reg_agent            = new("reg_agent", reg_vif, reg_drv);
    add_agent(reg_agent);
    add_scoreboard(sb);
    cycle = 0;
  endfunction

  function void chk(bit cond, string msg);
    void'(sb.check(cond, $sformatf("cycle %0d: %s", cycle, msg)));
  endfunction

  function void compare();
    for (int h = 0; h < num_harts; h++) begin
      chk(vif.hart_ctrl[h].rst_req == model.out_rst(h), $sformatf("hart %0d rst_req", h));
      chk(vif.hart_ctrl[h].quiesce_req == model.out_quiesce(h), $sformatf("hart %0d quiesce_req", h
          ));
      chk(vif.hart_ctrl[h].fetch_en == model.out_fetch_en(h), $sformatf("hart %0d fetch_en", h));
      chk(vif.hart_ctrl[h].boot_pc == model.out_boot_pc(h), $sformatf(
          "hart %0d boot_pc %08h, model %08h", h, vif.hart_ctrl[h].boot_pc, model.out_boot_pc(h)));
      chk(vif.hart_cancel[h] == model.out_rst(h), $sformatf("hart %0d hart_cancel", h));
    end
    chk(reg_vif.req_ready === 1'b1, "req_ready low");
  endfunction

  virtual task run();
    idscp_hart_status_t status  [MaxHarts];
    bit                 ic_idle [MaxHarts];
    bit                 lsu_idle[MaxHarts];
    forever begin
      @(posedge vif.clk_i);
      if (!vif.rst_n) begin
        model.reset();
        continue;
      end
      cycle++;
      for (int h = 0; h < MaxHarts; h++) begin
        status[h]   = vif.hart_status[h];
        ic_idle[h]  = vif.ic_idle[h];
        lsu_idle[h] = vif.lsu_idle[h];
      end
      model.step(reg_vif.req_valid, reg_vif.req, status, ic_idle, lsu_idle);
      if (taken != null) taken.expect_answer(model.rsp_err, model.rsp_rdata);
      taken = null;
      @(negedge vif.clk_i);
      compare();
      for (int h = 0; h < num_harts; h++) resp[h].drive(vif);
      reg_drv.drive(cycle);
      #1;
      taken = reg_drv.handshake(cycle);
    end
  endtask

  // One register access, answered by the controller one cycle after it is presented.
  task automatic access (bit we, logic [11:0] off, logic [31:0] wdata, output logic [31:0] rdata,
                         output bit err, input logic [3:0] be = 4'hF,
                         input idscp_src_kind_e kind = SrcCtrl);
    idscp_reg_txn t = new(kind, 2'd0, 16'(off), we, wdata, be);
    reg_agent.access(t);
    rdata = t.rdata;
    err   = t.err;
  endtask

  task automatic wr(logic [11:0] off, logic [31:0] wdata);
    logic [31:0] d;
    bit          e;
    access (1'b1, off, wdata, d, e);
    chk(!e, $sformatf("write of %03h answered err", off));
  endtask

  task automatic rd(logic [11:0] off, output logic [31:0] rdata);
    bit e;
    access (1'b0, off, '0, rdata, e);
    chk(!e, $sformatf("read of %03h answered err", off));
  endtask

  // Waits until the hart's restart sequence is in the state (HART_STATUS.STATE), reading it.
  task automatic wait_state(int unsigned h, int unsigned state, int unsigned max_reads);
    logic [31:0] v;
    int unsigned n;
    n = 0;
    do begin
      rd(12'(16 * h + 8), v);
      n++;
    end while ((32'(v[5:4]) != state) && (n < max_reads));
    chk(32'(v[5:4]) == state, $sformatf("hart %0d: STATE %0d, expected %0d", h, v[5:4], state));
  endtask

endclass
