// Debug module abstract register access engine (one access at a time, any hart).
//
// An ABS_CMD write is checked in the cycle it is accepted: while busy, or to a hart past
// NumCtx, it is refused with kind 3; to a hart that is not halted for the debugger (running,
// in reset, resuming, or owned by the context channel) with kind 1; with a register number the
// hart does not implement with kind 2. A refusal sets ABS_STATUS.ERR and issues nothing.
// Otherwise busy rises and, from the next cycle, that hart's reg_req is presented with the
// number, the write bit and ABS_DATA, all from flops, until its reg_ack; in the ack cycle a
// read loads reg_rdata into ABS_DATA and busy falls. If the hart leaves the halt before it
// acknowledges (a reset by the hart run controller), the access ends with kind 1, so the engine
// never waits for a hart that cannot answer. ABS_DATA cannot be written while busy (kind 3).
// Latency: the request reaches the hart one cycle after the ABS_CMD write; with the
// control core's one-cycle answer the access ends three cycles after the write.
module idscp_dbg_abs
  import idscp_pkg::*;
  import idscp_dbg_pkg::*;
#(
    parameter int unsigned NumCtx = 5
) (
    input  logic                       clk_i,
    // verilator lint_off SYNCASYNCNET
    input  logic                       rst_ni,   // also sampled by assertions
    // verilator lint_on SYNCASYNCNET
    // Register writes from the APB port
    input  dbg_wr_t                    wr_i,
    // Per-hart state and answers
    input  logic    [NumCtx-1:0]       avail_i,  // halted for the debugger
    input  logic    [NumCtx-1:0]       ack_i,
    input  logic    [NumCtx-1:0][31:0] rdata_i,
    // Requests to the hart controllers
    output logic    [NumCtx-1:0]       req_o,
    output logic                       we_o,
    output logic    [       5:0]       reg_o,
    output logic    [      31:0]       wdata_o,
    // Registers for the read multiplexer
    output logic    [      31:0]       data_o,   // ABS_DATA
    output logic    [      31:0]       status_o  // ABS_STATUS
);

  `include "idscp_assert.svh"
  import idscp_reg_pkg::*;

  logic         [NumCtx-1:0] req_q;
  logic         [NumCtx-1:0] req_d;
  logic                      busy_q;
  logic                      busy_d;
  logic                      we_q;
  logic         [       5:0] reg_q;
  logic                      cmd_en;
  logic         [      31:0] data_q;
  logic         [      31:0] data_d;
  logic                      data_en;
  logic                      err_q;
  dbg_abs_err_e              kind_q;
  logic                      err_d;
  dbg_abs_err_e              kind_d;

  logic         [      31:0] cmd;
  logic         [CtxIdW-1:0] cmd_hart;
  logic         [       5:0] cmd_reg;
  logic                      cmd_write;
  logic                      cmd_valid;
  logic                      data_write;
  dbg_abs_err_e              refuse;
  logic                      ack;
  logic                      lost;
  logic         [      31:0] ack_rdata;

  // Fields of the command; bytes not written read as zero.
  assign cmd        = wr_i.data & wr_i.be_bits;
  assign cmd_hart   = cmd[DbgAbsCmdHartLsb+:CtxIdW];
  assign cmd_reg    = cmd[DbgAbsCmdRegLsb+:6];
  assign cmd_write  = cmd[DbgAbsCmdWriteLsb];
  assign cmd_valid  = wr_i.valid && (wr_i.sel == SelAbsCmd);
  assign data_write = wr_i.valid && (wr_i.sel == SelAbsData);

  always_comb begin : p_check
    logic cmd_avail;
    cmd_avail = 1'b0;
    for (int unsigned c = 0; c < NumCtx; c++) begin
      if (32'(cmd_hart) == c) cmd_avail = avail_i[c];
    end
    refuse = AbsErrNone;
    if (busy_q || (32'(cmd_hart) >= NumCtx)) begin
      refuse = AbsErrBusyHart;
    end else if (!cmd_avail) begin
      refuse = AbsErrNotHalt;
    end else if (!reg_exists(cmd_hart == '0, cmd_reg)) begin
      refuse = AbsErrNoReg;
    end
  end

  // The acknowledge of the hart being accessed, and a hart that left the halt meanwhile.
  always_comb begin : p_answer
    ack       = 1'b0;
    lost      = 1'b0;
    ack_rdata = '0;
    for (int unsigned c = 0; c < NumCtx; c++) begin
      if (req_q[c]) begin
        ack       = ack_i[c];
        lost      = !ack_i[c] && !avail_i[c];
        ack_rdata = rdata_i[c];
      end
    end
  end

  always_comb begin : p_next
    req_d   = req_q;
    busy_d  = busy_q;
    cmd_en  = 1'b0;
    err_d   = err_q;
    kind_d  = kind_q;
    data_en = 1'b0;
    data_d  = data_q;
    if (busy_q && (ack || lost)) begin
      req_d  = '0;
      busy_d = 1'b0;
      if (ack && !we_q) begin
        data_en = 1'b1;
        data_d  = ack_rdata;
      end
      if (lost) begin
        err_d  = 1'b1;
        kind_d = AbsErrNotHalt;
      end
    end
    if (cmd_valid) begin
      if (refuse != AbsErrNone) begin
        err_d  = 1'b1;
        kind_d = refuse;
      end else begin
        cmd_en = 1'b1;
        busy_d = 1'b1;
        for (int unsigned c = 0; c < NumCtx; c++) begin
          req_d[c] = (32'(cmd_hart) == c);
        end
      end
    end
    if (data_write) begin
      if (busy_q) begin
        err_d  = 1'b1;
        kind_d = AbsErrBusyHart;
      end else begin
        data_en = 1'b1;
        data_d  = reg_write_masked(data_q, wr_i.data, wr_i.be_bits, DbgAbsDataWrMask);
      end
    end
    if (wr_i.valid && (wr_i.sel == SelAbsStatus) && wr_i.be_bits[DbgAbsStatusErrLsb] &&
        wr_i.data[DbgAbsStatusErrLsb] && !(cmd_valid || data_write || lost)) begin
      err_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_ctrl_regs
    if (!rst_ni) begin
      req_q  <= '0;
      busy_q <= 1'b0;
      err_q  <= 1'b0;
      kind_q <= AbsErrNone;
    end else begin
      req_q  <= req_d;
      busy_q <= busy_d;
      err_q  <= err_d;
      kind_q <= kind_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_cmd_regs
    if (!rst_ni) begin
      we_q  <= 1'b0;
      reg_q <= '0;
    end else if (cmd_en) begin
      we_q  <= cmd_write;
      reg_q <= cmd_reg;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_data_reg
    if (!rst_ni) begin
      data_q <= '0;
    end else if (data_en) begin
      data_q <= data_d;
    end
  end

  always_comb begin : p_status
    status_o                                                   = '0;
    status_o[DbgAbsStatusBusyLsb]                              = busy_q;
    status_o[DbgAbsStatusErrLsb]                               = err_q;
    status_o[DbgAbsStatusErrKindLsb+:DbgAbsStatusErrKindWidth] = kind_q;
  end

  assign req_o   = req_q;
  assign we_o    = we_q;
  assign reg_o   = reg_q;
  assign wdata_o = data_q;
  assign data_o  = data_q;

  // The trigger instance of a write concerns the trigger registers only.
  logic unused_wr_trig;
  assign unused_wr_trig = ^wr_i.trig;

  `IDSCP_ASSERT(ReqOneHot, $onehot0(req_q))
  `IDSCP_ASSERT(ReqOnlyBusy, (req_q != '0) == busy_q)
  `IDSCP_ASSERT(AckOnlyRequested, (ack_i & ~req_q) == '0)
  `IDSCP_ASSERT_KNOWN(ReqKnown, req_o)
  `IDSCP_ASSERT_KNOWN(StatusKnown, status_o)

endmodule
