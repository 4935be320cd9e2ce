// Control-core testbench: the register-port responder and the testbench registers.
//
// Stands in for the peripheral crossbar and its targets, as seen by a requester that tags its
// requests: each accepted request is answered 1 to 3 cycles later with its tag, independently
// of the requests before it (ready low in a random +stall percent of cycles, and while four
// answers are pending). Testbench registers (peripheral
// region, offsets from 0x0200_7000):
// * 0x000 interrupt lines: bits 3:0 meip, mtip, msip, ferr; bits 15:8 the delay in cycles before
//   the lines change; reads return the lines;
// * 0x100 + 8 t, 0x104 + 8 t: address and control (exec 0, load 1, store 2, action 4) of
//   trigger t, driven to the core's trig_i from the cycle after acceptance;
// * 0x200 voter self-test injection: a write holds inj_o (arm, double_err, bit_a, bit_b from
//   bits 16, 15, 6:0, 14:8) until inj_done_i, and counts the request (inj_requests);
// * 0x300 a read/write scratch register (reset 0);
// * 0xF00 never answers (the request is accepted, no response ever comes);
// * 0xF04 answers after LateCycles cycles with LateValue;
// * 0xF08 answers after SlowCycles cycles with SlowValue.
// Other addresses read zero. Responses due in the same cycle leave one per cycle, oldest
// first.
module tb_ctrl_reg_responder #(
    parameter int unsigned LateCycles = 80,
    parameter logic [31:0] LateValue = 32'hBAD0_BAD0,
    parameter int unsigned SlowCycles = 40,
    parameter logic [31:0] SlowValue = 32'h0F08_0F08
) (
    input  logic                                                clk_i,
    input  logic                                                rst_ni,
    input  int unsigned                                         stall_pct_i,
    // Register port of the core
    input  logic                                                req_valid_i,
    output logic                                                req_ready_o,
    input  idscp_pkg::idscp_reg_req_t                           req_i,
    input  logic                       [idscp_pkg::RegTagW-1:0] req_tag_i,
    output logic                                                rsp_valid_o,
    output idscp_pkg::idscp_reg_rsp_t                           rsp_o,
    output logic                       [idscp_pkg::RegTagW-1:0] rsp_tag_o,
    // Testbench registers
    output logic                       [                   3:0] irq_lines_o,
    output idscp_pkg::idscp_dbg_trig_t                          trig_o,
    output idscp_pkg::idscp_err_inj_t                           inj_o,
    input  logic                                                inj_done_i,
    output int unsigned                                         inj_requests_o
);

  localparam logic [31:0] TbRegBase = 32'h0200_7000;

  typedef struct {
    longint unsigned               due;
    idscp_pkg::idscp_reg_rsp_t     rsp;
    logic [idscp_pkg::RegTagW-1:0] tag;
  } pend_t;

  logic            [ 3:0] irq_pend_lines;
  int                     irq_pend_delay;
  logic            [31:0] scratch;
  longint unsigned        now;
  pend_t                  pend_q         [$];

  function automatic bit stall();
    return $urandom_range(99) < stall_pct_i;
  endfunction

  // Index of the oldest response due by cycle t, or -1.
  function automatic int due_idx(longint unsigned t);
    foreach (pend_q[i]) if (pend_q[i].due <= t) return i;
    return -1;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_ready_o    <= 1'b0;
      rsp_valid_o    <= 1'b0;
      rsp_o          <= '0;
      rsp_tag_o      <= '0;
      irq_lines_o    <= '0;
      irq_pend_delay <= -1;
      trig_o         <= '0;
      inj_o          <= '0;
      inj_requests_o <= 0;
      scratch        <= '0;
      now = 0;
      pend_q.delete();
    end else begin
      int k;
      now++;
      rsp_valid_o <= 1'b0;
      if (irq_pend_delay == 0) irq_lines_o <= irq_pend_lines;
      if (irq_pend_delay >= 0) irq_pend_delay <= irq_pend_delay - 1;
      if (inj_done_i) inj_o.arm <= 1'b0;
      k = due_idx(now);
      if (k >= 0) begin
        rsp_valid_o <= 1'b1;
        rsp_o       <= pend_q[k].rsp;
        rsp_tag_o   <= pend_q[k].tag;
        pend_q.delete(k);
      end
      if (req_valid_i && req_ready_o) begin
        logic  [11:0] offs;
        pend_t        p;
        bit           never;
        offs  = req_i.addr[11:0];
        never = 1'b0;
        p.rsp = '0;
        p.tag = req_tag_i;
        p.due = now + 64'($urandom_range(3, 1));
        if (req_i.addr[31:12] == TbRegBase[31:12]) begin
          if (offs == 12'h000) begin
            if (req_i.we) begin
              irq_pend_lines <= req_i.wdata[3:0];
              irq_pend_delay <= int'(req_i.wdata[15:8]);
            end else begin
              p.rsp.rdata = {28'h0, irq_lines_o};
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
          end else if (offs == 12'h300) begin
            if (req_i.we) begin
              for (int b = 0; b < 4; b++) begin
                if (req_i.be[b]) scratch[8*b+:8] <= req_i.wdata[8*b+:8];
              end
            end else begin
              p.rsp.rdata = scratch;
            end
          end else if (offs == 12'hF00) begin
            never = 1'b1;
          end else if (offs == 12'hF04) begin
            p.due       = now + 64'(LateCycles);
            p.rsp.rdata = LateValue;
          end else if (offs == 12'hF08) begin
            p.due       = now + 64'(SlowCycles);
            p.rsp.rdata = SlowValue;
          end
        end
        if (!never) pend_q.push_back(p);
      end
      // At most four answers pending (a target that never answers holds none).
      req_ready_o <= !stall() && (pend_q.size() < 4);
    end
  end

endmodule
