// One register-bus access to the error management unit: requester kind, block offset, read or
// write, data and byte enables; filled in by the driver with the acceptance cycle, the
// response and the model's expected response.
class emu_reg_txn extends idscp_dv_transaction;

  idscp_pkg::idscp_src_kind_e        kind;
  bit                         [ 1:0] hart;
  bit                         [11:0] off;
  bit                                we;
  bit                         [31:0] wdata;
  bit                         [ 3:0] be         = 4'hF;
  longint unsigned                   at_cycle   = 0;  // presented no earlier than this cycle
  bit                                done       = 1'b0;
  bit                                err;
  bit                         [31:0] rdata;
  longint unsigned                   acc_cycle;
  bit                                exp_err;
  bit                         [31:0] exp_rdata;
  bit                         [31:0] exp_dc;

  function new(idscp_pkg::idscp_src_kind_e kind, bit [1:0] hart, bit [11:0] off, bit we,
               bit [31:0] wdata);
    super.new();
    this.kind  = kind;
    this.hart  = hart;
    this.off   = off;
    this.we    = we;
    this.wdata = wdata;
  endfunction

  virtual function string convert2string();
    return $sformatf(
        "#%0d %s/%0d %s %03h wdata %08h",
        seq_num,
        kind.name(),
        hart,
        we ? "write" : "read",
        off,
        wdata
    );
  endfunction

endclass
