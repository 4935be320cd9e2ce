// One register-bus access to the watchdog: the shared register-bus access with what its clock
// crossing adds. The test may place it on an aon edge; the model fills in whether it is
// answered locally in the cycle after acceptance or performed on an aon edge, and the allowed
// access-event codes of an err answer; the driver fills in the aon edge count at acceptance
// and whether an always-on reset or a stopped clk_aon came during its wait.
class wdt_cross_txn extends idscp_reg_txn;

  // Placement: when perform_edge is not 0, the driver presents the access so that it is
  // handed to the request handshake (on the core edge after its acceptance) between aon edges
  // perform_edge - 3 and perform_edge - 2 (the page's two synchronizer edges, then the
  // performing edge).
  int unsigned perform_edge = 0;
  // Expected answer (besides err, read data and its don't-care bits)
  bit exp_local;
  bit [7:0] exp_codes;  // allowed access-event codes (bit per code)
  bit performed = 1'b0;
  bit aon_rst = 1'b0;  // an always-on reset was seen between its acceptance and its answer
  bit aon_stop = 1'b0;  // clk_aon was seen stopped between its acceptance and its answer
  int unsigned perf_edge;  // aon edge that performed it
  int unsigned acc_aon;  // aon edges before the core edge that hands it over
  bit acc_set = 1'b0;  // acc_aon known (set just after the hand-over edge)
  longint unsigned handover_ps;  // time of that core edge (one after the accepting edge)
  bit maybe = 1'b0;  // a core reset in the setup window of that edge: performed or not

  // off: offset in the watchdog's 4 KB block.
  function new(idscp_pkg::idscp_src_kind_e kind, bit [1:0] hart, bit [11:0] off, bit we,
               bit [31:0] wdata, bit [3:0] be = 4'hF);
    super.new(kind, hart, 16'(off), we, wdata, be);
  endfunction

endclass
