// Simple register block on the register bus for the AXI4 subordinate testbench: 64 read/write
// registers with byte enables at PeriphBase + 0x000 to 0x0FC, err for every other address. The
// request is accepted with random ready; the response follows one to three cycles later. It
// checks the register-bus rule that a requester has at most one request outstanding.
module tb_reg_responder
  import idscp_pkg::*;
(
    input  logic           clk_i,
    input  logic           rst_ni,
    input  logic           req_valid_i,
    output logic           req_ready_o,
    input  idscp_reg_req_t req_i,
    output logic           rsp_valid_o,
    output idscp_reg_rsp_t rsp_o,
    input  int unsigned    ready_pct
);

  logic        [31:0] regs           [64];
  int unsigned        wait_left;
  bit                 busy;
  int unsigned        violations = 0;
  int unsigned        accepted = 0;

  initial begin
    foreach (regs[i]) regs[i] = '0;
    busy = 1'b0;
    rsp_valid_o = 1'b0;
    rsp_o = '0;
    req_ready_o = 1'b0;
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy <= 1'b0;
      rsp_valid_o <= 1'b0;
      req_ready_o <= 1'b0;
    end else begin
      rsp_valid_o <= 1'b0;
      if (req_valid_i && req_ready_o) begin
        accepted++;
        if (busy) begin
          violations++;
          idscp_dv_pkg::idscp_dv_report::error("reg_responder",
                                               "[ASSERT FAILED] second request outstanding");
        end
        busy <= 1'b1;
        wait_left <= $urandom_range(2);
        rsp_o.err <= !((req_i.addr & ~32'hFF) == PeriphBase);
        rsp_o.rdata <= ((req_i.addr & ~32'hFF) == PeriphBase) ? regs[req_i.addr[7:2]] : '0;
        if ((req_i.addr & ~32'hFF) == PeriphBase && req_i.we) begin
          for (int b = 0; b < 4; b++) begin
            if (req_i.be[b]) regs[req_i.addr[7:2]][8*b+:8] <= req_i.wdata[8*b+:8];
          end
        end
      end
      if (busy && !(req_valid_i && req_ready_o)) begin
        if (wait_left == 0) begin
          rsp_valid_o <= 1'b1;
          busy <= 1'b0;
        end else begin
          wait_left <= wait_left - 1;
        end
      end
      req_ready_o <= ($urandom_range(99) < ready_pct);
    end
  end

endmodule
