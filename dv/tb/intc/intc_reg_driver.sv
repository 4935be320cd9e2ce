// Register-bus driver of the interrupt controller's register target, standing in for the
// peripheral crossbar's slot: at most one request per cycle from a queue, with random idle
// cycles. The model answers each access in its accepting cycle; the driver checks the answer
// exactly one cycle later (valid, err, read data) and that req_ready stays high.
class intc_reg_driver extends idscp_dv_driver #(intc_reg_txn);

  virtual tb_intc_if  vif;
  intc_reg_txn        waitq   [$];
  intc_reg_txn        cur;
  intc_reg_txn        last;
  int unsigned        idle_pct     = 20;
  int unsigned        n_err        = 0;
  int unsigned        n_acc        = 0;
  idscp_dv_scoreboard sb;

  function new(string name, virtual tb_intc_if vif, idscp_dv_scoreboard sb);
    super.new(name);
    this.vif = vif;
    this.sb  = sb;
  endfunction

  function void add(intc_reg_txn t);
    waitq.push_back(t);
  endfunction

  function bit idle();
    return (waitq.size() == 0) && (cur == null) && (last == null);
  endfunction

  // Checks the answer of the access accepted at the last edge, then presents the next one.
  function void drive(longint unsigned cyc);
    void'(sb.check(vif.req_ready === 1'b1, $sformatf("cycle %0d: req_ready not 1", cyc)));
    if (last != null) begin
      void'(sb.check(
          vif.rsp_valid === 1'b1,
          $sformatf(
              "cycle %0d: no response one cycle after %s", cyc, last.convert2string())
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
      idscp_dv_report::debug(
          name, $sformatf(
          "cycle %0d: %s err %0b rdata %08h", cyc, last.convert2string(), vif.rsp.err, vif.rsp.rdata
          ));
      if (last.exp_err) n_err++;
      last.done = 1'b1;
      last = null;
    end else begin
      void'(
          sb.check(vif.rsp_valid === 1'b0, $sformatf("cycle %0d: response without request", cyc)));
    end
    cur = null;
    if (waitq.size() != 0 && $urandom_range(99) >= idle_pct) cur = waitq.pop_front();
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

  function void accepted(longint unsigned cyc, intc_model::rsp_t r);
    if (cur == null) return;
    cur.acc_cycle = cyc;
    cur.exp_err   = r.err;
    cur.exp_rdata = r.rdata;
    last          = cur;
    cur           = null;
    n_acc++;
  endfunction

endclass
