// Control-core testbench: the register-port responder and the testbench registers.
//
// One request outstanding; a response 1 to 3 cycles after acceptance (ready low in a random
// +stall percent of cycles). Testbench registers (peripheral region, offsets from 0x0200_7000):
// * 0x000 interrupt lines: bits 3:0 meip, mtip, msip, ferr; bits 15:8 the delay in cycles before
//   the lines change; reads return the lines;
// * 0x100 + 8 t, 0x104 + 8 t: address and control (exec 0, load 1, store 2, action 4) of
//   trigger t, driven to the core's trig_i from the cycle after acceptance;
// * 0x200 voter self-test injection: a write holds inj_o (arm, double_err, bit_a, bit_b from
//   bits 16, 15, 6:0, 14:8) until inj_done_i, and counts the request (inj_requests);
// * 0xF00 never answers (the request is accepted, no response ever comes);
// * 0xF04 answers after LateCycles cycles with LateValue.
// Other addresses read zero.
module tb_ctrl_reg_responder #(
    parameter int unsigned LateCycles = 80,
    parameter logic [31:0] LateValue = 32'hBAD0_BAD0
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  int unsigned                      stall_pct_i,
    // Register port of the core
    input  logic                             req_valid_i,
    output logic                             req_ready_o,
    input  idscp_pkg::idscp_reg_req_t        req_i,
    output logic                             rsp_valid_o,
    output idscp_pkg::idscp_reg_rsp_t        rsp_o,
    // Testbench registers
    output logic                       [3:0] irq_lines_o,
    output idscp_pkg::idscp_dbg_trig_t       trig_o,
    output idscp_pkg::idscp_err_inj_t        inj_o,
    input  logic                             inj_done_i,
    output int unsigned                      inj_requests_o
);

  localparam logic [31:0] TbRegBase = 32'h0200_7000;

  logic                      [3:0] irq_pend_lines;
  int                              irq_pend_delay;
  bit                              busy;
  int                              wait_cycles;
  bit                              never;
  idscp_pkg::idscp_reg_rsp_t       pend;

  function automatic bit stall();
    return $urandom_range(99) < stall_pct_i;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_ready_o    <= 1'b0;
      rsp_valid_o    <= 1'b0;
      rsp_o          <= '0;
      busy           <= 1'b0;
      never          <= 1'b0;
      irq_lines_o    <= '0;
      irq_pend_delay <= -1;
      trig_o         <= '0;
      inj_o          <= '0;
      inj_requests_o <= 0;
    end else begin
      rsp_valid_o <= 1'b0;
      if (irq_pend_delay == 0) irq_lines_o <= irq_pend_lines;
      if (irq_pend_delay >= 0) irq_pend_delay <= irq_pend_delay - 1;
      if (inj_done_i) inj_o.arm <= 1'b0;
      if (busy && !never) begin
        if (wait_cycles == 0) begin
          rsp_valid_o <= 1'b1;
          rsp_o       <= pend;
          busy        <= 1'b0;
        end else begin
          wait_cycles <= wait_cycles - 1;
        end
      end else if (!busy && req_valid_i && req_ready_o) begin
        logic [11:0] offs;
        offs = req_i.addr[11:0];
        pend        <= '0;
        busy        <= 1'b1;
        wait_cycles <= $urandom_range(2);
        if (req_i.addr[31:12] == TbRegBase[31:12]) begin
          if (offs == 12'h000) begin
            if (req_i.we) begin
              irq_pend_lines <= req_i.wdata[3:0];
              irq_pend_delay <= int'(req_i.wdata[15:8]);
            end else begin
              pend.rdata <= {28'h0, irq_lines_o};
            end
          end else if ((offs >= 12'h100) && (offs < 12'h120) && req_i.we) begin
            int unsigned t;
            t = int'(offs[4:3]);
            if (offs[2]) begin
              trig_o.exec_en[t]    <= req_i.wdata[0];
              trig_o.load_en[t]    <= req_i.wdata[1];
              trig_o.store_en[t]   <= req_i.wdata[2];
              trig_o.action_exc[t] <= req_i.wdata[4];
            end else begin
              trig_o.addr[t] <= req_i.wdata;
            end
          end else if ((offs == 12'h200) && req_i.we) begin
            inj_o.arm        <= 1'b1;
            inj_o.double_err <= req_i.wdata[15];
            inj_o.bit_a      <= req_i.wdata[6:0];
            inj_o.bit_b      <= req_i.wdata[14:8];
            inj_requests_o   <= inj_requests_o + 1;
          end else if (offs == 12'hF00) begin
            never <= 1'b1;
          end else if (offs == 12'hF04) begin
            wait_cycles <= LateCycles;
            pend.rdata  <= LateValue;
          end
        end
      end
      req_ready_o <= !busy && !stall();
    end
  end

endmodule
