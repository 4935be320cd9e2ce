// Environment of the error management unit testbench: the event driver on every input, the
// register-bus agent (one request a cycle at most, each answer one cycle after acceptance),
// the injection owners, and the reference model. run() is the cycle
// engine: at each falling edge it checks the outputs of the cycle (ferr and the other
// interrupt fields, the SoC outputs, every injection output) against the model, lets the
// drivers drive the inputs of the cycle and, after they settle, steps the model with them.
class emu_env extends idscp_dv_env;

  virtual tb_emu_if    vif;
  virtual idscp_reg_if reg_vif;
  int unsigned         ni;
  int unsigned         nb;
  int unsigned         nh;
  emu_model            model;
  idscp_reg_driver     reg_drv;
  idscp_reg_agent      reg_agent;
  emu_event_driver     ev_drv;
  emu_inj_responder    inj_rsp;
  longint unsigned     cyc        = 0;
  // Cycle of the first ferr, SoC output and record after a marked event (latency test)
  longint unsigned     ferr_rise  = 0;
  bit                  ferr_last  = 1'b0;

  function new(string name, virtual tb_emu_if vif, virtual idscp_reg_if reg_vif, int unsigned ni,
               int unsigned nb, int unsigned nh);
    super.new(name);
    this.vif = vif;
    this.reg_vif = reg_vif;
    this.ni = ni;
    this.nb = nb;
    this.nh = nh;
    model = new("emu_model", ni, nb, nh);
    reg_drv = new("reg_drv", reg_vif, model, idscp_pkg::PeriphBase | 32'(idscp_pkg::PeriphEmuOffs));
    reg_drv.always_ready = 1'b1;
    reg_agent = new("reg_agent", reg_vif, reg_drv);
    ev_drv = new("ev_drv", vif, ni, nh);
    inj_rsp = new("inj_rsp", vif);
    add_agent(reg_agent);
    add_scoreboard(model);
  endfunction

  function void check_outputs();
    bit f = model.ferr();
    if (!model.ferr_dc()) begin
      void'(model.check(
          vif.irq.ferr === f,
          $sformatf(
              "cycle %0d: ferr %0b, expected %0b (IRQ_STATUS %05b, IRQ_ENABLE %05b)",
              cyc,
              vif.irq.ferr,
              f,
              model.irq_st,
              model.irq_en)
      ));
    end
    void'(model.check(
        {vif.irq.meip, vif.irq.mtip, vif.irq.msip, vif.irq.handover} === 4'b0,
        $sformatf(
            "cycle %0d: interrupt fields other than ferr driven", cyc)
    ));
    void'(model.check(
        vif.err_unc === model.unc_q && vif.err_fatal === model.fatal_q,
        $sformatf(
            "cycle %0d: uncorrectable %0b fatal %0b, expected %0b %0b",
            cyc,
            vif.err_unc,
            vif.err_fatal,
            model.unc_q,
            model.fatal_q)
    ));
    for (int k = 0; k < idscp_pkg::NumInj; k++) begin
      void'(model.check(
          vif.inj[k] === model.inj[k],
          $sformatf(
              "cycle %0d: inj_o[%0d] %04h, expected %04h", cyc, k, vif.inj[k], model.inj[k])
      ));
    end
    if (vif.irq.ferr === 1'b1 && !ferr_last) ferr_rise = cyc;
    ferr_last = (vif.irq.ferr === 1'b1);
  endfunction

  task run();
    emu_model::cyc_in_t in;
    emu_model::rsp_t r;
    idscp_reg_txn t;
    forever begin
      @(negedge vif.clk_i);
      if (vif.rst_n !== 1'b1) continue;
      check_outputs();
      ev_drv.drive(cyc, model.group_of);
      inj_rsp.drive();
      reg_drv.drive(cyc);
      #1;
      in.reg_valid = reg_vif.req_valid;
      in.reg_req   = reg_vif.req;
      for (int i = 0; i < 48; i++) in.ev[i] = (i < int'(ni)) ? vif.err[i] : '0;
      for (int k = 0; k < idscp_pkg::NumInj; k++) in.inj_done[k] = vif.inj_done[k];
      t = reg_drv.handshake(cyc);
      r = model.step(in);
      if (t != null) t.expect_answer(r.err, r.rdata, r.dc);
      cyc++;
    end
  endtask

endclass
