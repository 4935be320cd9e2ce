// Register-bus driver of the queue's register target, standing in for the peripheral
// crossbar's target slot: one request per cycle at most, picked at random among the
// requesters that have one waiting (control core, compute harts by index, AXI4 subordinate,
// debug module; each with at most one outstanding), with random idle cycles. It asks the model
// for the expected response in the accepting cycle and checks the response exactly one cycle
// later (valid, err, read data outside the don't-care bits).
class ctq_reg_driver extends idscp_dv_driver #(ctq_reg_txn);

  virtual tb_ctq_if   vif;
  ctq_reg_txn         waitq                               [7][$];
  ctq_reg_txn         cur;  // presented in this cycle
  ctq_reg_txn         last;  // accepted in the last cycle
  int unsigned        idle_pct                                    = 20;
  int unsigned        sent                                        = 0;
  idscp_dv_scoreboard sb;

  function new(string name, virtual tb_ctq_if vif, idscp_dv_scoreboard sb);
    super.new(name);
    this.vif = vif;
    this.sb  = sb;
  endfunction

  function void add(ctq_reg_txn t);
    waitq[t.port()].push_back(t);
  endfunction

  function bit idle();
    foreach (waitq[i]) if (waitq[i].size() != 0) return 1'b0;
    return (cur == null) && (last == null);
  endfunction

  // At the falling edge: check the response of last cycle's request, then present the next.
  function void drive(longint unsigned cyc);
    int unsigned cand[$];
    if (last != null) begin
      void'(sb.check(
          vif.rsp_valid === 1'b1,
          $sformatf(
              "cycle %0d: no response one cycle after %s", cyc, last.convert2string())
      ));
      last.err   = vif.rsp.err;
      last.rdata = vif.rsp.rdata;
      void'(sb.check(
          vif.rsp.err === last.exp_err,
          $sformatf(
              "cycle %0d: %s: err %0b, expected %0b",
              cyc,
              last.convert2string(),
              vif.rsp.err,
              last.exp_err)
      ));
      void'(sb.check(
          ((vif.rsp.rdata ^ last.exp_rdata) & ~last.exp_dc) == 0,
          $sformatf(
              "cycle %0d: %s: rdata %08h, expected %08h (don't care %08h)",
              cyc,
              last.convert2string(),
              vif.rsp.rdata,
              last.exp_rdata,
              last.exp_dc)
      ));
      last.done = 1'b1;
      last = null;
    end else begin
      void'(
          sb.check(vif.rsp_valid === 1'b0, $sformatf("cycle %0d: response without request", cyc)));
    end
    cur = null;
    if ($urandom_range(99) >= idle_pct) begin
      foreach (waitq[i]) if (waitq[i].size() != 0) cand.push_back(i);
      if (cand.size() != 0) cur = waitq[cand[$urandom_range(cand.size()-1)]].pop_front();
    end
    vif.req_valid = (cur != null);
    if (cur != null) begin
      vif.req.addr  = idscp_pkg::PeriphBase | 32'(idscp_pkg::PeriphCtqOffs) | 32'(cur.off);
      vif.req.we    = cur.we;
      vif.req.be    = cur.be;
      vif.req.wdata = cur.wdata;
      vif.req.src   = '{kind: cur.kind, hart: cur.hart};
    end else begin
      vif.req = '{
          addr: $urandom,
          we: 1'($urandom),
          be: 4'($urandom),
          wdata: $urandom,
          src: '{kind: idscp_pkg::SrcCtrl, hart: 2'($urandom)}
      };
    end
  endfunction

  // After the model step of the cycle: the accepted request and its expected response.
  function void accepted(longint unsigned cyc, bit exp_err, bit [31:0] exp_rdata,
                         bit [31:0] exp_dc);
    if (cur == null) return;
    void'(sb.check(vif.req_ready === 1'b1, $sformatf("cycle %0d: req_ready low", cyc)));
    cur.acc_cycle = cyc;
    cur.exp_err   = exp_err;
    cur.exp_rdata = (exp_err || cur.we) ? '0 : exp_rdata;
    cur.exp_dc    = (exp_err || cur.we) ? '0 : exp_dc;
    last          = cur;
    cur           = null;
    sent++;
  endfunction

endclass
