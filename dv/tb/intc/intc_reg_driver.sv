// Register-bus driver of the interrupt controller's register target, standing in for the
// peripheral crossbar's slot: at most one request per cycle from a queue, with random idle
// cycles; a request that is not taken (req_ready low) stays presented, unchanged. The model
// decides each cycle whether the presented request is taken and which access is answered in
// the next cycle; the driver checks req_ready against the model in every cycle, and each
// answer (valid, err, read data) in the cycle the model gives, so the latency of every access
// (one cycle, three or five for a CLAIM read) is checked as well.
class intc_reg_driver extends idscp_dv_driver #(intc_reg_txn);

  virtual tb_intc_if vif;
  intc_reg_txn waitq[$];
  intc_reg_txn cur;
  intc_reg_txn outq[$];  // accepted, not yet answered, in order
  intc_reg_txn last;  // answered by the model at the last edge
  int unsigned idle_pct = 20;
  int unsigned n_err = 0;
  int unsigned n_acc = 0;
  int unsigned n_held = 0;  // cycles a presented request was not taken
  intc_model model;
  idscp_dv_scoreboard sb;

  function new(string name, virtual tb_intc_if vif, intc_model model);
    super.new(name);
    this.vif   = vif;
    this.model = model;
    this.sb    = model;
  endfunction

  function void add(intc_reg_txn t);
    waitq.push_back(t);
  endfunction

  function bit idle();
    return (waitq.size() == 0) && (cur == null) && (outq.size() == 0) && (last == null);
  endfunction

  // Checks the answer due in this cycle and req_ready, then presents the next request.
  function void drive(longint unsigned cyc);
    void'(sb.check(
        vif.req_ready === model.ready(),
        $sformatf(
            "cycle %0d: req_ready %0b, expected %0b", cyc, vif.req_ready, model.ready())
    ));
    if (last != null) begin
      void'(sb.check(
          vif.rsp_valid === 1'b1,
          $sformatf(
              "cycle %0d: no response %0d cycles after %s",
              cyc,
              cyc - last.acc_cycle,
              last.convert2string())
      ));
      last.err   = vif.rsp.err;
      last.rdata = vif.rsp.rdata;
      void'(sb.check(
          vif.rsp.err === last.exp_err && vif.rsp.rdata === last.exp_rdata,
          $sformatf(
              "cycle %0d: %s: err %0b rdata %08h, expected err %0b rdata %08h",
              cyc,
              last.convert2string(),
              vif.rsp.err,
              vif.rsp.rdata,
              last.exp_err,
              last.exp_rdata)
      ));
      idscp_dv_report::debug(name, $sformatf(
                             "cycle %0d: %s err %0b rdata %08h after %0d cycles",
                             cyc,
                             last.convert2string(),
                             vif.rsp.err,
                             vif.rsp.rdata,
                             cyc - last.acc_cycle
                             ));
      if (last.exp_err) n_err++;
      last.done = 1'b1;
      last = null;
    end else begin
      void'(sb.check(vif.rsp_valid === 1'b0,
                     $sformatf("cycle %0d: response with no answer due", cyc)));
    end
    if (cur == null && waitq.size() != 0 && $urandom_range(99) >= idle_pct) cur = waitq.pop_front();
    else if (cur != null) n_held++;
    vif.req_valid = (cur != null);
    if (cur != null) begin
      vif.req = '{
          addr: idscp_pkg::PeriphBase | 32'(idscp_pkg::PeriphIntcOffs) | 32'(cur.off),
          we: cur.we,
          be: cur.be,
          wdata: cur.wdata,
          src: '{kind: cur.kind, hart: cur.hart}
      };
    end else begin
      vif.req = '{
          addr: $urandom,
          we: ($urandom_range(1) == 1),
          be: 4'($urandom_range(15)),
          wdata: $urandom,
          src: '{kind: idscp_pkg::SrcCtrl, hart: 2'($urandom_range(3))}
      };
    end
  endfunction

  // The model's outcome of the edge: the presented request taken, an answer due next cycle.
  function void accepted(longint unsigned cyc, intc_model::rsp_t r);
    if (r.accepted) begin
      void'(sb.check(cur != null, $sformatf("cycle %0d: model took no presented request", cyc)));
      if (cur != null) begin
        cur.acc_cycle = cyc;
        outq.push_back(cur);
        cur = null;
        n_acc++;
      end
    end
    if (r.valid) begin
      void'(sb.check(outq.size() != 0, $sformatf("cycle %0d: answer of no access", cyc)));
      if (outq.size() != 0) begin
        last           = outq.pop_front();
        last.exp_err   = r.err;
        last.exp_rdata = r.rdata;
      end
    end
  endfunction

endclass
