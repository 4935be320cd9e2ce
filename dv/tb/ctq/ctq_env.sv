// Environment of the context transfer queue testbench: the register-bus agent (every requester
// kind, picked at random among those waiting; each answer one cycle after acceptance), the TCM
// responder, one debug-port hart model per compute hart, the hart-reset driver, the injection
// input (driven as the error management unit does: arm held until inj_done, then dropped),
// the reference model and the error-event scoreboard. run() is the one cycle engine: at each
// falling edge it checks the outputs of the cycle against the model (responses, hand-over
// interrupts, loader requests, error events), lets every component drive its inputs, and
// after they settle steps the model with the inputs of the cycle.
class ctq_env extends idscp_dv_env;

  virtual tb_ctq_if                 vif;
  virtual idscp_reg_if              reg_vif;
  int unsigned                      nh;
  int unsigned                      ne;
  ctq_model                         model;
  idscp_reg_driver                  reg_drv;
  idscp_reg_agent                   reg_agent;
  ctq_tcm_responder                 tcm;
  ctq_hart_model                    harts        [4];
  ctq_rst_driver                    rst;
  idscp_err_scoreboard              err_sb;
  idscp_pkg::idscp_err_inj_t        inj_cur           = '0;
  int unsigned                      inj_dones         = 0;
  longint unsigned                  cyc               = 0;
  int unsigned                      vote_events       = 0;
  int                               force_entry       = -2;  // syndrome expected by a force test
  // Upset request for the testbench module's force block
  bit                               force_req         = 1'b0;
  int                               force_target;
  int unsigned                      force_copy;
  bit                        [31:0] force_mask;
  // Cycle of the latest rise of each hart's halt_req and resume_req
  longint unsigned                  halt_rise    [4];
  longint unsigned                  res_rise     [4];
  bit                               halt_last    [4];
  bit                               res_last     [4];

  function new(string name, virtual tb_ctq_if vif, virtual idscp_reg_if reg_vif, int unsigned nh,
               int unsigned ne);
    super.new(name);
    this.vif = vif;
    this.reg_vif = reg_vif;
    this.nh = nh;
    this.ne = ne;
    model = new("ctq_model", nh, ne);
    err_sb = new("err_sb");
    reg_drv = new("reg_drv", reg_vif, model, idscp_pkg::PeriphBase | 32'(idscp_pkg::PeriphCtqOffs));
    reg_drv.interleave = 1'b1;
    reg_drv.always_ready = 1'b1;
    reg_agent = new("reg_agent", reg_vif, reg_drv);
    tcm = new("tcm", vif, model);
    rst = new("rst", vif);
    for (int h = 0; h < 4; h++) harts[h] = new($sformatf("hart%0d", h), vif, h, model);
    add_agent(reg_agent);
    add_scoreboard(model);
    add_scoreboard(err_sb);
  endfunction

  function void arm_inj(bit [6:0] bit_a, bit [6:0] bit_b, bit double_err);
    inj_cur = '{arm: 1'b1, double_err: double_err, bit_a: bit_a, bit_b: bit_b};
  endfunction

  function void check_outputs();
    for (int h = 0; h < int'(nh); h++) begin
      idscp_pkg::idscp_dbg_req_t q = vif.dbg_req[h];
      bit exp_halt = model.ld[h] inside {ctq_model::LdHalt, ctq_model::LdWrite,
                                          ctq_model::LdHeld, ctq_model::LdCancel};
      bit exp_res = model.ld[h] inside {ctq_model::LdResume, ctq_model::LdRelease};
      if (q.halt_req === 1'b1 && !halt_last[h]) halt_rise[h] = cyc;
      if (q.resume_req === 1'b1 && !res_last[h]) res_rise[h] = cyc;
      halt_last[h] = (q.halt_req === 1'b1);
      res_last[h]  = (q.resume_req === 1'b1);
      void'(model.check(
          vif.irq[h] === idscp_pkg::idscp_irq_t'({4'b0, model.pending[h]}),
          $sformatf(
              "cycle %0d hart %0d: irq %05b, expected handover %0b",
              cyc,
              h,
              vif.irq[h],
              model.pending[h])
      ));
      void'(model.check(
          q.halt_req === exp_halt && q.resume_req === exp_res && q.reg_req === model.lreq[h],
          $sformatf(
              {
                "cycle %0d hart %0d: halt_req %0b resume_req %0b reg_req %0b, expected ",
                "%0b %0b %0b (loader state %s)"
              },
              cyc,
              h,
              q.halt_req,
              q.resume_req,
              q.reg_req,
              exp_halt,
              exp_res,
              model.lreq[h],
              model.ld[h].name())
      ));
      if (model.lreq[h] && q.reg_req === 1'b1) begin
        void'(model.check(
            q.reg_we === 1'b1 && q.reg_addr === model.laddr[h] && q.reg_wdata === model.lwdata[h],
            $sformatf(
                "cycle %0d hart %0d: reg write %0d = %08h, expected %0d = %08h",
                cyc,
                h,
                q.reg_addr,
                q.reg_wdata,
                model.laddr[h],
                model.lwdata[h])
        ));
      end
    end
  endfunction

  function void observe_err();
    idscp_pkg::idscp_err_event_t e = vif.err;
    if (e.valid !== 1'b1) begin
      err_sb.observe('0);
      return;
    end
    err_sb.observe(e);
    if (e.src == idscp_pkg::ErrSrcCtqVoter) begin
      vote_events++;
      model.note_vote_event();
      if (force_entry == -2) begin
        void'(model.check(
            32'(e.syndrome) < ne,
            $sformatf(
                "cycle %0d: voter event syndrome %0d, expected an entry index", cyc, e.syndrome)
        ));
      end else begin
        void'(model.check(
            int'(e.syndrome) == force_entry,
            $sformatf(
                "cycle %0d: voter event syndrome %02h, expected %02h",
                cyc,
                e.syndrome,
                8'(force_entry))
        ));
      end
    end
  endfunction

  function void expect_vote(string what);
    idscp_err_expect x;
    x = err_sb.expect_event(
        idscp_pkg::ErrSrcCtqVoter,
        idscp_pkg::SevCorrectable,
        40'(idscp_pkg::PeriphBase | 32'(idscp_pkg::PeriphCtqOffs)),
        4,
        what
    );
    x.check_requester = 1'b1;
    x.requester = '{kind: idscp_pkg::SrcCtrl, hart: 2'd0};
    model.vote_dc_until = model.cycle + 5;
  endfunction

  task run();
    ctq_model::cyc_in_t in;
    ctq_model::rsp_t r;
    idscp_reg_txn t;
    forever begin
      @(negedge vif.clk_i);
      if (vif.rst_n !== 1'b1) continue;
      if (idscp_dv_report::verbose) begin
        idscp_dv_report::debug(name, $sformatf(
                               "cycle %0d at the falling edge: irq0 %0b irq1 %0b",
                               cyc,
                               vif.irq[0].handover,
                               vif.irq[1].handover
                               ));
      end
      check_outputs();
      observe_err();
      err_sb.tick();
      rst.drive();
      for (int h = 0; h < 4; h++) begin
        if (h < int'(nh)) harts[h].drive(cyc);
        else vif.dbg_rsp[h] = '0;
      end
      tcm.drive(cyc);
      reg_drv.drive(cyc);
      vif.inj = inj_cur;
      #1;
      in.reg_valid = reg_vif.req_valid;
      in.reg_req = reg_vif.req;
      in.src_acc = tcm.sample(cyc, in.src_addr);
      in.src_rsp_valid = vif.src_rsp_valid;
      in.src_rsp = vif.src_rsp;
      for (int h = 0; h < 4; h++) begin
        in.halted[h]   = vif.dbg_rsp[h].halted;
        in.reg_ack[h]  = vif.dbg_rsp[h].reg_ack;
        in.hart_rst[h] = vif.hart_rst[h];
      end
      in.inj = vif.inj;
      if (idscp_dv_report::verbose) begin
        idscp_dv_report::debug(name, $sformatf(
                               {
                                 "cycle %0d: busy %0b pushed %0d/%0d level %0d pending %04b ",
                                 "fired %04b irq0 %0b src acc %0b rsp %0b reg %0b %03h ",
                                 "ld %s %s dest %04b aborted %04b popped %04b held %04b rst %0b%0b"
                               },
                               cyc,
                               model.busy,
                               model.pushed,
                               model.count,
                               model.level,
                               model.pending,
                               model.fired,
                               vif.irq[0].handover,
                               in.src_acc,
                               in.src_rsp_valid,
                               in.reg_valid,
                               in.reg_req.addr[11:0],
                               model.ld[0].name(),
                               model.ld[1].name(),
                               model.dest,
                               model.aborted,
                               model.popped,
                               model.held,
                               in.hart_rst[0],
                               in.hart_rst[1]
                               ));
      end
      t = reg_drv.handshake(cyc);
      r = model.step(in);
      if (t != null) t.expect_answer(r.err, r.rdata, r.dc);
      void'(model.check(
          vif.inj_done === model.exp_inj_done,
          $sformatf(
              "cycle %0d: inj_done %0b, expected %0b", cyc, vif.inj_done, model.exp_inj_done)
      ));
      if (vif.inj_done === 1'b1) begin
        inj_cur.arm = 1'b0;
        inj_dones++;
      end
      if (model.exp_vote_event) expect_vote($sformatf("injection at cycle %0d", cyc));
      cyc++;
    end
  endtask

endclass
