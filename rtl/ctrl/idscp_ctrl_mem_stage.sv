// Control-core memory and write-back stage (MEM/WB), with the EX/MEM register.
//
// The commit point of the core. In the first cycle of an instruction (MwExec) a halt request,
// then an enabled interrupt, then an execute trigger, then an exception from IF/ID, then a
// load or store trigger is taken instead of it (a trigger halts, or takes a breakpoint
// exception, per its action; none fires while trig_skip_i). A load or
// store then checks alignment, region and PMP on its registered address and drives the TCM
// data port, the register port or the AXI4 port through idscp_ctrl_mem_ports; it holds the
// request until accepted (MwAccess), waits for the response (MwResp), registers it after the
// lane select and commits or traps in MwFinish; a register-port or AXI4 access that waits
// longer than mtimeout ends in MwFinish with an access fault and an error event (the port
// drivers drop its late response). A CSR instruction reads its CSR in MwExec
// and writes it and rd in MwFinish. A WFI waits in MwWfi. Traps, MRET, FENCE.I, CSR writes
// and halts flush EX, ID and IF (mw_flush_o) and redirect fetch through the core's redirect
// register.
// Latency in MEM/WB: 1 cycle (ALU, branch, jump, MRET, FENCE), 2 (CSR), 3 + port latency
// beyond one cycle (TCM and register port), AXI4: request handshakes + response + 1.
// Every request stays stable until accepted; one access is outstanding at a time.
module idscp_ctrl_mem_stage
  import idscp_pkg::*;
  import idscp_axi_pkg::*;
  import idscp_ctrl_pkg::*;
