// Signals of the watchdog testbench (the register target has its own register-bus interface):
// both clocks and resets, the status,
// interrupt and event outputs (sized for four harts; the testbench connects NumHarts of them)
// and the system reset request.
interface tb_wdt_if (
    input logic clk_core_i,
    input logic clk_aon_i
);

  import idscp_pkg::*;

  logic rst_core_n;
  logic rst_aon_n;
  logic aon_stop;  // gates clk_aon; changed only while the clock is low
  logic aon_free;  // clk_aon as scheduled, running while clk_aon_i is stopped
  // Status, interrupt and events (clk_core)
  logic hart_timeout[4];
  logic stage1;
  idscp_irq_t irq;
  idscp_err_event_t err[4];
  idscp_err_event_t err_stage1;
  idscp_err_event_t err_access;
  // System reset request (clk_aon)
  logic sys_reset_req;
  // Probes of the access crossing (read-only): the always-on side's acknowledge flop of the
  // request handshake (it rises exactly on the edge that performs an access) and the access
  // word it performs
  logic aon_ack;
  logic [idscp_wdt_pkg::WdtAonReqW-1:0] aon_word;
  // Timing model of a core reset inside a setup window (wdt_rst_window): while tear_go is
  // high the request handshake's source flops are forced to tear_req / tear_data
  logic tear_go;
  logic tear_req;
  logic [idscp_wdt_pkg::WdtAonReqW-1:0] tear_data;
  logic src_req;  // probes of those flops
  logic [idscp_wdt_pkg::WdtAonReqW-1:0] src_data;

endinterface
