// One register-bus access to the interrupt controller: requester, block offset, read or
// write, data and byte enables; the model's expected answer (err, read data) and the observed
// response, filled in by the driver.
class intc_reg_txn extends idscp_dv_transaction;

  idscp_pkg::idscp_src_kind_e        kind;
  bit                         [ 1:0] hart;
  bit                         [14:0] off;
  bit                                we;
  bit                         [31:0] wdata;
  bit                         [ 3:0] be         = 4'hF;
  bit                                done       = 1'b0;
  bit                                exp_err;
  bit                         [31:0] exp_rdata;
  bit                                err;
  bit                         [31:0] rdata;
  longint unsigned                   acc_cycle;

  function new(idscp_pkg::idscp_src_kind_e kind, bit [1:0] hart, bit [14:0] off, bit we,
               bit [31:0] wdata, bit [3:0] be = 4'hF);
    super.new();
    this.kind  = kind;
    this.hart  = hart;
    this.off   = off;
    this.we    = we;
    this.wdata = wdata;
    this.be    = be;
  endfunction

  virtual function string convert2string();
    return $sformatf(
        "#%0d %s/%0d %s %04h wdata %08h be %1h",
        seq_num,
        kind.name(),
        hart,
        we ? "write" : "read",
        off,
        wdata,
        be
    );
  endfunction

endclass
