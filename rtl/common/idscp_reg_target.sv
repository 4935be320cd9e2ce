// Register-target front end shared by the register blocks behind the peripheral crossbar.
//
// Accepts every request in the cycle it is presented (req_ready_o is constant 1) and hands it
// to the block in the same cycle as an access: acc_valid_o with the block offset, write flag,
// write data, byte enables expanded to bits and the requester. The block decodes the access
// combinationally and returns acc_err_i and acc_rdata_i in that cycle; this cell registers them
// and answers exactly one cycle after acceptance, from flops. Read data is forced to zero for
// writes and errors. The block performs its register writes itself, at the end of the accepting
// cycle, when acc_valid_o && acc_we_o && !acc_err_i. Latency: one cycle. Handshake:
// req_valid_i / req_ready_o; rsp_valid_o is a one-cycle pulse with no back pressure.
module idscp_reg_target
  import idscp_pkg::*;
#(
    parameter int unsigned OffsetW = 12  // block offset bits kept from the request address
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    // Crossbar side
    input  logic                         req_valid_i,
    output logic                         req_ready_o,
    input  idscp_reg_req_t               req_i,
    output logic                         rsp_valid_o,
    output idscp_reg_rsp_t               rsp_o,
    // Block side: the access of this cycle
    output logic                         acc_valid_o,    // a request is accepted in this cycle
    output logic                         acc_we_o,
    output logic           [OffsetW-1:0] acc_offset_o,   // byte offset in the block, word aligned
    output logic           [       31:0] acc_wdata_o,
    output logic           [       31:0] acc_be_bits_o,  // byte enables expanded to bits
    output idscp_src_t                   acc_src_o,
    input  logic                         acc_err_i,      // decode result of this cycle's access
    input  logic           [       31:0] acc_rdata_i
);

  `include "idscp_assert.svh"

  `IDSCP_PARAM_CHECK(gen_offset_check, (OffsetW >= 2) && (OffsetW <= 16),
                     "idscp_reg_target: OffsetW must be 2 to 16")

  logic        rsp_valid_q;
  logic        rsp_err_q;
  logic [31:0] rsp_rdata_q;

  assign req_ready_o   = 1'b1;
  assign acc_valid_o   = req_valid_i;
  assign acc_we_o      = req_i.we;
  assign acc_offset_o  = req_i.addr[OffsetW-1:0];
  assign acc_wdata_o   = req_i.wdata;
  assign acc_be_bits_o = {{8{req_i.be[3]}}, {8{req_i.be[2]}}, {8{req_i.be[1]}}, {8{req_i.be[0]}}};
  assign acc_src_o     = req_i.src;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= req_valid_i;
    end
  end

  // Response payload: datapath registers loaded with each accepted request.
  always_ff @(posedge clk_i) begin
    if (req_valid_i) begin
      rsp_err_q   <= acc_err_i;
      rsp_rdata_q <= (acc_err_i || req_i.we) ? '0 : acc_rdata_i;
    end
  end

  assign rsp_valid_o = rsp_valid_q;
  assign rsp_o.rdata = rsp_rdata_q;
  assign rsp_o.err   = rsp_err_q;

  // Address bits above the block offset are decoded by the crossbar.
  logic unused_addr;
  assign unused_addr = ^req_i.addr[31:OffsetW];

  `IDSCP_ASSERT_KNOWN(ReqValidKnown, req_valid_i)
  `IDSCP_ASSERT_KNOWN_IF(ReqKnown, req_i, req_valid_i)
  `IDSCP_ASSERT_KNOWN_IF(AccDecodeKnown, acc_err_i, req_valid_i)
  `IDSCP_ASSERT_KNOWN(RspValidKnown, rsp_valid_o)
  `IDSCP_ASSERT_KNOWN_IF(RspKnown, rsp_o, rsp_valid_o)
  `IDSCP_ASSERT(RspOneCycle, req_valid_i |=> rsp_valid_o)
  `IDSCP_ASSERT(NoRspWithoutReq, rsp_valid_o |-> $past(req_valid_i))

endmodule
