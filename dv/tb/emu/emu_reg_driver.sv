// Register-bus driver of the error management unit's register target, standing in for the
// peripheral crossbar's target slot: one request per cycle at most from a queue, with random
// idle cycles; it asks the model for the expected response in the accepting cycle and checks
// the response exactly one cycle later (valid, err, read data outside the don't-care bits).
class emu_reg_driver extends idscp_dv_driver #(emu_reg_txn);

  virtual tb_emu_if   vif;
  emu_reg_txn         waitq   [$];
  emu_reg_txn         cur;
  emu_reg_txn         last;
  int unsigned        idle_pct     = 20;
  int unsigned        sent         = 0;
  idscp_dv_scoreboard sb;

  function new(string name, virtual tb_emu_if vif, idscp_dv_scoreboard sb);
    super.new(name);
    this.vif = vif;
    this.sb  = sb;
  endfunction

  function void add(emu_reg_txn t);
    waitq.push_back(t);
  endfunction

  function void drive(longint unsigned cyc);
    if (last != null) begin
      void'(sb.check(
          vif.rsp_valid === 1'b1,
          $sformatf(
              "cycle %0d: no response one cycle after %s", cyc, last.convert2string())
      ));
      last.err = vif.rsp.err;
      if (idscp_dv_report::verbose) begin
        idscp_dv_report::debug(
            name, $sformatf(
            "cycle %0d: %s err %0b exp %0b", cyc, last.convert2string(), vif.rsp.err, last.exp_err
            ));
      end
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
    if (waitq.size() != 0 && waitq[0].at_cycle != 0) begin
      if (waitq[0].at_cycle <= cyc) cur = waitq.pop_front();
    end else if (waitq.size() != 0 && $urandom_range(99) >= idle_pct) begin
      cur = waitq.pop_front();
    end
    vif.req_valid = (cur != null);
    if (cur != null) begin
      vif.req.addr  = idscp_pkg::PeriphBase | 32'(idscp_pkg::PeriphEmuOffs) | 32'(cur.off);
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
