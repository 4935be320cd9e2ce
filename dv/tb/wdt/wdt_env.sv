// Environment of the watchdog testbench: the register-bus agent (with the watchdog's crossing
// driver) and the reference model, with one engine per clock. run_aon(): 100 ps after every
// clk_aon rising edge the model performs the access of that edge and steps its counters; the
// access the always-on side performed on the edge (its acknowledge rose) must be that access,
// with the word the access makes, and no access may be performed on any other edge; 1 ns
// after the edge sys_reset_req_o is checked. run_core():
// at every clk_core rising edge it records the model's status (what the aon flops hold at that
// edge); 100 ps later it checks the synchronized status against that record with the page's
// two to three core edges, irq_o.ferr and the per-hart and stage events against the
// synchronized status of the cycle before, and runs the register driver; 100 ps before the
// next core edge the driver notes the access that edge accepts.
class wdt_env extends idscp_dv_env;

  localparam int unsigned Hist = 4;

  virtual tb_wdt_if vif;
  virtual idscp_reg_if reg_vif;
  int unsigned nh;
  wdt_model model;
  wdt_aon_clock aon_clk;
  wdt_cross_driver reg_drv;
  idscp_reg_agent reg_agent;
  longint unsigned kc = 0;  // clk_core rising edges
  int unsigned ae = 0;  // clk_aon rising edges
  // Model status at the last core edges: [0] the latest
  bit [3:0] hist_hto[Hist];
  bit hist_s1[Hist];
  // Synchronized outputs seen in the last two cycles: [0] this cycle
  bit [3:0] seen_hto[2];
  bit seen_s1[2];
  bit [3:0] prev_hto = '0;  // synchronized outputs two cycles ago
  bit prev_s1 = 1'b0;
  int unsigned n_ferr_rise = 0;
  int unsigned n_hart_ev = 0;
  int unsigned n_stage1_ev = 0;
  bit ferr_q = 1'b0;
  bit check_on = 1'b1;
  bit in_core_rst = 1'b1;
  int unsigned rst_cycles = 0;  // core cycles since the core reset was released
  int unsigned n_ferr_fall_checks = 0;

  function new(string name, virtual tb_wdt_if vif, virtual idscp_reg_if reg_vif, int unsigned nh,
               wdt_aon_clock aon_clk);
    super.new(name);
    this.vif     = vif;
    this.reg_vif = reg_vif;
    this.nh      = nh;
    this.aon_clk = aon_clk;
    model        = new("wdt_model", nh);
    reg_drv      = new("reg_drv", reg_vif, vif, model, aon_clk);
    reg_agent    = new("reg_agent", reg_vif, reg_drv);
    add_agent(reg_agent);
    add_scoreboard(model);
    for (int i = 0; i < int'(Hist); i++) begin
      hist_hto[i] = '0;
      hist_s1[i]  = 1'b0;
    end
    for (int i = 0; i < 2; i++) begin
      seen_hto[i] = '0;
      seen_s1[i]  = 1'b0;
    end
  endfunction

  function bit in_hist2(bit v, bit a, bit b);
    return (v == a) || (v == b);
  endfunction

  function void check_core();
    bit [3:0] hto_o = '0;
    bit       s1_o = (vif.stage1 === 1'b1);
    bit       exp_ferr;
    for (int h = 0; h < int'(nh); h++) begin
      hto_o[h] = (vif.hart_timeout[h] === 1'b1);
      void'(model.check(
          vif.hart_timeout[h] !== 1'bx, $sformatf("cycle %0d: hart_timeout_o[%0d] unknown", kc, h)
      ));
      // Output after edge k: the aon flop as sampled at edge k-1 or k-2
      void'(model.check(
          // Just after a core reset the synchronizer still holds its reset value
          in_hist2(
              hto_o[h], hist_hto[1][h], hist_hto[2][h]
          ) || (rst_cycles <= 2 && !hto_o[h]),
          $sformatf(
              "cycle %0d: hart_timeout_o[%0d] %0b, expected %0b or %0b",
              kc,
              h,
              hto_o[h],
              hist_hto[1][h],
              hist_hto[2][h])
      ));
    end
    void'(model.check(
        in_hist2(
            s1_o, hist_s1[1], hist_s1[2]
        ) || (rst_cycles <= 2 && !s1_o),
        $sformatf(
            "cycle %0d: stage1_o %0b, expected %0b or %0b", kc, s1_o, hist_s1[1], hist_s1[2])
    ));
    seen_hto[1] = seen_hto[0];
    seen_s1[1]  = seen_s1[0];
    seen_hto[0] = hto_o;
    seen_s1[0]  = s1_o;
    // ferr: the OR of the synchronized status one cycle later
    exp_ferr    = (seen_hto[1] != 0) || seen_s1[1];
    void'(model.check(
        vif.irq.ferr === exp_ferr,
        $sformatf(
            "cycle %0d: irq_o.ferr %0b, expected %0b", kc, vif.irq.ferr, exp_ferr)
    ));
    void'(model.check(
        {vif.irq.meip, vif.irq.mtip, vif.irq.msip, vif.irq.handover} === 4'b0,
        $sformatf(
            "cycle %0d: irq_o fields other than ferr driven", kc)
    ));
    // ferr falls within one core cycle after the answer of the write that cleared the last
    // status bit (unless a new expiry came meanwhile)
    if (reg_drv.clear_rsp_cycle != 0 && kc == reg_drv.clear_rsp_cycle + 1 &&
        hist_hto[0] == 0 && !hist_s1[0]) begin
      n_ferr_fall_checks++;
      void'(model.check(
          vif.irq.ferr === 1'b0,
          $sformatf(
              "cycle %0d: ferr still high one cycle after the status was cleared", kc)
      ));
    end
    if (vif.irq.ferr === 1'b1 && !ferr_q) n_ferr_rise++;
    ferr_q = (vif.irq.ferr === 1'b1);
    // Events: one cycle after the synchronized bit rises
    for (int h = 0; h < int'(nh); h++) begin
      bit exp_v = seen_hto[1][h] && !prev_hto[h];
      void'(model.check(
          vif.err[h].valid === exp_v,
          $sformatf(
              "cycle %0d: err_o[%0d] valid %0b, expected %0b", kc, h, vif.err[h].valid, exp_v)
      ));
      if (vif.err[h].valid === 1'b1) begin
        n_hart_ev++;
        void'(model.check(
            vif.err[h].src == idscp_pkg::ErrSrcWatchdog &&
            vif.err[h].sev == idscp_pkg::SevUncorrectable &&
            vif.err[h].addr == ev_addr(
                32'h20 | 32'(4 * h)
            ) && vif.err[h].syndrome == 8'(h) && vif.err[h].requester.kind == idscp_pkg::SrcHart &&
                vif.err[h].requester.hart == 2'(h),
            $sformatf(
                "cycle %0d: err_o[%0d] src %0d sev %0d addr %010h syndrome %02h req %0d/%0d",
                kc,
                h,
                vif.err[h].src,
                vif.err[h].sev,
                vif.err[h].addr,
                vif.err[h].syndrome,
                vif.err[h].requester.kind,
                vif.err[h].requester.hart)
        ));
      end
    end
    begin
      bit exp_v = seen_s1[1] && !prev_s1;
      void'(model.check(
          vif.err_stage1.valid === exp_v,
          $sformatf(
              "cycle %0d: err_stage1_o valid %0b, expected %0b", kc, vif.err_stage1.valid, exp_v)
      ));
      if (vif.err_stage1.valid === 1'b1) begin
        n_stage1_ev++;
        void'(model.check(
            vif.err_stage1.src == idscp_pkg::ErrSrcWatchdog &&
            vif.err_stage1.sev == idscp_pkg::SevFatal &&
            vif.err_stage1.addr == ev_addr(
                32'h10
            ) && vif.err_stage1.syndrome == 8'h80 && vif.err_stage1.requester.kind ==
                idscp_pkg::SrcCtrl && vif.err_stage1.requester.hart == 2'd0,
            $sformatf(
                "cycle %0d: err_stage1_o src %0d sev %0d addr %010h syndrome %02h req %0d/%0d",
                kc,
                vif.err_stage1.src,
                vif.err_stage1.sev,
                vif.err_stage1.addr,
                vif.err_stage1.syndrome,
                vif.err_stage1.requester.kind,
                vif.err_stage1.requester.hart)
        ));
      end
    end
    prev_hto = seen_hto[1];
    prev_s1  = seen_s1[1];
  endfunction

  function bit [idscp_pkg::PhysAddrW-1:0] ev_addr(bit [31:0] off);
    bit [31:0] a = base() | off;
    return idscp_pkg::PhysAddrW'(a);
  endfunction

  function bit [31:0] base();
    return idscp_pkg::PeriphBase | 32'(idscp_pkg::PeriphWdtOffs);
  endfunction

  int unsigned n_performed = 0;  // accesses the always-on side performed

  // On the aon edge ae, 100 ps after it: the access it performed (the request handshake's
  // acknowledge rose), checked against the model's access of the edge.
  function wdt_cross_txn aon_performed(bit perf);
    wdt_cross_txn op = reg_drv.aon_op(ae, perf);
    if (perf) begin
      n_performed++;
      void'(model.check(
          op != null,
          $sformatf(
              "aon edge %0d: the always-on side performed word %011h, no access made it",
              ae,
              vif.aon_word)
      ));
      if (op != null) begin
        void'(model.check(
            vif.aon_word == reg_drv.aon_word(
                op
            ),
            $sformatf(
                "aon edge %0d: the always-on side performed word %011h for %s, whose word is %011h",
                ae,
                vif.aon_word,
                op.convert2string(),
                reg_drv.aon_word(
                    op
                ))
        ));
      end
    end else begin
      void'(model.check(
          op == null,
          $sformatf(
              "aon edge %0d: %s not performed on its edge",
              ae,
              (op == null) ? "" : op.convert2string())
      ));
    end
    return op;
  endfunction

  task run_aon();
    bit ack_q = 1'b0;
    forever begin
      @(posedge vif.clk_aon_i);
      ae++;
      reg_drv.ae_now = ae;
      #100ps;
      if (vif.rst_aon_n !== 1'b1) begin
        model.reset_edge();
        ack_q = 1'b0;
        continue;
      end
      model.step(aon_performed(vif.aon_ack === 1'b1 && !ack_q));
      ack_q = (vif.aon_ack === 1'b1);
      #900ps;
      void'(model.check(
          vif.sys_reset_req === model.sysrst,
          $sformatf(
              "aon edge %0d: sys_reset_req_o %0b, expected %0b",
              ae,
              vif.sys_reset_req,
              model.sysrst)
      ));
    end
  endtask

  task run_core();
    forever begin
      longint unsigned edge_ps;
      @(posedge vif.clk_core_i);
      edge_ps = longint'($time);
      kc++;
      for (int i = int'(Hist) - 1; i > 0; i--) begin
        hist_hto[i] = hist_hto[i-1];
        hist_s1[i]  = hist_s1[i-1];
      end
      hist_hto[0] = model.hto;
      hist_s1[0]  = model.stage1;
      #100ps;
      if (vif.rst_core_n !== 1'b1) begin
        // The core-side synchronizer, edge detectors and ferr restart from reset
        if (!in_core_rst) reg_drv.reset();
        in_core_rst = 1'b1;
        rst_cycles  = 0;
        seen_hto    = '{default: '0};
        seen_s1     = '{default: 1'b0};
        prev_hto    = '0;
        prev_s1     = 1'b0;
        ferr_q      = 1'b0;
        continue;
      end
      in_core_rst = 1'b0;
      rst_cycles++;
      if (check_on) check_core();
      reg_drv.edge_ps = edge_ps;
      reg_drv.drive(kc);
      // The acceptance at the next core edge: no aon edge comes within 200 ps of a core edge
      #(aon_clk.core_period_ps * 1ps - 200ps);
      if (vif.rst_core_n === 1'b1) reg_drv.accept(kc, ae);
    end
  endtask

  task watch_core_reset();
    forever begin
      @(negedge vif.rst_core_n);
      reg_drv.rst_fall_ps = longint'($time);
    end
  endtask

  task run();
    fork
      run_aon();
      run_core();
      watch_core_reset();
    join_none
  endtask

endclass
