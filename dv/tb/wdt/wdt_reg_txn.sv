// One register-bus access to the watchdog: requester, block offset, read or write, data and
// byte enables. The model fills in the expected answer: answered locally in the cycle after
// acceptance or performed on an aon edge; err, the allowed access-event codes, read data and
// its don't-care bits. The driver fills in the acceptance cycle, the aon edge count at
// acceptance and the response.
class wdt_reg_txn extends idscp_dv_transaction;

  idscp_pkg::idscp_src_kind_e kind;
  bit [1:0] hart;
  bit [11:0] off;
  bit we;
  bit [31:0] wdata;
  bit [3:0] be = 4'hF;
  // Placement: when perform_edge is not 0, the driver presents the access so that it is
  // accepted between aon edges perform_edge - 3 and perform_edge - 2 (the page's two
  // synchronizer edges, then the performing edge).
  int unsigned perform_edge = 0;
  // Expected answer
  bit exp_local;
  bit exp_err;
  bit [7:0] exp_codes;  // allowed access-event codes (bit per code)
  bit [31:0] exp_rdata;
  bit [31:0] exp_dc;
  bit performed = 1'b0;
  bit aon_rst = 1'b0;  // an always-on reset was seen between its acceptance and its answer
  bit aon_stop = 1'b0;  // clk_aon was seen stopped between its acceptance and its answer
  int unsigned perf_edge;  // aon edge that performed it
  // Observed
  longint unsigned acc_cycle;
  int unsigned acc_aon;  // aon edges before the accepting core edge
  longint unsigned rsp_cycle;
  bit done = 1'b0;
  bit err;
  bit [31:0] rdata;

  function new(idscp_pkg::idscp_src_kind_e kind, bit [1:0] hart, bit [11:0] off, bit we,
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
        "#%0d %s/%0d %s %03h wdata %08h be %1h",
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
