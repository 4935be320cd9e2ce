// Register-bus signals between a requester (the register-bus agent) and one register target,
// with the bus rules of the architecture page ("Register bus") as concurrent assertions: known
// valids and ready out of reset, a known request while it is valid and a known response while
// it is valid, and a request that is not taken either held unchanged or withdrawn.
interface idscp_reg_if (
    input logic clk_i,
    input logic rst_ni
);

  `include "idscp_assert.svh"

  logic                      req_valid;
  idscp_pkg::idscp_reg_req_t req;
  logic                      req_ready;
  logic                      rsp_valid;
  idscp_pkg::idscp_reg_rsp_t rsp;

  `IDSCP_ASSERT_KNOWN(a_valid_known, {req_valid, req_ready, rsp_valid})
  `IDSCP_ASSERT_KNOWN_IF(a_req_known, req, req_valid)
  `IDSCP_ASSERT_KNOWN_IF(a_rsp_known, rsp, rsp_valid)
  `IDSCP_ASSERT(a_req_held, req_valid && !req_ready |=> !req_valid || $stable(req))

endinterface
