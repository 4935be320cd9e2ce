// Environment of the interrupt controller testbench: the interrupt agent (level and edge
// sources), sub-cycle pulses, the register-bus driver, one handler per context and the
// reference model. run() is the cycle engine: at each falling edge it checks the interrupt
// lines of every context against the model (meip, mtip, msip from flops; ferr and handover
// 0), lets the driver check the last answer and present the next access, runs the handlers
// (their acknowledgements go to the agent); 100 ps before the rising edge it samples the pins,
// the access and the hart resets and steps the model.
class intc_env extends idscp_dv_env;

  virtual tb_intc_if                   vif;
  virtual idscp_irq_if                 irq_vif;
  int unsigned                         ns;
  int unsigned                         nh;
  int unsigned                         nc;
  intc_model                           model;
  intc_reg_driver                      reg_drv;
  idscp_dv_pkg::idscp_irq_agent        irq;
  intc_glitch_driver                   glitch;
  intc_handler                         handler      [5];
  bit                                  handlers_on       = 1'b0;
  longint unsigned                     cyc               = 0;
  bit                           [63:0] ack_next          = '0;
  int unsigned                         meip_rise    [5];
  longint unsigned                     meip_rise_cyc[5];

  function new(string name, virtual tb_intc_if vif, virtual idscp_irq_if irq_vif, int unsigned ns,
               int unsigned nh);
    super.new(name);
    this.vif            = vif;
    this.irq_vif        = irq_vif;
    this.ns             = ns;
    this.nh             = nh;
    nc                  = nh + 1;
    model               = new("intc_model", ns, nh);
    reg_drv             = new("reg_drv", vif, model);
    irq                 = new("irq", irq_vif);
    irq.driver.wait_ack = 1'b0;
    glitch              = new(vif);
    for (int c = 0; c < int'(nc); c++) begin
      handler[c]   = new(vif, irq_vif, reg_drv, c);
      meip_rise[c] = 0;
    end
    add_agent(irq);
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
    start();
    forever begin
      @(negedge vif.clk_i);
      irq_vif.ack = ack_next;
      ack_next    = '0;
      if (vif.rst_n === 1'b1) begin
        check_outputs();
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
      in.req_valid = vif.req_valid;
      in.req       = vif.req;
      in.pins      = vif.pins;
      in.hart_rst  = vif.hart_rst;
      r            = model.step(in);
      reg_drv.accepted(cyc, r);
      cyc++;
    end
  endtask

endclass
