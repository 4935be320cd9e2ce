// Interrupt handler of one context, as its hart's firmware would run it: while its meip is
// high it claims (a CLAIM read by the context's own hart); a claimed source is acknowledged at
// the device (the interrupt agent drops a level source), and after a random service time
// completed with a CLAIM write of its ID. Claims that return 0 are counted.
class intc_handler;

  virtual tb_intc_if   vif;
  virtual idscp_irq_if irq_vif;
  idscp_reg_driver     drv;
  int unsigned         ctx;
  idscp_reg_txn        claim_t;
  idscp_reg_txn        comp_t;
  int unsigned         service_max      = 12;
  int unsigned         wait_n           = 0;
  int unsigned         id;
  bit                  enabled          = 1'b1;
  int unsigned         n_claimed        = 0;
  int unsigned         n_zero           = 0;
  int unsigned         claimed_src[64];

  function new(virtual tb_intc_if vif, virtual idscp_irq_if irq_vif, idscp_reg_driver drv,
               int unsigned ctx);
    this.vif     = vif;
    this.irq_vif = irq_vif;
    this.drv     = drv;
    this.ctx     = ctx;
    foreach (claimed_src[s]) claimed_src[s] = 0;
  endfunction

  function idscp_pkg::idscp_src_kind_e kind();
    return (ctx == 0) ? idscp_pkg::SrcCtrl : idscp_pkg::SrcHart;
  endfunction

  function bit [1:0] hart();
    return (ctx == 0) ? 2'd0 : 2'(ctx - 1);
  endfunction

  function bit [14:0] claim_off();
    return 15'h1000 + 15'(ctx * 256) + 15'hC;
  endfunction

  // The hart is reset in the middle of its handler: the completion never comes.
  function void abort();
    wait_n = 0;
  endfunction

  function bit busy();
    return (claim_t != null) || (comp_t != null) || (wait_n != 0);
  endfunction

  // Once per cycle, at the falling edge, after the driver checked the last answer. Returns
  // the ID to acknowledge at the device, or -1.
  function int cycle();
    int ack = -1;
    if (claim_t != null && claim_t.done) begin
      if (claim_t.rdata[31]) begin
        id     = int'(claim_t.rdata[5:0]);
        wait_n = 1 + $urandom_range(service_max);
        ack    = int'(id);
        n_claimed++;
        claimed_src[id]++;
      end else begin
        n_zero++;
      end
      claim_t = null;
    end else if (comp_t != null && comp_t.done) begin
      comp_t = null;
    end else if (wait_n != 0) begin
      wait_n--;
      if (wait_n == 0) begin
        comp_t = new(kind(), hart(), 16'(claim_off()), 1'b1, 32'(id));
        drv.add(comp_t);
      end
    end else if (claim_t == null && comp_t == null && enabled && vif.irq[ctx].meip === 1'b1) begin
      claim_t = new(kind(), hart(), 16'(claim_off()), 1'b0, '0);
      drv.add(claim_t);
    end
    return ack;
  endfunction

endclass
