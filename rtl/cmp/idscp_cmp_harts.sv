// Compute pipeline per-hart state: register file, register-file error injection, CSRs and run
// state of each of NumHarts harts.
//
// Register read (RR, combinational): every hart's register file reads rs1, rs2 and rs2 + 1 of
// the RR instruction (the even and odd banks, idscp_cmp_regfile), and the RR hart's words are
// selected; a halted hart lends its read port A to debug. Register write: WB (one register, or
// both registers of a Zilsd LD in one cycle), the divider's result or a debug write, never two
// in one cycle for one hart; an armed injection inverts bits of the hart's next write. CSRs
// (idscp_cmp_csr): read by the WB instruction of the hart, or by debug while halted; written
// on the edge. Run state (idscp_cmp_hart_ctl): WFI, park, stop, debug, architectural pc, issue
// permission, front-end sleep and status. Every event from WB takes effect on the edge. Each
// register file's scrubber requests its events here (scrub_req_o); a WB parity stop marks the
// registers it names as reported in the hart's scrubber.
// Redirect index 1 (combinational): WB's redirect, or else the resume of one hart (fixed
// priority, lowest hart first) to its saved pc.
module idscp_cmp_harts
  import idscp_pkg::*;
  import idscp_cmp_pkg::*;
  import idscp_cmp_pipe_pkg::*;
