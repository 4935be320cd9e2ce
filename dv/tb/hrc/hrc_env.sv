// Environment of the hart run controller testbench. One loop per cycle: at the rising edge it
// steps the reference model (hrc_model) with the inputs of the ending cycle; at the falling
// edge it compares every output of the controller (hart_ctrl, hart_cancel, the response) with
// the model, lets the hart stand-ins (hrc_hart_resp) drive their inputs, and presents the next
// queued register request for one cycle. access() queues a request and returns its response.
class hrc_env extends idscp_dv_env;

  typedef struct {
    bit              we;
    logic [11:0]     off;
    logic [31:0]     wdata;
    logic [3:0]      be;
    idscp_src_kind_e kind;
    logic [31:0]     rdata;
    bit              err;
    bit              done;
  } acc_t;

  virtual tb_hrc_if vif;
  hrc_model         model;
  hrc_hart_resp     resp                                                            [MaxHarts];
  int unsigned      num_harts;
  int unsigned      checks;
  longint unsigned  cycle;
  acc_t             queue                                                           [       $];
  int               cur_idx;  // response of the request presented in the last cycle
  acc_t             cur;
  bit               cur_valid;
  acc_t             last;

  function new(string name, virtual tb_hrc_if vif, int unsigned num_harts);
    super.new(name);
    this.vif       = vif;
    this.num_harts = num_harts;
    model          = new(num_harts);
    for (int h = 0; h < MaxHarts; h++) resp[h] = new(h);
    checks    = 0;
    cycle     = 0;
    cur_valid = 1'b0;
  endfunction

  function void chk(bit cond, string msg);
    checks++;
    if (!cond) idscp_dv_report::error(name, $sformatf("cycle %0d: %s", cycle, msg));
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
    chk(vif.req_ready, "req_ready low");
    chk(vif.rsp_valid == model.rsp_valid, "rsp_valid");
    if (model.rsp_valid) begin
      chk(vif.rsp.err == model.rsp_err, $sformatf(
          "response err %0d, model %0d", vif.rsp.err, model.rsp_err));
      chk(vif.rsp.rdata == model.rsp_rdata, $sformatf(
          "response rdata %08h, model %08h", vif.rsp.rdata, model.rsp_rdata));
    end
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
      model.step(vif.req_valid, vif.req, status, ic_idle, lsu_idle);
      @(negedge vif.clk_i);
      compare();
      if (cur_valid) begin
        cur.rdata = vif.rsp.rdata;
        cur.err   = vif.rsp.err;
        cur.done  = 1'b1;
        last      = cur;
        cur_valid = 1'b0;
      end
      for (int h = 0; h < num_harts; h++) resp[h].drive(vif);
      vif.req_valid = 1'b0;
      if (queue.size() != 0) begin
        cur              = queue.pop_front();
        cur_valid        = 1'b1;
        vif.req_valid    = 1'b1;
        vif.req.addr     = {16'h0200, PeriphHrcOffs[15:12], cur.off};
        vif.req.we       = cur.we;
        vif.req.be       = cur.be;
        vif.req.wdata    = cur.wdata;
        vif.req.src.kind = cur.kind;
        vif.req.src.hart = '0;
      end
    end
  endtask

  // One register access, answered by the controller one cycle after it is presented.
  task automatic access (bit we, logic [11:0] off, logic [31:0] wdata, output logic [31:0] rdata,
                         output bit err, input logic [3:0] be = 4'hF,
                         input idscp_src_kind_e kind = SrcCtrl);
    acc_t a;
    a.we    = we;
    a.off   = off;
    a.wdata = wdata;
    a.be    = be;
    a.kind  = kind;
    a.done  = 1'b0;
    queue.push_back(a);
    do @(negedge vif.clk_i); while (queue.size() != 0 || cur_valid);
    rdata = last.rdata;
    err   = last.err;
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
