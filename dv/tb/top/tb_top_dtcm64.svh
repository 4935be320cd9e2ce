// Top-level testbench, included in module tb_top: checks of top_dtcm64 (programs
// dv/tests/cases/top_dtcm64_*), from the TCM subsystem's compute data port and control-core
// data port (read-only probes at a unit boundary). dtcm64_end_checks() runs at the end of every
// test and checks only top_dtcm64.
// - Every compute request to the shared block (MboxBase + 0x1E0, written by the control core
//   as (k, ~k), word 0 first) and to hart 0's own block (MboxBase + 0x1E8) is one 8-byte
//   request: all eight byte enables at the block address (the TCM page's 8-byte block access,
//   one issue per access); a request with fewer strobes there fails.
// - Every accepted block read of the shared block returns a state of memory, (k, ~k) or
//   (k, ~(k - 1)), never a torn pair; at least Dt64Loops such reads, at least Dt64Loops block
//   writes of the own block, and at least Dt64WriteMin control-core word writes to the shared
//   block while the reads ran (the accesses overlapped).

localparam logic [31:0] Dt64Shared = MboxBase + 32'h1E0;
localparam logic [31:0] Dt64Own = MboxBase + 32'h1E8;
localparam int unsigned Dt64Loops = 1500;
localparam int unsigned Dt64WriteMin = 100;

bit          dt64_rd_q = 1'b0;  // a shared-block read was accepted in the last cycle
int unsigned dt64_reads = 0;
int unsigned dt64_between = 0;
int unsigned dt64_torn = 0;
int unsigned dt64_own_writes = 0;
int unsigned dt64_half = 0;  // requests to the blocks that are not 8-byte requests
int unsigned dt64_ctrl_writes = 0;  // control-core writes to the shared block
int unsigned dt64_ctrl_overlap = 0;  // of them, between the first and last block read

function automatic bit dt64_in(logic [31:0] addr, logic [31:0] blk);
  return addr[31:3] == blk[31:3];
endfunction

always @(posedge clk_core) begin
  if (running && test_name == "top_dtcm64") begin
    logic [31:0] lo;
    logic [31:0] hi;
    // The response to a block read accepted in the cycle before.
    if (dt64_rd_q) begin
      if (u_dut.u_tcm.cmp_d_rsp_valid_o !== 1'b1 || u_dut.u_tcm.cmp_d_rsp_o.err !== 1'b0) begin
        dt64_torn++;
        idscp_dv_report::error("top", "top_dtcm64: block read without a clean response");
      end else begin
        lo = u_dut.u_tcm.cmp_d_rsp_o.rdata[31:0];
        hi = u_dut.u_tcm.cmp_d_rsp_o.rdata[63:32];
        dt64_reads++;
        if (hi == ~(lo - 32'd1)) begin
          dt64_between++;
        end else if (hi != ~lo) begin
          dt64_torn++;
          idscp_dv_report::error(
              "top", $sformatf(
              "top_dtcm64: cycle %0d block read (%08h, %08h) is torn", cycle, lo, hi));
        end
      end
    end
    dt64_rd_q = 1'b0;
    if (u_dut.u_tcm.cmp_d_req_valid_i === 1'b1 && (dt64_in(
            u_dut.u_tcm.cmp_d_req_i.addr, Dt64Shared
        ) || dt64_in(
            u_dut.u_tcm.cmp_d_req_i.addr, Dt64Own
        ))) begin
      if (u_dut.u_tcm.cmp_d_req_i.be != 8'hFF || u_dut.u_tcm.cmp_d_req_i.addr[2:0] != 3'd0) begin
        dt64_half++;
        idscp_dv_report::error("top", $sformatf(
                               "top_dtcm64: cycle %0d compute request %08h with strobes %02h",
                               cycle,
                               u_dut.u_tcm.cmp_d_req_i.addr,
                               u_dut.u_tcm.cmp_d_req_i.be
                               ));
      end else if (u_dut.u_tcm.cmp_d_req_ready_o === 1'b1) begin
        if (dt64_in(u_dut.u_tcm.cmp_d_req_i.addr, Dt64Shared) && !u_dut.u_tcm.cmp_d_req_i.we) begin
          dt64_rd_q = 1'b1;
        end
        if (dt64_in(u_dut.u_tcm.cmp_d_req_i.addr, Dt64Own) && u_dut.u_tcm.cmp_d_req_i.we) begin
          dt64_own_writes++;
        end
      end
    end
    if (u_dut.u_tcm.ctrl_d_req_valid_i === 1'b1 && u_dut.u_tcm.ctrl_d_req_ready_o === 1'b1 &&
        u_dut.u_tcm.ctrl_d_req_i.we && dt64_in(
            u_dut.u_tcm.ctrl_d_req_i.addr, Dt64Shared
        )) begin
      dt64_ctrl_writes++;
      if (dt64_reads > 0 && dt64_reads < Dt64Loops) dt64_ctrl_overlap++;
    end
  end
end

function automatic void dtcm64_end_checks();
  if (test_name != "top_dtcm64") return;
  checks++;
  if (dt64_torn != 0 || dt64_half != 0 || dt64_reads < Dt64Loops ||
      dt64_own_writes < Dt64Loops || dt64_ctrl_overlap < Dt64WriteMin) begin
    idscp_dv_report::error("top", $sformatf(
                           {
                             "top_dtcm64: %0d block reads (%0d torn), %0d own block writes, ",
                             "%0d partial requests, %0d control-core writes during the reads; ",
                             "expected at least %0d, 0, %0d, 0, %0d"
                           },
                           dt64_reads,
                           dt64_torn,
                           dt64_own_writes,
                           dt64_half,
                           dt64_ctrl_overlap,
                           Dt64Loops,
                           Dt64Loops,
                           Dt64WriteMin
                           ));
  end
  idscp_dv_report::info("top", $sformatf(
                        {
                          "top_dtcm64: %0d block reads, %0d between the two word writes, %0d ",
                          "own block writes, %0d control-core writes (%0d during the reads)"
                        },
                        dt64_reads,
                        dt64_between,
                        dt64_own_writes,
                        dt64_ctrl_writes,
                        dt64_ctrl_overlap
                        ));
endfunction