#(
    parameter int unsigned NumHarts = 4
) (
    input logic clk_i,
    input logic rst_ni,
    // Hart run controller (rst_req registered at the core boundary)
    input idscp_hart_ctrl_t [NumHarts-1:0] hart_ctrl_i,
    output idscp_hart_status_t [NumHarts-1:0] hart_status_o,
    input logic [NumHarts-1:0] lsu_hart_idle_i,
    input logic [NumHarts-1:0] lsu_unc_pend_i,  // an uncached access awaits its re-issue
    output logic [NumHarts-1:0] lsu_unc_hold_o,  // the hart halts: start no uncached access
    input logic [NumHarts-1:0] fe_idle_i,
    input logic [NumHarts-1:0] lsu_wake_i,
    input idscp_irq_t [NumHarts-1:0] irq_i,
    // RR: register read of the RR instruction
    input logic [HartIdW-1:0] rr_hart_i,
    input logic [RegAddrW-1:0] rr_rs1_i,
    input logic [RegAddrW-1:0] rr_rs2_i,
    output logic [31:0] rr_rs1_o,
    output logic rr_rs1_perr_o,
    output logic [31:0] rr_rs2_o,
    output logic rr_rs2_perr_o,
    output logic [31:0] rr_rs3_o,  // rs2 + 1
    output logic rr_rs3_perr_o,
    // Issue and occupancy
    input logic [NumHarts-1:0] issued_i,
    input logic [NumHarts-1:0] issue_take_i,  // issued, not killed
    input logic [NumHarts-1:0] inflight_i,
    output logic [NumHarts-1:0] issue_allow_o,
    output logic [NumHarts-1:0] trig_skip_o,
    output logic [NumHarts-1:0] sleep_o,
    output logic [NumHarts-1:0] retry_o,  // flush, re-execute
    // WB
    input logic wb_valid_i,
    input logic [HartIdW-1:0] wb_hart_i,
    input logic [31:0] wb_pc_i,
    input dec_t wb_dec_i,
    input logic wb_commit_i,
    input logic wb_trap_i,
    input logic wb_replay_i,
    input logic wb_retry_i,  // commit withdrawn
    input logic wb_stop_i,
    input logic [RegAddrW-1:0] wb_perr_reg_i,  // the stop's register
    input logic wb_perr_two_i,  // and a second one
    input logic [RegAddrW-1:0] wb_perr_reg2_i,
    input logic wb_dbg_halt_i,
    input logic wb_skip_i,  // WB trigger skip
    input logic [31:0] wb_next_pc_i,
    input logic [31:0] wb_trap_cause_i,
    input logic [31:0] wb_trap_tval_i,
    input logic wb_rd_write_i,
    input logic [31:0] wb_rd_value_i,
    input logic [31:0] wb_rd_value_hi_i,
    input logic wb_csr_we_i,
    input logic [31:0] wb_csr_wdata_i,
    input logic wb_redirect_i,
    input logic [31:0] wb_redirect_pc_i,
    output redirect_t redirect_o,  // index 1
    // Divider result write
    input logic div_wb_i,
    input logic [HartIdW-1:0] div_hart_i,
    input logic div_rd_we_i,
    input logic [RegAddrW-1:0] div_rd_i,
    input logic [31:0] div_result_i,
    // CSR state to WB and MEM
    output priv_e [NumHarts-1:0] csr_priv_o,
    output logic [NumHarts-1:0][31:0] csr_mtvec_o,
    output logic [NumHarts-1:0][31:0] csr_mepc_o,
    output logic [NumHarts-1:0][31:0] csr_rdata_o,
    output logic [NumHarts-1:0] csr_irq_take_o,
    output logic [NumHarts-1:0][CauseW-1:0] csr_irq_cause_o,
    // Debug
    input idscp_dbg_req_t [NumHarts-1:0] dbg_req_i,
    output idscp_dbg_rsp_t [NumHarts-1:0] dbg_rsp_o,
    // Register-file error injection
    input idscp_err_inj_t [NumHarts-1:0] inj_i,
    output logic [NumHarts-1:0] inj_done_o,
    // Register-file scrubbers: event requests, held until granted
    output logic [NumHarts-1:0] scrub_req_o,
    output logic [NumHarts-1:0][RegAddrW-1:0] scrub_reg_o,
    input logic [NumHarts-1:0] scrub_gnt_i
);

  `include "idscp_assert.svh"

  `IDSCP_PARAM_CHECK(gen_harts_check, (NumHarts >= 1) && (NumHarts <= MaxHarts),
                     "idscp_cmp_harts: NumHarts must be 1 to 4")

  logic [NumHarts-1:0][31:0] rf_a_data;
  logic [NumHarts-1:0]       rf_a_perr;
  logic [NumHarts-1:0][31:0] rf_b_data;
  logic [NumHarts-1:0]       rf_b_perr;
  logic [NumHarts-1:0][31:0] rf_c_data;
  logic [NumHarts-1:0]       rf_c_perr;
  logic [NumHarts-1:0]       resume_req;
  logic [NumHarts-1:0][31:0] resume_pc;
  logic [NumHarts-1:0]       resume_gnt;

  for (genvar h = 0; h < NumHarts; h++) begin : gen_hart
    logic                wb_same;
    logic                wb_live;
    logic                in_reset;
    // Register file
    logic [RegAddrW-1:0] rd_a_addr;
    logic                wb_we;
    logic                div_we;
    logic                rf_we;
    logic [RegAddrW-1:0] rf_waddr;
    logic                rf_wpair;
    logic [        31:0] rf_wdata;
    logic [        32:0] rf_wflip;
    logic [        31:0] rf_mark;
    logic                dbg_rf_active;
    logic [RegAddrW-1:0] dbg_rf_addr;
    logic                dbg_rf_we;
    logic [        31:0] dbg_rf_wdata;
    // CSR port
    logic                dbg_csr_active;
    logic [        11:0] dbg_csr_addr;
    logic                dbg_csr_we;
    logic [        11:0] dbg_csr_waddr;
    logic [        31:0] dbg_csr_wdata;
    logic [        31:0] dbg_csr_rdata;
    logic                irq_pending;
    logic                irq_take_raw;  // the CSRs would take an interrupt
    logic                irq_step_mask;  // ... but a step without stepie masks it

    assign in_reset = hart_ctrl_i[h].rst_req;
    assign wb_same  = wb_valid_i && (wb_hart_i == HartIdW'(h));
    assign wb_live  = wb_same && !in_reset;

    // A halted hart has nothing in RR: debug borrows its read port A.
    assign rd_a_addr = dbg_rf_active ? dbg_rf_addr : rr_rs1_i;

    // Writers: WB commit, divider result, or debug (the divider's hart issues nothing while it
    // waits, a halted hart has nothing in flight).
    assign wb_we    = wb_commit_i && wb_rd_write_i && (wb_hart_i == HartIdW'(h));
    assign div_we   = div_wb_i && div_rd_we_i && (div_hart_i == HartIdW'(h));
    // The retry arrives with the load data: it gates only the final write enable.
    assign rf_we    = (wb_we && !wb_retry_i) || div_we || dbg_rf_we;
    assign rf_waddr = wb_we ? wb_dec_i.rd : div_we ? div_rd_i : dbg_rf_addr;
    assign rf_wpair = wb_we && wb_dec_i.pair;
    assign rf_wdata = wb_we ? wb_rd_value_i : div_we ? div_result_i : dbg_rf_wdata;

    // A parity stop of the hart names the registers its read found failing: the scrubber does
    // not report them again (the stopped hart does not write them before its reset).
    always_comb begin
      rf_mark = '0;
      if (wb_live && wb_stop_i) begin
        rf_mark[wb_perr_reg_i] = 1'b1;
        if (wb_perr_two_i) begin
          rf_mark[wb_perr_reg2_i] = 1'b1;
        end
      end
    end

    idscp_cmp_regfile u_regfile (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .clear_i     (in_reset),
        .rd_a_addr_i (rd_a_addr),
        .rd_a_data_o (rf_a_data[h]),
        .rd_a_perr_o (rf_a_perr[h]),
        .rd_b_addr_i (rr_rs2_i),
        .rd_b_data_o (rf_b_data[h]),
        .rd_b_perr_o (rf_b_perr[h]),
        .rd_c_data_o (rf_c_data[h]),
        .rd_c_perr_o (rf_c_perr[h]),
        .wr_en_i     (rf_we),
        .wr_addr_i   (rf_waddr),
        .wr_pair_i   (rf_wpair),
        .wr_data_i   (rf_wdata),
        .wr_data_hi_i(wb_rd_value_hi_i),
        .wr_flip_i   (rf_wflip),
        .scrub_req_o (scrub_req_o[h]),
        .scrub_reg_o (scrub_reg_o[h]),
        .scrub_gnt_i (scrub_gnt_i[h]),
        .scrub_mark_i(rf_mark)
    );

    // The hart's next register write of x1 to x31 (WB, the divider or debug) stores its word
    // (the even register's word of a pair) with the armed bits inverted.
    idscp_cmp_rf_inj u_rf_inj (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .inj_i (inj_i[h]),
        .we_i  (rf_we && (rf_waddr != '0)),
        .flip_o(rf_wflip),
        .done_o(inj_done_o[h])
    );

    `IDSCP_ASSERT(RfOneWriter, $onehot0({wb_we, div_we, dbg_rf_we}))

    // A halted hart has nothing in WB, so an abstract CSR write borrows the hart's CSR write
    // port; its read has a port of its own.
    idscp_cmp_csr #(
        .HartIndex(h)
    ) u_csr (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .clear_i(in_reset),
        .irq_i(irq_i[h]),
        .rd_addr_i(wb_dec_i.csr_addr),
        .rd_data_o(csr_rdata_o[h]),
        .dbg_rd_addr_i(dbg_csr_addr),
        .dbg_rd_data_o(dbg_csr_rdata),
        .wr_en_i((wb_same && wb_csr_we_i) || dbg_csr_we),
        .wr_addr_i(dbg_csr_we ? dbg_csr_waddr : wb_dec_i.csr_addr),
        .wr_data_i(dbg_csr_we ? dbg_csr_wdata : wb_csr_wdata_i),
        .trap_i(wb_same && wb_trap_i),
        .trap_cause_i(wb_trap_cause_i),
        .trap_tval_i(wb_trap_tval_i),
        .trap_epc_i(wb_pc_i),
        .mret_i(wb_same && wb_commit_i && wb_dec_i.is_mret),
        .retire_i     ((wb_same && wb_commit_i && !wb_retry_i && !wb_dec_i.is_div) ||
                       (div_wb_i && (div_hart_i == HartIdW'(h)))),
        .priv_o(csr_priv_o[h]),
        .mtvec_o(csr_mtvec_o[h]),
        .mepc_o(csr_mepc_o[h]),
        .irq_pending_o(irq_pending),
        .irq_take_o(irq_take_raw),
        .irq_cause_o(csr_irq_cause_o[h])
    );

    idscp_cmp_hart_ctl u_hart_ctl (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .hart_ctrl_i     (hart_ctrl_i[h]),
        .hart_status_o   (hart_status_o[h]),
        .lsu_idle_i      (lsu_hart_idle_i[h]),
        .lsu_unc_pend_i  (lsu_unc_pend_i[h]),
        .unc_hold_o      (lsu_unc_hold_o[h]),
        .pc_we_i         (wb_live && ((wb_commit_i && !wb_retry_i) || wb_trap_i)),
        .pc_wdata_i      (wb_next_pc_i),
        .wfi_i           (wb_live && wb_commit_i && wb_dec_i.is_wfi),
        .park_i          (wb_live && wb_replay_i),
        .stop_i          (wb_live && wb_stop_i),
        .irq_pending_i   (irq_pending),
        .lsu_wake_i      (lsu_wake_i[h]),
        .inflight_i      (inflight_i[h]),
        .issued_i        (issued_i[h]),
        .issue_take_i    (issue_take_i[h]),
        .fe_idle_i       (fe_idle_i[h]),
        .trig_halt_i     (wb_live && wb_dbg_halt_i),
        .retry_i         (wb_live && wb_retry_i),
        .retry_o         (retry_o[h]),
        .replay_skip_i   (wb_live && (wb_replay_i || (wb_retry_i && wb_skip_i))),
        .trig_skip_o     (trig_skip_o[h]),
        .irq_mask_o      (irq_step_mask),
        .issue_allow_o   (issue_allow_o[h]),
        .sleep_o         (sleep_o[h]),
        .dbg_req_i       (dbg_req_i[h]),
        .dbg_rsp_o       (dbg_rsp_o[h]),
        .resume_req_o    (resume_req[h]),
        .resume_pc_o     (resume_pc[h]),
        .resume_gnt_i    (resume_gnt[h]),
        .dbg_rf_active_o (dbg_rf_active),
        .dbg_rf_addr_o   (dbg_rf_addr),
        .dbg_rf_rdata_i  (rf_a_data[h]),
        .dbg_rf_we_o     (dbg_rf_we),
        .dbg_rf_wdata_o  (dbg_rf_wdata),
        .priv_i          (csr_priv_o[h]),
        .dbg_csr_active_o(dbg_csr_active),
        .dbg_csr_addr_o  (dbg_csr_addr),
        .dbg_csr_rdata_i (dbg_csr_rdata),
        .dbg_csr_we_o    (dbg_csr_we),
        .dbg_csr_waddr_o (dbg_csr_waddr),
        .dbg_csr_wdata_o (dbg_csr_wdata)
    );

    // A single step with dcsr.stepie = 0 takes no interrupt (one gate behind the CSR's
    // registered enables; the mask comes from the hart's debug state flops).
    assign csr_irq_take_o[h] = irq_take_raw && !irq_step_mask;

    `IDSCP_ASSERT(DbgCsrNoWb, dbg_csr_active |-> !wb_same)
  end

  // The RR hart's words (the hart index is always below NumHarts).
  always_comb begin
    rr_rs1_o      = rf_a_data[0];
    rr_rs1_perr_o = rf_a_perr[0];
    rr_rs2_o      = rf_b_data[0];
    rr_rs2_perr_o = rf_b_perr[0];
    rr_rs3_o      = rf_c_data[0];
    rr_rs3_perr_o = rf_c_perr[0];
    for (int unsigned h = 0; h < NumHarts; h++) begin
      if (rr_hart_i == HartIdW'(h)) begin
        rr_rs1_o      = rf_a_data[h];
        rr_rs1_perr_o = rf_a_perr[h];
        rr_rs2_o      = rf_b_data[h];
        rr_rs2_perr_o = rf_b_perr[h];
        rr_rs3_o      = rf_c_data[h];
        rr_rs3_perr_o = rf_c_perr[h];
      end
    end
  end

  // Redirect index 1: WB, or a debug resume when WB does not redirect.
  localparam int unsigned SelW = (NumHarts > 1) ? $clog2(NumHarts) : 1;

  logic [HartIdW-1:0] resume_idx;
  logic [   SelW-1:0] resume_gnt_idx;

  idscp_arb_fixed #(
      .N(NumHarts)
  ) u_resume_arb (
      .req_i    (wb_redirect_i ? '0 : resume_req),
      .gnt_o    (resume_gnt),
      .gnt_idx_o(resume_gnt_idx)
  );

  assign resume_idx = HartIdW'(resume_gnt_idx);

  always_comb begin
    redirect_o.valid = wb_redirect_i || (|resume_gnt);
    redirect_o.hart  = wb_redirect_i ? wb_hart_i : resume_idx;
    redirect_o.pc    = wb_redirect_pc_i;
    if (!wb_redirect_i) begin
      for (int unsigned h = 0; h < NumHarts; h++) begin
        if (resume_idx == HartIdW'(h)) begin
          redirect_o.pc = resume_pc[h];
        end
      end
    end
  end

  `IDSCP_ASSERT(ResumeGntOneHot, $onehot0(resume_gnt))

  // Of the WB decode only the destination, the CSR address and the kinds above are used here.
  logic unused_wb_dec;
  assign unused_wb_dec = ^{wb_dec_i.illegal, wb_dec_i.rs1_used, wb_dec_i.rs2_used,
                           wb_dec_i.rs3_used, wb_dec_i.rd_we, wb_dec_i.rs1, wb_dec_i.rs2,
                           wb_dec_i.res_sel, wb_dec_i.alu_op, wb_dec_i.opa_sel, wb_dec_i.opb_sel,
                           wb_dec_i.imm, wb_dec_i.is_branch, wb_dec_i.br_op, wb_dec_i.is_jal,
                           wb_dec_i.is_jalr, wb_dec_i.is_lsu, wb_dec_i.lsu_op, wb_dec_i.amo,
                           wb_dec_i.lsu_size, wb_dec_i.lsu_sign_ext, wb_dec_i.is_mul,
                           wb_dec_i.mul_op, wb_dec_i.div_op, wb_dec_i.is_csr, wb_dec_i.csr_op,
                           wb_dec_i.csr_write, wb_dec_i.is_ecall, wb_dec_i.is_ebreak};

  `IDSCP_ASSERT_KNOWN(StatusKnown, hart_status_o)
  `IDSCP_ASSERT_KNOWN(DbgRspKnown, dbg_rsp_o)
  `IDSCP_ASSERT_KNOWN(InjDoneKnown, inj_done_o)
  `IDSCP_ASSERT_KNOWN(SleepKnown, sleep_o)

endmodule
