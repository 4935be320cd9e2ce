// Signals of the error management unit testbench (the register target has its own register-bus
// interface): the event inputs
// (sized for the largest input count; the testbench connects NumErrIn of them), the
// firmware-first interrupt, the SoC outputs and the injection handshakes.
interface tb_emu_if (
    input logic clk_i
);

  import idscp_pkg::*;

  localparam int unsigned MaxErrIn = 48;

  logic             rst_n;
  // Events, interrupt, SoC outputs
  idscp_err_event_t err       [MaxErrIn];
  idscp_irq_t       irq;
  logic             err_unc;
  logic             err_fatal;
  // Injection
  idscp_err_inj_t   inj       [  NumInj];
  logic             inj_done  [  NumInj];

endinterface
