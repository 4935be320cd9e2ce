// One register-bus access: the requester (kind and hart index), the offset in the target's
// block, read or write, write data and byte enables, and an optional earliest cycle. The
// environment fills in the expected answer from its model (err, read data and its don't-care
// bits, the latency window in cycles after acceptance); the driver fills in the acceptance
// cycle and the observed answer, and sets done once the access is answered, dropped by a
// reset or withdrawn.
class idscp_reg_txn extends idscp_dv_transaction;

  idscp_pkg::idscp_src_kind_e        kind;
  bit                         [ 1:0] hart;
  bit                         [15:0] off;
  bit                                we;
  bit                         [31:0] wdata;
  bit                         [ 3:0] be;
  // Presented no earlier than this cycle, and in it if the bus is free (0: no placement)
  longint unsigned                   not_before = 0;
  // Expected answer
  bit                                exp_valid  = 1'b0;
  bit                                exp_err;
  bit                         [31:0] exp_rdata;
  bit                         [31:0] exp_dc     = '0;
  int unsigned                       lat_min;
  int unsigned                       lat_max;
  // Observed
  bit                                done       = 1'b0;
  bit                                withdrawn  = 1'b0;
  longint unsigned                   acc_cycle;
  longint unsigned                   rsp_cycle;
  bit                                err;
  bit                         [31:0] rdata;

  function new(idscp_pkg::idscp_src_kind_e kind, bit [1:0] hart, bit [15:0] off, bit we,
               bit [31:0] wdata, bit [3:0] be = 4'hF);
    super.new();
    this.kind  = kind;
    this.hart  = hart;
    this.off   = off;
    this.we    = we;
    this.wdata = wdata;
    this.be    = be;
  endfunction

  // The expected answer. Read data is expected zero for writes and errors, as the register
  // targets' unit pages give it in their port tables ("read data zero for writes and errors").
  function void expect_answer(bit err, bit [31:0] rdata, bit [31:0] dc = '0);
    exp_valid = 1'b1;
    exp_err   = err;
    exp_rdata = (err || we) ? '0 : rdata;
    exp_dc    = (err || we) ? '0 : dc;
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
