// Signals of the watchdog testbench (the register target has its own register-bus interface):
// both clocks and resets, the status,
// interrupt and event outputs (sized for four harts; the testbench connects NumHarts of them)
// and the system reset request.
interface tb_wdt_if (
    input logic clk_core_i,
    input logic clk_aon_i
);

  import idscp_pkg::*;

  logic             rst_core_n;
  logic             rst_aon_n;
  logic             aon_stop;  // gates clk_aon; changed only while the clock is low
  logic             aon_free;  // clk_aon as scheduled, running while clk_aon_i is stopped
  // Status, interrupt and events (clk_core)
  logic             hart_timeout                                                          [4];
  logic             stage1;
  idscp_irq_t       irq;
  idscp_err_event_t err                                                                   [4];
  idscp_err_event_t err_stage1;
  idscp_err_event_t err_access;
  // System reset request (clk_aon)
  logic             sys_reset_req;

endinterface