#(
    parameter idscp_cfg_pkg::idscp_cfg_t Cfg = idscp_cfg_pkg::ServerMain
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [2:0] rst_tmr_ni,  // one reset per copy of the triplicated registers
    // From EX
    input logic ex_advance_i,
    input ctrl_mw_t ex_out_i,
    output logic mw_ready_o,  // EX may hand over in this cycle
    output logic mw_flush_o,  // flush EX, ID, IF; redirect
    output logic [31:1] mw_redirect_pc_o,
    // Forwarding to EX
    output logic mw_fwd_valid_o,
    output logic [GprAddrW-1:0] mw_fwd_rd_o,
    output logic mw_fwd_ready_o,
    output logic [31:0] mw_fwd_value_o,
    // Register-file write-back
    output logic wb_we_o,
    output logic [GprAddrW-1:0] wb_rd_o,
    output logic [31:0] wb_data_o,
    // CSR unit
    output logic [11:0] csr_addr_o,
    input logic [31:0] csr_rdata_i,
    output logic csr_we_o,
    output logic [31:0] csr_wdata_o,
    output logic trap_o,
    output logic [31:0] trap_cause_o,
    output logic [31:1] trap_epc_o,
    output logic [31:0] trap_tval_o,
    output logic mret_o,
    output logic retire_o,  // an instruction committed
    input ctrl_priv_e data_priv_i,  // privilege of loads and stores (mstatus.MPRV applied)
    input ctrl_pmp_cfg_t [NumPmp-1:0] pmp_cfg_i,
    input logic [NumPmp-1:0][31:0] pmp_addr_i,
    input logic [NumPmp-1:0][31:0] pmp_care_i,
    input logic irq_pending_i,  // an interrupt may be taken
    input logic [4:0] irq_cause_i,
    input logic wfi_wake_i,  // mip & mie is nonzero
    input logic [31:1] exc_target_i,  // mtvec base
    input logic [31:1] irq_target_i,  // mtvec base (+ 4 * cause if vectored)
    input logic [31:1] mepc_i,
    // Debug
    input logic dbg_halt_req_i,  // halt before the next instruction
    input logic dbg_step_i,  // single step: WFI does not wait
    input logic dbg_irq_mask_i,  // single step with dcsr.stepie = 0: interrupts masked
    output logic mw_halt_o,  // halt taken, pc is mw_redirect_pc_o
    output logic mw_halt_trig_o,  // the halt is a trigger's
    input logic dbg_ebreak_i,  // an EBREAK enters debug mode (dcsr.ebreakm / ebreaku)
    output logic mw_ebreak_o,  // the halt is an EBREAK's
    // Triggers
    input idscp_dbg_trig_t trig_i,
    input logic trig_skip_i,  // first instruction after a resume: no trigger fires
    output logic [NumTrig-1:0] trig_hit_o,  // triggers that fired, one-cycle pulses
    // Access time-out
    input logic [15:0] timeout_i,  // mtimeout, 0 disables
    output idscp_err_event_t err_timeout_o,
    // TCM data port
    output logic d_req_valid_o,
    input logic d_req_ready_i,
    output idscp_tcm_req_t d_req_o,
    input logic d_rsp_valid_i,
    input idscp_tcm_rsp_t d_rsp_i,
    // Register port
    output logic reg_req_valid_o,
    input logic reg_req_ready_i,
    output idscp_reg_req_t reg_req_o,
    output logic [RegTagW-1:0] reg_req_tag_o,
    input logic reg_rsp_valid_i,
    input idscp_reg_rsp_t reg_rsp_i,
    input logic [RegTagW-1:0] reg_rsp_tag_i,
    // AXI4 client port
    output axi_mgr_req_t axi_req_o,
    input axi_mgr_rsp_t axi_rsp_i,
    // Status and trace
    output logic sleeping_o,
    output idscp_trace_t trace_o,
    // Voter status
    output logic [MmMemW-1:0] mismatch_o  // per register
);

  `include "idscp_assert.svh"

  `IDSCP_PARAM_CHECK(gen_cfg_check, idscp_cfg_pkg::cfg_is_legal(Cfg),
                     "idscp_ctrl_mem_stage: illegal configuration")

  // Mismatch outputs of the register instances and of the port drivers, one slot each.
  localparam int unsigned MmState = 0;
  localparam int unsigned MmInsn = 1;
  localparam int unsigned MmRsp = 2;
  localparam int unsigned MmPorts = 3;  // MmPortsW slots
  localparam int unsigned NumMm = MmMemW;

  logic                       mw_valid_q;
  logic                       mw_valid_d;
  ctrl_mw_state_e             mw_state_q;
  ctrl_mw_state_e             mw_state_d;
  ctrl_mw_t                   mw_q;
  logic           [     31:0] mw_rsp_data_q;
  logic                       mw_rsp_err_q;
  logic           [     31:0] mw_rsp_data_d;
  logic                       mw_rsp_err_d;
  logic                       mw_rsp_en;
  logic           [NumMm-1:0] mm;

  // ------------------------------------------------------------------------------------------
  // Address checks of a load or store (on the registered address)
  // ------------------------------------------------------------------------------------------
  logic           [     31:0] mem_addr;
  logic                       mem_op;
  logic                       is_csr;
  logic                       misaligned;
  idscp_region_e              region;
  ctrl_port_e                 port;
  logic                       pmp_allow;
  logic                       mem_fault;

  assign mem_addr = mw_q.result;
  assign mem_op   = mw_q.load || mw_q.store;
  assign is_csr   = (mw_q.csr_op != CsrOpNone);

  always_comb begin : p_misaligned
    unique case (mw_q.mem_size)
      MemSizeHalf: misaligned = mem_addr[0];
      MemSizeWord: misaligned = (mem_addr[1:0] != 2'b00);
      default:     misaligned = 1'b0;
    endcase
  end

  assign region = decode_region(mem_addr, Cfg.ItcmBytes, Cfg.DtcmBytes);

  always_comb begin : p_port
    unique case (region)
      RegionItcm, RegionDtcm: port = PortTcm;
      RegionPeriph:           port = PortReg;
      RegionDev, RegionMem:   port = PortAxi;
      default:                port = PortNone;
    endcase
  end

  idscp_ctrl_pmp u_pmp (
      .cfg_i  (pmp_cfg_i),
      .addr_i (pmp_addr_i),
      .care_i (pmp_care_i),
      .priv_i (data_priv_i),
      .grain_i(mem_addr[31:2]),
      .acc_i  (mw_q.store ? PmpAccWrite : PmpAccRead),
      .allow_o(pmp_allow)
  );

  assign mem_fault = misaligned || (port == PortNone) || !pmp_allow;

  // ------------------------------------------------------------------------------------------
  // First-cycle decisions and commit
  // ------------------------------------------------------------------------------------------
  logic [        3:0] size_mask;
  logic [NumTrig-1:0] exec_hit;
  logic [NumTrig-1:0] data_hit;
  logic [NumTrig-1:0] fired;
  logic [        3:0] acc_bytes;
  logic               trig_exec;
  logic               trig_data;
  logic               trig_fire;
  logic               trig_halt;
  logic               trig_exc;
  logic               timed_out;

  logic               exec;
  logic               take_halt;
  logic               ebreak_dbg;
  logic               exc_trap;
  logic               ebreak_halt;
  logic               take_irq;
  logic               take_exc;
  logic               normal;
  logic               mem_start;
  logic               mem_trap;
  logic               req_active;
  logic               req_accept;
  logic               rsp_arrive;
  logic               wake;
  logic               commit;
  logic               trap;
  logic               serialize;

  // Triggers: execute before an exception from IF/ID, load/store only without one.
  idscp_ctrl_trig u_trig (
      .trig_i    (trig_i),
      .pc_i      (mw_q.pc),
      .addr_i    (mem_addr[31:2]),
      .load_i    (mw_q.load),
      .store_i   (mw_q.store),
      .bytes_i   (acc_bytes),
      .exec_hit_o(exec_hit),
      .data_hit_o(data_hit)
  );

  assign acc_bytes  = size_mask << mem_addr[1:0];
  assign trig_exec  = !trig_skip_i && (exec_hit != '0);
  assign trig_data  = !trig_skip_i && !mw_q.exc && (data_hit != '0);
  assign fired      = trig_exec ? exec_hit : data_hit;
  // Enter-debug wins over the exception when triggers of both actions fire together.
  assign trig_fire  = exec && !dbg_halt_req_i && !take_irq && (trig_exec || trig_data);
  assign trig_halt  = trig_fire && ((fired & ~trig_i.action_exc) != '0);
  assign trig_exc   = trig_fire && !trig_halt;
  assign trig_hit_o = trig_fire ? fired : '0;

  assign exec       = mw_valid_q && (mw_state_q == MwExec);
  assign take_halt  = exec && (dbg_halt_req_i || trig_halt || ebreak_halt);
  assign take_irq   = exec && !dbg_halt_req_i && irq_pending_i && !dbg_irq_mask_i;
  assign take_exc   = exec && !dbg_halt_req_i && !take_irq && !trig_fire && exc_trap;
  assign normal     = exec && !dbg_halt_req_i && !take_irq && !trig_fire && !mw_q.exc;
  assign mem_start  = normal && mem_op && !mem_fault;
  assign mem_trap   = normal && mem_op && mem_fault;
  assign wake       = wfi_wake_i || dbg_halt_req_i || dbg_step_i;

  // An EBREAK (the only breakpoint exception from IF/ID) enters debug mode at its own pc when
  // dcsr enables it for the current privilege, instead of trapping; a trigger or an interrupt
  // wins over it as over any exception.
  always_comb begin : p_ebreak_halt
    ebreak_dbg  = mw_q.exc && (mw_q.exc_cause == ExcBreakpoint) && dbg_ebreak_i;
    exc_trap    = mw_q.exc && !ebreak_dbg;
    ebreak_halt = exec && !dbg_halt_req_i && !take_irq && !trig_fire && ebreak_dbg;
  end

  always_comb begin : p_commit
    commit = 1'b0;
    unique case (mw_state_q)
      MwExec:   commit = normal && !mem_op && !is_csr && (!mw_q.wfi || wake);
      MwFinish: commit = !mw_rsp_err_q;
      MwWfi:    commit = wake;
      default:  commit = 1'b0;
    endcase
    commit = commit && mw_valid_q;
  end

  assign trap = take_irq || take_exc || trig_exc || mem_trap ||
                (mw_valid_q && (mw_state_q == MwFinish) && mw_rsp_err_q);
  assign serialize = commit && (mw_q.mret || mw_q.fence_i || (is_csr && mw_q.csr_write));

  assign mw_halt_o = take_halt;
  assign mw_halt_trig_o = trig_halt;
  assign mw_ebreak_o = ebreak_halt;
  assign mw_flush_o = trap || take_halt || serialize;
  assign mw_ready_o = !mw_valid_q || ((commit || trap || take_halt) && !mw_flush_o);
  assign retire_o = commit;

  // ------------------------------------------------------------------------------------------
  // Trap cause, value and redirect target
  // ------------------------------------------------------------------------------------------
  logic [31:0] pc_full;

  assign pc_full = {mw_q.pc, 1'b0};

  always_comb begin : p_trap
    trap_cause_o = '0;
    trap_tval_o  = '0;
    if (take_irq) begin
      trap_cause_o = {1'b1, 26'b0, irq_cause_i};
    end else if (trig_exc) begin
      trap_cause_o = {27'b0, ExcBreakpoint};
      trap_tval_o  = trig_exec ? pc_full : mem_addr;
    end else if (take_exc) begin
      trap_cause_o = {27'b0, mw_q.exc_cause};
      unique case (mw_q.exc_tval)
        TvalPc:      trap_tval_o = pc_full;
        TvalPcPlus2: trap_tval_o = pc_full + 32'd2;
        TvalInsn:    trap_tval_o = mw_q.insn;
        default:     trap_tval_o = '0;
      endcase
    end else if (mem_trap && misaligned) begin
      trap_cause_o = {27'b0, mw_q.store ? ExcStoreMisal : ExcLoadMisal};
      trap_tval_o  = mem_addr;
    end else begin
      trap_cause_o = {27'b0, mw_q.store ? ExcStoreAccess : ExcLoadAccess};
      trap_tval_o  = mem_addr;
    end
  end

  assign trap_o     = trap;
  assign trap_epc_o = mw_q.pc;
  assign mret_o     = commit && mw_q.mret;

  always_comb begin : p_redirect
    if (take_irq) begin
      mw_redirect_pc_o = irq_target_i;
    end else if (trap) begin
      mw_redirect_pc_o = exc_target_i;
    end else if (take_halt) begin
      mw_redirect_pc_o = mw_q.pc;
    end else if (mw_q.mret) begin
      mw_redirect_pc_o = mepc_i;
    end else begin
      mw_redirect_pc_o = mw_q.pc_next;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Port drivers and response select; the response (or, for a CSR instruction, the CSR value
  // read in MwExec) is registered in u_mw_rsp_q.
  // ------------------------------------------------------------------------------------------
  logic        rsp_wait;
  logic [31:0] port_rsp_data;
  logic        port_rsp_err;

  assign req_active = mem_start || (mw_valid_q && (mw_state_q == MwAccess));
  assign rsp_wait   = mw_valid_q && (mw_state_q == MwResp);

  idscp_ctrl_mem_ports u_ports (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .rst_tmr_ni     (rst_tmr_ni),
      .req_active_i   (req_active),
      .rsp_wait_i     (rsp_wait),
      .req_wait_i     (mw_valid_q && (mw_state_q == MwAccess)),
      .port_i         (port),
      .region_i       (region),
      .addr_i         (mem_addr),
      .load_i         (mw_q.load),
      .store_i        (mw_q.store),
      .size_i         (mw_q.mem_size),
      .store_data_i   (mw_q.store_data),
      .priv_i         (data_priv_i),
      .req_accept_o   (req_accept),
      .rsp_arrive_o   (rsp_arrive),
      .rsp_data_o     (port_rsp_data),
      .rsp_err_o      (port_rsp_err),
      .size_mask_o    (size_mask),
      .timeout_i      (timeout_i),
      .timed_out_o    (timed_out),
      .d_req_valid_o  (d_req_valid_o),
      .d_req_ready_i  (d_req_ready_i),
      .d_req_o        (d_req_o),
      .d_rsp_valid_i  (d_rsp_valid_i),
      .d_rsp_i        (d_rsp_i),
      .reg_req_valid_o(reg_req_valid_o),
      .reg_req_ready_i(reg_req_ready_i),
      .reg_req_o      (reg_req_o),
      .reg_req_tag_o  (reg_req_tag_o),
      .reg_rsp_valid_i(reg_rsp_valid_i),
      .reg_rsp_i      (reg_rsp_i),
      .reg_rsp_tag_i  (reg_rsp_tag_i),
      .axi_req_o      (axi_req_o),
      .axi_rsp_i      (axi_rsp_i),
      .mismatch_o     (mm[MmPorts+:MmPortsW])
  );

  always_comb begin : p_response
    mw_rsp_en = rsp_arrive || timed_out || (normal && is_csr);
    if (normal && is_csr) begin
      mw_rsp_data_d = csr_rdata_i;
      mw_rsp_err_d  = 1'b0;
    end else begin
      mw_rsp_data_d = port_rsp_data;
      mw_rsp_err_d  = port_rsp_err || timed_out;
    end
  end

  // ------------------------------------------------------------------------------------------
  // FSM
  // ------------------------------------------------------------------------------------------
  always_comb begin : p_fsm
    mw_state_d = mw_state_q;
    unique case (mw_state_q)
      // First cycle: take a halt, interrupt or exception, or start the instruction.
      MwExec: begin
        if (normal && mem_op && !mem_fault) begin
          mw_state_d = req_accept ? MwResp : MwAccess;
        end else if (normal && is_csr) begin
          mw_state_d = MwFinish;
        end else if (normal && mw_q.wfi && !wake) begin
          mw_state_d = MwWfi;
        end
      end
      // Request driven until accepted (or the time-out ends the access).
      MwAccess: begin
        if (timed_out) begin
          mw_state_d = MwFinish;
        end else if (req_accept) begin
          mw_state_d = MwResp;
        end
      end
      // Waiting for the response (or the time-out).
      MwResp: begin
        if (rsp_arrive || timed_out) begin
          mw_state_d = MwFinish;
        end
      end
      // Commit or trap in this cycle.
      MwFinish: begin
        mw_state_d = MwExec;
      end
      // WFI waits for an interrupt, a halt request or single step.
      MwWfi: begin
        if (wake) begin
          mw_state_d = MwExec;
        end
      end
      default: begin
        mw_state_d = MwExec;
      end
    endcase
    if (ex_advance_i || !mw_valid_d) begin
      mw_state_d = MwExec;
    end
  end

  always_comb begin : p_valid
    if (ex_advance_i) begin
      mw_valid_d = 1'b1;
    end else if (commit || trap || take_halt) begin
      mw_valid_d = 1'b0;
    end else begin
      mw_valid_d = mw_valid_q;
    end
  end

  idscp_tmr_reg #(
      .Width(1 + 3)
  ) u_mw_state_q (
      .clk_i     (clk_i),
      .rst_tmr_ni(rst_tmr_ni),
      .en_i      (1'b1),
      .d_i       ({mw_valid_d, mw_state_d}),
      .inj_i     ('0),
      .q_o       ({mw_valid_q, mw_state_q}),
      .mismatch_o(mm[MmState])
  );

  idscp_tmr_reg #(
      .Width($bits(ctrl_mw_t))
  ) u_mw_insn_q (
      .clk_i     (clk_i),
      .rst_tmr_ni(rst_tmr_ni),
      .en_i      (ex_advance_i),
      .d_i       (ex_out_i),
      .inj_i     ('0),
      .q_o       (mw_q),
      .mismatch_o(mm[MmInsn])
  );

  idscp_tmr_reg #(
      .Width(32 + 1)
  ) u_mw_rsp_q (
      .clk_i     (clk_i),
      .rst_tmr_ni(rst_tmr_ni),
      .en_i      (mw_rsp_en),
      .d_i       ({mw_rsp_data_d, mw_rsp_err_d}),
      .inj_i     ('0),
      .q_o       ({mw_rsp_data_q, mw_rsp_err_q}),
      .mismatch_o(mm[MmRsp])
  );

  assign mismatch_o = mm;

  // ------------------------------------------------------------------------------------------
  // Write-back value, forwarding, CSR write
  // ------------------------------------------------------------------------------------------
  logic [31:0] load_value;
  logic [31:0] wb_value;

  always_comb begin : p_load_align
    logic [15:0] shifted;
    shifted = 16'(mw_rsp_data_q >> {mem_addr[1:0], 3'b000});
    unique case (mw_q.mem_size)
      MemSizeByte: load_value = {{24{!mw_q.mem_unsigned && shifted[7]}}, shifted[7:0]};
      MemSizeHalf: load_value = {{16{!mw_q.mem_unsigned && shifted[15]}}, shifted[15:0]};
      default:     load_value = mw_rsp_data_q;
    endcase
  end

  always_comb begin : p_wb_value
    if (mw_q.load) begin
      wb_value = load_value;
    end else if (is_csr) begin
      wb_value = mw_rsp_data_q;
    end else begin
      wb_value = mw_q.result;
    end
  end

  assign mw_fwd_valid_o = mw_valid_q && mw_q.rd_we;
  assign mw_fwd_rd_o    = mw_q.rd;
  assign mw_fwd_ready_o = !(mw_q.load || is_csr) || (mw_state_q == MwFinish);
  assign mw_fwd_value_o = wb_value;

  assign wb_we_o   = commit && mw_q.rd_we;
  assign wb_rd_o   = mw_q.rd;
  assign wb_data_o = wb_value;

  // CSR write in MwFinish: the old value is in the response register.
  assign csr_addr_o = mw_q.csr_addr;
  assign csr_we_o   = commit && is_csr && mw_q.csr_write && (mw_state_q == MwFinish);

  always_comb begin : p_csr_wdata
    unique case (mw_q.csr_op)
      CsrOpSet:   csr_wdata_o = mw_rsp_data_q | mw_q.result;
      CsrOpClear: csr_wdata_o = mw_rsp_data_q & ~mw_q.result;
      default:    csr_wdata_o = mw_q.result;
    endcase
  end

  // ------------------------------------------------------------------------------------------
  // Status and trace
  // ------------------------------------------------------------------------------------------
  assign sleeping_o = mw_valid_q && (mw_state_q == MwWfi);

  always_comb begin : p_trace
    trace_o = '0;
    trace_o.valid = commit || trap;
    trace_o.pc = pc_full;
    trace_o.insn = mw_q.insn;
    trace_o.rd_we = commit && mw_q.rd_we;
    trace_o.rd = {1'b0, mw_q.rd};
    trace_o.rd_wdata = wb_value;
    trace_o.mem_valid = commit && mem_op;
    trace_o.mem_we = mw_q.store;
    trace_o.mem_addr = mem_addr;
    trace_o.mem_wdata = mw_q.store_data & {{8{size_mask[3]}}, {8{size_mask[2]}},
                                           {8{size_mask[1]}}, {8{size_mask[0]}}};
    trace_o.trap = trap;
    trace_o.cause = trap_cause_o;
    trace_o.tval = trap_tval_o;
  end

  // Time-out event: register targets report as peripheral errors, AXI4 accesses as bus errors;
  // syndrome 0xFF marks a time-out (an AXI4 error response carries its resp code instead).
  always_comb begin : p_err_timeout
    err_timeout_o                = ErrEventNone;
    err_timeout_o.valid          = timed_out;
    err_timeout_o.sev            = SevUncorrectable;
    err_timeout_o.addr           = {{(PhysAddrW - 32) {1'b0}}, mem_addr};
    err_timeout_o.syndrome       = 8'hFF;
    err_timeout_o.requester.kind = SrcCtrl;
    err_timeout_o.requester.hart = '0;
    if (port == PortReg) begin
      err_timeout_o.src = ErrSrcPeriph;
    end else if (mw_q.store) begin
      err_timeout_o.src = ErrSrcBusWrite;
    end else begin
      err_timeout_o.src = ErrSrcBusRead;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
  `IDSCP_ASSERT(TimeoutOnlyWaiting,
                timed_out |-> (mw_valid_q && (mw_state_q inside {MwAccess, MwResp}) && !rsp_arrive))
  `IDSCP_ASSERT(TrigHitOnlyFired, (trig_hit_o != '0) |-> (trap || take_halt))
  `IDSCP_ASSERT_KNOWN_IF(PmpKnown, pmp_allow, exec && mem_op)
  `IDSCP_ASSERT(OneEvent, $onehot0({commit, trap, take_halt}))
  `IDSCP_ASSERT(AdvanceOnlyReady, ex_advance_i |-> mw_ready_o)
  `IDSCP_ASSERT(StateLegal, mw_state_q inside {MwExec, MwAccess, MwResp, MwFinish, MwWfi})
  `IDSCP_ASSERT_KNOWN(FlushKnown, mw_flush_o)
  `IDSCP_ASSERT_KNOWN(ReadyKnown, mw_ready_o)
  `IDSCP_ASSERT_KNOWN(SleepingKnown, sleeping_o)
  `IDSCP_ASSERT_KNOWN(TraceValidKnown, trace_o.valid)

endmodule
