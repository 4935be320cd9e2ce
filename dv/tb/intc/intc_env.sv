// Environment of the interrupt controller testbench: the interrupt agent (level and edge
// sources), sub-cycle pulses, the register-bus agent, one handler per context and the
// reference model. run() is the cycle engine: at each falling edge it checks the interrupt
// lines of every context against the model (meip, mtip, msip from flops; ferr and handover
// 0) and req_ready against the model, lets the driver check the answer due in the cycle and
// present the next access (held until taken), runs the handlers (their acknowledgements go to
// the agent); 100 ps before the rising edge it samples the pins, the access taken and the
// hart resets and steps the model, which names the answer of the next cycle (one cycle after
// acceptance, three or five for a CLAIM read).
class intc_env extends idscp_dv_env;

  virtual tb_intc_if                   vif;
  virtual idscp_reg_if                 reg_vif;
  virtual idscp_irq_if                 irq_vif;
  int unsigned                         ns;
  int unsigned                         nh;
  int unsigned                         nc;
  intc_model                           model;
  idscp_reg_driver                     reg_drv;
  idscp_reg_agent                      reg_agent;
  idscp_dv_pkg::idscp_irq_agent        irq;
  intc_glitch_driver                   glitch;
  intc_handler                         handler      [5];
  bit                                  handlers_on       = 1'b0;
  longint unsigned                     cyc               = 0;
  bit                           [63:0] ack_next          = '0;
  int unsigned                         meip_rise    [5];
  longint unsigned                     meip_rise_cyc[5];

  function new(string name, virtual tb_intc_if vif, virtual idscp_reg_if reg_vif,
               virtual idscp_irq_if irq_vif, int unsigned ns, int unsigned nh);
    super.new(name);
    this.vif = vif;
    this.reg_vif = reg_vif;
    this.irq_vif = irq_vif;
    this.ns = ns;
    this.nh = nh;
    nc = nh + 1;
    model = new("intc_model", ns, nh);
    reg_drv =
        new("reg_drv", reg_vif, model, idscp_pkg::PeriphBase | 32'(idscp_pkg::PeriphIntcOffs));
    reg_drv.lat_min = idscp_reg_driver::LatUnknown;
    reg_drv.lat_max = idscp_reg_driver::LatUnknown;
    reg_agent = new("reg_agent", reg_vif, reg_drv);
    irq = new("irq", irq_vif);
    irq.driver.wait_ack = 1'b0;
    glitch = new(vif);
    for (int c = 0; c < int'(nc); c++) begin
      handler[c]   = new(vif, irq_vif, reg_drv, c);
      meip_rise[c] = 0;
    end
    add_agent(irq);
    add_agent(reg_agent);
    add_scoreboard(model);
  endfunction

  function void check_outputs();
    for (int c = 0; c < int'(nc); c++) begin
      void'(model.check(
          vif.irq[c].meip === model.meip(
              c
          ) && vif.irq[c].mtip === model.mtip[c] && vif.irq[c].msip === model.msip[c],
          $sformatf(
              "cycle %0d: context %0d meip/mtip/msip %0b%0b%0b, expected %0b%0b%0b",
              cyc,
              c,
              vif.irq[c].meip,
              vif.irq[c].mtip,
              vif.irq[c].msip,
              model.meip(
                  c
              ),
              model.mtip[c],
              model.msip[c])
      ));
      void'(model.check(
          {vif.irq[c].ferr, vif.irq[c].handover} === 2'b00,
          $sformatf(
              "cycle %0d: context %0d ferr or handover driven", cyc, c)
      ));
      if (vif.irq[c].meip === 1'b1 && !meip_q[c]) begin
        meip_rise[c]++;
        meip_rise_cyc[c] = cyc;
      end
      meip_q[c] = (vif.irq[c].meip === 1'b1);
    end
  endfunction

  bit [4:0] meip_q = '0;

  task run();
    intc_model::in_t  in;
    intc_model::rsp_t r;
    idscp_reg_txn     t;
    start();
    forever begin
      @(negedge vif.clk_i);
      irq_vif.ack = ack_next;
      ack_next    = '0;
      if (vif.rst_n === 1'b1) begin
        check_outputs();
        void'(model.check(
            reg_vif.req_ready === model.ready(),
            $sformatf(
                "cycle %0d: req_ready %0b, expected %0b", cyc, reg_vif.req_ready, model.ready())
        ));
        reg_drv.drive(cyc);
        if (handlers_on) begin
          for (int c = 0; c < int'(nc); c++) begin
            int a = handler[c].cycle();
            if (a >= 0) ack_next[a] = 1'b1;
          end
        end
      end
      #1150ps;
      // The reset is released between a falling edge and this point: the next rising edge
      // is the first the controller performs.
      if (vif.rst_n !== 1'b1) continue;
      in.req_valid = reg_vif.req_valid;
      in.req       = reg_vif.req;
      in.pins      = vif.pins;
      in.hart_rst  = vif.hart_rst;
      t            = reg_drv.handshake(cyc);
      r            = model.step(in);
      void'(model.check(
          r.accepted == (t != null),
          $sformatf(
              "cycle %0d: request taken %0b, the model takes it %0b", cyc, t != null, r.accepted)
      ));
      if (r.valid) begin
        void'(model.check(
            reg_drv.answer_next(
                cyc, r.err, r.rdata
            ) != null,
            $sformatf(
                "cycle %0d: answer of no access", cyc)
        ));
      end
      cyc++;
    end
  endtask

endclass
