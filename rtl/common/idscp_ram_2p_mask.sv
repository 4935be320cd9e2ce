// Two-port (one read, one write) synchronous RAM with a bit write mask, behavioural model.
//
// Read port: rd_req_i reads mem[rd_addr_i] into rd_data_o on the next edge; rd_data_o holds
// until the next read. Write port: wr_req_i stores the bits of wr_data_i selected by wr_mask_i
// at wr_addr_i; the other bits of the word keep their value. Both ports can be used in the same
// cycle; a read of the address being written returns the old data. Contents are not reset. The
// asap7 file list replaces this file with the register-file macro wrapper of the same name and
// ports (syn/ram/idscp_ram_2p_mask.sv), whose macros have a bit mask.
module idscp_ram_2p_mask #(
    parameter int unsigned Width = 32,
    parameter int unsigned Depth = 64,
    // Derived, do not override
    parameter int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk_i,
    // Read port
    input  logic             rd_req_i,   // read in this cycle
    input  logic [AddrW-1:0] rd_addr_i,
    output logic [Width-1:0] rd_data_o,  // one cycle after the read, held
    // Write port
    input  logic             wr_req_i,   // write in this cycle
    input  logic [AddrW-1:0] wr_addr_i,
    input  logic [Width-1:0] wr_data_i,
    input  logic [Width-1:0] wr_mask_i   // bits written
);

  `include "idscp_assert.svh"

  `IDSCP_PARAM_CHECK(gen_width_check, Width >= 1, "idscp_ram_2p_mask: Width must be at least 1")
  `IDSCP_PARAM_CHECK(gen_depth_check, Depth >= 2, "idscp_ram_2p_mask: Depth must be at least 2")
  `IDSCP_PARAM_CHECK(gen_addrw_check, AddrW == $clog2(Depth),
                     "idscp_ram_2p_mask: AddrW is derived and must not be overridden")

  logic [Width-1:0] mem_q      [Depth];
  logic [Width-1:0] rd_data_q;
  logic             rd_addr_ok;
  logic             wr_addr_ok;

  assign rd_addr_ok = (32'(rd_addr_i) < Depth);
  assign wr_addr_ok = (32'(wr_addr_i) < Depth);

  always_ff @(posedge clk_i) begin
    if (wr_req_i && wr_addr_ok) begin
      mem_q[wr_addr_i] <= (mem_q[wr_addr_i] & ~wr_mask_i) | (wr_data_i & wr_mask_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_req_i && rd_addr_ok) begin
      rd_data_q <= mem_q[rd_addr_i];
    end
  end

  assign rd_data_o = rd_data_q;

  `IDSCP_ASSERT_KNOWN(RdReqKnown, rd_req_i, clk_i, 1'b1)
  `IDSCP_ASSERT_KNOWN(WrReqKnown, wr_req_i, clk_i, 1'b1)
  `IDSCP_ASSERT_KNOWN_IF(RdAddrKnown, rd_addr_i, rd_req_i, clk_i, 1'b1)
  `IDSCP_ASSERT_KNOWN_IF(WrAddrKnown, wr_addr_i, wr_req_i, clk_i, 1'b1)
  `IDSCP_ASSERT_KNOWN_IF(WrMaskKnown, wr_mask_i, wr_req_i, clk_i, 1'b1)
  `IDSCP_ASSERT(RdAddrInRange, rd_req_i |-> rd_addr_ok, clk_i, 1'b1)
  `IDSCP_ASSERT(WrAddrInRange, wr_req_i |-> wr_addr_ok, clk_i, 1'b1)

endmodule
