// TCM responder for the queue's source reader: accepts reads with a random ready (the
// request may be withdrawn while not accepted), answers each exactly one cycle after
// acceptance with the word of its buffer in the addressed half of the 64-bit lane (the other
// half random), and injects err or poison on a response when armed (err_at / poison_at: the
// response of the n-th accepted read, counted from arm_read) or at a random rate. It checks
// every accepted request: a 32-bit read of the word's half, no AMO, requester {SrcCtrl, 0}.
class ctq_tcm_responder extends idscp_dv_driver #(idscp_dv_transaction);

  virtual tb_ctq_if          vif;
  idscp_dv_scoreboard        sb;
  bit                 [31:0] buffer[bit       [31:0]];
  int unsigned               ready_pct                 = 100;
  int unsigned               bad_per_mille             = 0;  // random err or poison responses
  int                        bad_at                    = -1;  // index of the accepted read to fail
  bit                        bad_poison                = 1'b0;
  int unsigned               n_acc                     = 0;
  int unsigned               n_bad                     = 0;
  bit                        rsp_pending               = 1'b0;
  bit                 [31:0] rsp_addr;
  longint unsigned           first_req_cycle;
  bit                        seen_req                  = 1'b0;

  function new(string name, virtual tb_ctq_if vif, idscp_dv_scoreboard sb);
    super.new(name);
    this.vif = vif;
    this.sb  = sb;
  endfunction

  function bit [31:0] word(bit [31:0] a);
    if (!buffer.exists(a & ~32'h3)) buffer[a&~32'h3] = $urandom;
    return buffer[a&~32'h3];
  endfunction

  // At the falling edge: response of last cycle's acceptance and this cycle's ready.
  function void drive(longint unsigned cyc);
    idscp_pkg::idscp_tcm_rsp_t r;
    r.rdata  = {$urandom, $urandom};
    r.err    = 1'($urandom);
    r.poison = 1'($urandom);
    vif.src_rsp_valid = rsp_pending;
    if (rsp_pending) begin
      if (rsp_addr[2]) r.rdata[63:32] = word(rsp_addr);
      else r.rdata[31:0] = word(rsp_addr);
      r.err    = 1'b0;
      r.poison = 1'b0;
      if ((bad_at >= 0 && n_acc == 32'(bad_at) + 1) || (bad_per_mille != 0 && $urandom_range(
              999
          ) < bad_per_mille)) begin
        if (bad_at >= 0) bad_at = -1;
        if (bad_poison || $urandom_range(1) == 1) r.poison = 1'b1;
        else r.err = 1'b1;
        n_bad++;
      end
    end
    vif.src_rsp = r;
    rsp_pending = 1'b0;
    vif.src_req_ready = ($urandom_range(99) < ready_pct);
  endfunction

  // After the inputs settled: the acceptance of this cycle.
  function bit sample (longint unsigned cyc, output bit [31:0] addr);
    idscp_pkg::idscp_tcm_req_t q = vif.src_req;
    addr = q.addr;
    if (vif.src_req_valid === 1'b1 && !seen_req) begin
      seen_req = 1'b1;
      first_req_cycle = cyc;
    end
    if (!(vif.src_req_valid === 1'b1 && vif.src_req_ready === 1'b1)) return 1'b0;
    void'(sb.check(
        !q.we && q.amo == idscp_pkg::AmoNone && q.src ==
        '{kind: idscp_pkg::SrcCtrl, hart: 2'd0}
        && q.addr[1:0] == 2'b00 && q.be == (q.addr[2] ? 8'hF0 : 8'h0F),
        $sformatf(
            "cycle %0d: source read %08h we=%0b be=%02h amo=%0d src=%0d/%0d",
            cyc,
            q.addr,
            q.we,
            q.be,
            q.amo,
            q.src.kind,
            q.src.hart)
    ));
    rsp_pending = 1'b1;
    rsp_addr = q.addr;
    n_acc++;
    return 1'b1;
  endfunction

endclass
