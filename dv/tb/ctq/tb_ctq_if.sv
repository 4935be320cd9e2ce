// Signals of the context transfer queue testbench (the register target has its own register-bus
// interface): the source reader's TCM port, the per-hart interrupt, debug and reset lines (sized for MaxHarts; the testbench
// connects NumHarts of them), the error event and the injection handshake.
interface tb_ctq_if (
    input logic clk_i
);

  import idscp_pkg::*;

  logic             rst_n;
  // Source reader (TCM requester port)
  logic             src_req_valid;
  logic             src_req_ready;
  idscp_tcm_req_t   src_req;
  logic             src_rsp_valid;
  idscp_tcm_rsp_t   src_rsp;
  // Per compute hart
  idscp_irq_t       irq           [MaxHarts];
  idscp_dbg_req_t   dbg_req       [MaxHarts];
  idscp_dbg_rsp_t   dbg_rsp       [MaxHarts];
  logic             hart_rst      [MaxHarts];
  // Errors and injection
  idscp_err_event_t err;
  idscp_err_inj_t   inj;
  logic             inj_done;

endinterface
