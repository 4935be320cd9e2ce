// Control-core fetch stage (IF) with the aligner of the ID stage.
//
// Fetches 64-bit words from the ITCM through the TCM fetch port into a three-entry queue and
// presents the instruction at the decode pc (dec_pc) to ID. The request register drives the
// port from flops and holds until accepted; the next word address and its PMP (X) and region
// check are computed a cycle earlier. In a redirect cycle the target word is requested
// directly from fe_pc_i (also a flop) when the request register is empty. A word outside the
// ITCM is not requested: its entry is made internally with both halves faulting. A word the
// PMP denies is read but its denied halves are marked faulting.
// Responses (exactly one cycle after acceptance) go into the queue without further logic.
// A redirect (fe_flush_i with fe_pc_i, registered by the core) empties the queue, marks any
// request made before it stale (its response is dropped) and fetches from fe_pc_i. The
// aligner selects the parcel at dec_pc[2:1] and, for a 32-bit instruction, the next parcel,
// possibly from the next entry; each 32-bit half of an entry carries a fault bit.
// Latency: redirect to first instruction at ID 3 cycles (request, response, aligner).
// Timing: the word incrementers (fe_pc_i + 1, + 2, fetch address + 1) and the fetch PMP work
// from flops; if_req_ready_i only drives the final muxes and register enables.
module idscp_ctrl_fetch
  import idscp_pkg::*;
  import idscp_ctrl_pkg::*;
#(
    parameter idscp_cfg_pkg::idscp_cfg_t Cfg = idscp_cfg_pkg::ServerMain
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [2:0] rst_tmr_ni,  // one reset per copy of the triplicated registers
    // Front-end control from the core (registered there)
    input logic fe_flush_i,  // empty the queue, fetch from fe_pc_i
    input logic [31:1] fe_pc_i,
    input logic fe_run_i,  // fetching allowed
    // PMP registers and privilege
    input ctrl_pmp_cfg_t [NumPmp-1:0] pmp_cfg_i,
    input logic [NumPmp-1:0][31:0] pmp_addr_i,
    input logic [NumPmp-1:0][31:0] pmp_care_i,
    input ctrl_priv_e priv_i,
    // TCM fetch port
    output logic if_req_valid_o,
    input logic if_req_ready_i,
    output idscp_tcm_req_t if_req_o,
    input logic if_rsp_valid_i,
    input idscp_tcm_rsp_t if_rsp_i,
    // Instruction to ID
    output logic id_valid_o,
    output logic [31:0] id_insn_o,  // compressed: parcel in 15:0
    output logic id_fault_o,  // instruction access fault
    output logic id_fault_hi_o,  // only the second parcel faulted
    output logic [31:1] id_pc_o,
    output logic [31:1] id_pc_next_o,
    input logic id_pop_i,  // ID takes the instruction
    // Voter status
    output logic [MmFetchW-1:0] mismatch_o  // per register
);

  `include "idscp_assert.svh"

  localparam int unsigned Depth = FetchQueueDepth;
  localparam int unsigned CountW = $clog2(Depth + 1);
  // Mismatch outputs of the register instances, one slot each.
  localparam int unsigned MmReqValid = 0;
  localparam int unsigned MmReqAddr = 1;
  localparam int unsigned MmReqStale = 2;
  localparam int unsigned MmFetchAddr = 3;
  localparam int unsigned MmRspValid = 4;
  localparam int unsigned MmRspInfo = 5;
  localparam int unsigned MmCount = 6;
  localparam int unsigned MmDecPc = 7;
  localparam int unsigned MmReqWait = 8;
  localparam int unsigned MmQueue = 9;  // Depth slots
  localparam int unsigned NumMm = MmQueue + Depth;

  typedef logic [CountW-1:0] count_t;

  logic [NumMm-1:0] mm;

  `IDSCP_PARAM_CHECK(gen_mm_width, NumMm == MmFetchW, "idscp_ctrl_fetch: MmFetchW is not the count")
  `IDSCP_PARAM_CHECK(gen_cfg_check, idscp_cfg_pkg::cfg_is_legal(Cfg),
                     "idscp_ctrl_fetch: illegal configuration")
  `IDSCP_PARAM_CHECK(gen_itcm_check, (Cfg.ItcmBytes >= 1024) && (Cfg.ItcmBytes % 8 == 0),
                     "idscp_ctrl_fetch: the ITCM is fetched in whole 64-bit words")

  // ------------------------------------------------------------------------------------------
  // Registers
  // ------------------------------------------------------------------------------------------
  logic               req_valid_q;
  logic               req_valid_d;
  logic   [     31:3] req_addr_q;
  logic   [      1:0] req_fault_q;  // per 4-byte grain: outside the ITCM or PMP denied
  logic               req_stale_q;
  logic               req_stale_d;
  logic               req_stale_en;
  logic   [     31:3] fetch_addr_q;  // next word to request
  logic   [     31:3] fetch_addr_d;
  logic               fetch_addr_en;

  logic               rsp_valid_q;  // a request was accepted in the previous cycle
  logic   [      1:0] rsp_fault_q;
  logic               rsp_fake_q;  // not sent: no TCM response comes
  logic               rsp_stale_q;

  logic   [     63:0] queue_data_q                                                         [Depth];
  logic   [     63:0] queue_data_d                                                         [Depth];
  logic   [      1:0] queue_fault_q                                                        [Depth];
  logic   [      1:0] queue_fault_d                                                        [Depth];
  logic   [Depth-1:0] queue_en;
  count_t             count_q;
  count_t             count_d;

  logic   [     31:1] dec_pc_q;
  logic   [     31:1] dec_pc_d;
  logic               dec_pc_en;

  // ------------------------------------------------------------------------------------------
  // Next request: address, grain checks, room in the queue
  // ------------------------------------------------------------------------------------------
  logic   [     31:3] target_addr;  // redirect target word
  logic               target_in_itcm;
  logic   [      1:0] target_allow;
  logic   [      1:0] target_fault;
  logic   [     31:3] target_plus1;
  logic   [     31:3] target_plus2;
  logic   [     31:3] fetch_plus1;
  logic   [     31:3] load_addr;  // word loaded into the request register
  logic   [     31:3] load_plus1;
  logic               load_in_itcm;
  logic   [      1:0] load_allow;
  logic   [      1:0] load_fault;
  logic   [     31:3] req_load_addr;
  logic   [     31:3] req_load_plus1;
  logic   [      1:0] req_load_fault;
  logic               req_load_send;
  logic               req_send_q;
  logic               direct;
  logic               direct_send;
  logic               direct_accept;
  logic               direct_hold;
  logic               req_load;
  logic               req_wait_q;  // the request was presented and not accepted last cycle
  logic               use_reg;
  logic               accept;
  logic               req_free;
  logic               rsp_push;
  logic               space_ok;
  logic               load_req;
  logic   [ CountW:0] occupancy;

  function automatic logic word_in_itcm(logic [31:3] word);
    return decode_region({word, 3'b000}, Cfg.ItcmBytes, Cfg.DtcmBytes) == RegionItcm;
  endfunction

  // In a redirect cycle the target word is requested straight from fe_pc_i (a flop), so a
  // redirect costs no extra cycle, and the word after it is loaded into the request register.
  // If the port is not ready, the target itself is loaded and held there. A registered request
  // that was not presented yet (or is accepted now) is dropped for the direct one; it would be
  // stale anyway. One presented and not accepted is kept (the handshake needs it stable).
  assign target_addr = fe_pc_i[31:3];
  assign target_in_itcm = word_in_itcm(target_addr);
  assign direct = fe_flush_i && fe_run_i && !(req_valid_q && req_wait_q);
  assign use_reg = req_valid_q && !direct;
  assign direct_send = direct && target_in_itcm;
  assign direct_accept = direct && (!target_in_itcm || if_req_ready_i);
  assign direct_hold = direct_send && !if_req_ready_i;

  // The incremented addresses come from flops only, so no incrementer sits after
  // if_req_ready_i: the ready selects among them in p_req_next.
  assign target_plus1 = target_addr + 29'd1;
  assign target_plus2 = target_addr + 29'd2;
  assign fetch_plus1 = fetch_addr_q + 29'd1;

  always_comb begin : p_load_addr
    if (direct) begin
      load_addr  = target_plus1;
      load_plus1 = target_plus2;
    end else if (fe_flush_i) begin
      load_addr  = target_addr;
      load_plus1 = target_plus1;
    end else begin
      load_addr  = fetch_addr_q;
      load_plus1 = fetch_plus1;
    end
  end
  assign load_in_itcm = word_in_itcm(load_addr);

  for (genvar g = 0; g < 2; g++) begin : gen_fetch_pmp
    idscp_ctrl_pmp u_target_pmp (
        .cfg_i  (pmp_cfg_i),
        .addr_i (pmp_addr_i),
        .care_i (pmp_care_i),
        .priv_i (priv_i),
        .grain_i({target_addr, g[0]}),
        .acc_i  (PmpAccExec),
        .allow_o(target_allow[g])
    );
    idscp_ctrl_pmp u_load_pmp (
        .cfg_i  (pmp_cfg_i),
        .addr_i (pmp_addr_i),
        .care_i (pmp_care_i),
        .priv_i (priv_i),
        .grain_i({load_addr, g[0]}),
        .acc_i  (PmpAccExec),
        .allow_o(load_allow[g])
    );
    assign target_fault[g] = !target_in_itcm || !target_allow[g];
    assign load_fault[g]   = !load_in_itcm || !load_allow[g];
  end

  assign accept = use_reg && (!req_send_q || if_req_ready_i);
  assign req_free = !req_valid_q || accept || direct;
  assign rsp_push = rsp_valid_q && !rsp_stale_q && !fe_flush_i;

  // Entries after this cycle, not counting a pop (conservative): the queue, the response
  // arriving now and a request accepted now. After a redirect the queue is empty. Both
  // compares come from flops; accept (which depends on if_req_ready_i) only selects one.
  assign occupancy = (CountW + 1)'(count_q) + (CountW + 1)'(rsp_push);
  assign space_ok = fe_flush_i || ((accept && !req_stale_q) ?
                                   (occupancy < (CountW + 1)'(Depth - 1)) :
                                   (occupancy < (CountW + 1)'(Depth)));
  assign load_req = req_free && fe_run_i && space_ok;
  assign req_load = load_req || direct_hold;

  always_comb begin : p_req_next
    req_load_addr  = direct_hold ? target_addr : load_addr;
    req_load_plus1 = direct_hold ? target_plus1 : load_plus1;
    req_load_fault = direct_hold ? target_fault : load_fault;
    req_load_send  = direct_hold ? target_in_itcm : load_in_itcm;
    req_valid_d    = req_load || (use_reg && !accept);
    req_stale_en   = req_load || fe_flush_i;
    req_stale_d    = !req_load;
    fetch_addr_en  = req_load || fe_flush_i;
    fetch_addr_d   = req_load ? req_load_plus1 : target_addr;
  end

  idscp_tmr_reg #(
      .Width(1)
  ) u_req_valid_q (
      .clk_i     (clk_i),
      .rst_tmr_ni(rst_tmr_ni),
      .en_i      (1'b1),
      .d_i       (req_valid_d),
      .inj_i     ('0),
      .q_o       (req_valid_q),
      .mismatch_o(mm[MmReqValid])
  );

  idscp_tmr_reg #(
      .Width(29 + 2 + 1)
  ) u_req_addr_q (
      .clk_i     (clk_i),
      .rst_tmr_ni(rst_tmr_ni),
      .en_i      (req_load),
      .d_i       ({req_load_addr, req_load_fault, req_load_send}),
      .inj_i     ('0),
      .q_o       ({req_addr_q, req_fault_q, req_send_q}),
      .mismatch_o(mm[MmReqAddr])
  );

  idscp_tmr_reg #(
      .Width(1)
  ) u_req_stale_q (
      .clk_i     (clk_i),
      .rst_tmr_ni(rst_tmr_ni),
      .en_i      (req_stale_en),
      .d_i       (req_stale_d),
      .inj_i     ('0),
      .q_o       (req_stale_q),
      .mismatch_o(mm[MmReqStale])
  );

  idscp_tmr_reg #(
      .Width(29)
  ) u_fetch_addr_q (
      .clk_i     (clk_i),
      .rst_tmr_ni(rst_tmr_ni),
      .en_i      (fetch_addr_en),
      .d_i       (fetch_addr_d),
      .inj_i     ('0),
      .q_o       (fetch_addr_q),
      .mismatch_o(mm[MmFetchAddr])
  );

  idscp_tmr_reg #(
      .Width(1)
  ) u_req_wait_q (
      .clk_i     (clk_i),
      .rst_tmr_ni(rst_tmr_ni),
      .en_i      (1'b1),
      .d_i       (if_req_valid_o && !if_req_ready_i),
      .inj_i     ('0),
      .q_o       (req_wait_q),
      .mismatch_o(mm[MmReqWait])
  );

  logic [3:0] rsp_info_d;
  assign rsp_info_d = direct_accept ? {target_fault, !target_in_itcm, 1'b0} :
                                      {req_fault_q, !req_send_q, req_stale_q || fe_flush_i};

  // The response arriving in the next cycle: its grain faults, whether it was sent, and
  // whether a redirect made it stale.
  idscp_tmr_reg #(
      .Width(1)
  ) u_rsp_valid_q (
      .clk_i     (clk_i),
      .rst_tmr_ni(rst_tmr_ni),
      .en_i      (1'b1),
      .d_i       (accept || direct_accept),
      .inj_i     ('0),
      .q_o       (rsp_valid_q),
      .mismatch_o(mm[MmRspValid])
  );

  idscp_tmr_reg #(
      .Width(4)
  ) u_rsp_info_q (
      .clk_i     (clk_i),
      .rst_tmr_ni(rst_tmr_ni),
      .en_i      (accept || direct_accept),
      .d_i       (rsp_info_d),
      .inj_i     ('0),
      .q_o       ({rsp_fault_q, rsp_fake_q, rsp_stale_q}),
      .mismatch_o(mm[MmRspInfo])
  );

  // ------------------------------------------------------------------------------------------
  // TCM fetch request (from flops)
  // ------------------------------------------------------------------------------------------
  always_comb begin : p_if_req
    if_req_valid_o    = use_reg ? req_send_q : direct_send;
    if_req_o          = '0;
    if_req_o.addr     = {use_reg ? req_addr_q : fe_pc_i[31:3], 3'b000};
    if_req_o.we       = 1'b0;
    if_req_o.be       = '1;
    if_req_o.amo      = AmoNone;
    if_req_o.src.kind = SrcCtrl;
    if_req_o.src.hart = '0;
  end

  // ------------------------------------------------------------------------------------------
  // Aligner
  // ------------------------------------------------------------------------------------------
  logic [ 1:0] offset;
  logic [15:0] parcel0;
  logic [15:0] parcel1;
  logic        fault0;
  logic        fault1;
  logic        compressed;
  logic        need_next;
  logic        avail;
  logic        word_end;
  logic        pop_word;
  logic [63:0] head_data;
  logic [15:0] next_data;
  logic [ 1:0] head_fault;
  logic        next_fault;

  assign offset     = dec_pc_q[2:1];
  assign head_data  = queue_data_q[0];
  assign next_data  = queue_data_q[1][15:0];
  assign head_fault = queue_fault_q[0];
  assign next_fault = queue_fault_q[1][0];

  always_comb begin : p_align
    unique case (offset)
      2'd0: begin
        parcel0 = head_data[15:0];
        parcel1 = head_data[31:16];
        fault0  = head_fault[0];
        fault1  = head_fault[0];
      end
      2'd1: begin
        parcel0 = head_data[31:16];
        parcel1 = head_data[47:32];
        fault0  = head_fault[0];
        fault1  = head_fault[1];
      end
      2'd2: begin
        parcel0 = head_data[47:32];
        parcel1 = head_data[63:48];
        fault0  = head_fault[1];
        fault1  = head_fault[1];
      end
      default: begin
        parcel0 = head_data[63:48];
        parcel1 = next_data;
        fault0  = head_fault[1];
        fault1  = next_fault;
      end
    endcase
    compressed = (parcel0[1:0] != 2'b11);
    need_next  = !compressed && (offset == 2'd3);
    avail      = (count_q != '0) && (!need_next || (count_q >= count_t'(2)) || fault0);
    word_end   = compressed ? (offset == 2'd3) : (offset >= 2'd2);
  end

  assign id_valid_o    = avail && !fe_flush_i;
  assign id_insn_o     = compressed ? {16'b0, parcel0} : {parcel1, parcel0};
  assign id_fault_o    = fault0 || (!compressed && fault1);
  assign id_fault_hi_o = !fault0;
  assign id_pc_o       = dec_pc_q;
  assign id_pc_next_o  = dec_pc_q + (compressed ? 31'd1 : 31'd2);
  assign pop_word      = id_pop_i && word_end;

  // ------------------------------------------------------------------------------------------
  // Fetch queue: entry 0 is the head; a pop of the head word shifts the entries down.
  // ------------------------------------------------------------------------------------------
  logic   [63:0] push_data;
  logic   [ 1:0] push_fault;
  count_t        push_idx;

  assign push_data  = rsp_fake_q ? '0 : if_rsp_i.rdata;
  assign push_fault = rsp_fault_q | {2{!rsp_fake_q && (if_rsp_i.err || if_rsp_i.poison)}};
  assign push_idx   = count_q - count_t'(pop_word);

  always_comb begin : p_queue
    for (int unsigned i = 0; i < Depth; i++) begin
      queue_en[i]      = 1'b0;
      queue_data_d[i]  = queue_data_q[i];
      queue_fault_d[i] = queue_fault_q[i];
      if (rsp_push && (push_idx == count_t'(i))) begin
        queue_en[i]      = 1'b1;
        queue_data_d[i]  = push_data;
        queue_fault_d[i] = push_fault;
      end else if (pop_word && (i + 1 < Depth)) begin
        queue_en[i]      = 1'b1;
        queue_data_d[i]  = queue_data_q[(i+1<Depth)?i+1 : i];
        queue_fault_d[i] = queue_fault_q[(i+1<Depth)?i+1 : i];
      end
    end
  end

  always_comb begin : p_count
    if (fe_flush_i) begin
      count_d = '0;
    end else begin
      count_d = count_q - count_t'(pop_word) + count_t'(rsp_push);
    end
  end

  for (genvar i = 0; i < Depth; i++) begin : gen_queue
    idscp_tmr_reg #(
        .Width(64 + 2)
    ) u_entry_q (
        .clk_i     (clk_i),
        .rst_tmr_ni(rst_tmr_ni),
        .en_i      (queue_en[i]),
        .d_i       ({queue_data_d[i], queue_fault_d[i]}),
        .inj_i     ('0),
        .q_o       ({queue_data_q[i], queue_fault_q[i]}),
        .mismatch_o(mm[MmQueue+i])
    );
  end

  idscp_tmr_reg #(
      .Width(CountW)
  ) u_count_q (
      .clk_i     (clk_i),
      .rst_tmr_ni(rst_tmr_ni),
      .en_i      (1'b1),
      .d_i       (count_d),
      .inj_i     ('0),
      .q_o       (count_q),
      .mismatch_o(mm[MmCount])
  );

  // ------------------------------------------------------------------------------------------
  // Decode pc
  // ------------------------------------------------------------------------------------------
  assign dec_pc_en = fe_flush_i || id_pop_i;
  assign dec_pc_d  = fe_flush_i ? fe_pc_i : id_pc_next_o;

  idscp_tmr_reg #(
      .Width(31)
  ) u_dec_pc_q (
      .clk_i     (clk_i),
      .rst_tmr_ni(rst_tmr_ni),
      .en_i      (dec_pc_en),
      .d_i       (dec_pc_d),
      .inj_i     ('0),
      .q_o       (dec_pc_q),
      .mismatch_o(mm[MmDecPc])
  );

  assign mismatch_o = mm;

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
  `IDSCP_ASSERT(ReqStable, (if_req_valid_o && !if_req_ready_i) |=> $stable(if_req_o))
  `IDSCP_ASSERT(ReqHeld, (if_req_valid_o && !if_req_ready_i) |=> if_req_valid_o)
  `IDSCP_ASSERT_KNOWN_IF(FetchPmpKnown, {target_fault, load_fault}, fe_run_i)
  `IDSCP_ASSERT(RspExpected, if_rsp_valid_i |-> (rsp_valid_q && !rsp_fake_q))
  `IDSCP_ASSERT(RspOnTime, (rsp_valid_q && !rsp_fake_q) |-> if_rsp_valid_i)
  // Entries after this cycle never exceed the depth.
  typedef logic [CountW:0] wide_count_t;
  wide_count_t occupancy_next;
  assign occupancy_next = wide_count_t'(count_q) + wide_count_t'(rsp_push) -
                          wide_count_t'(pop_word);
  `IDSCP_ASSERT(QueueNoOverflow, !fe_flush_i |-> (occupancy_next <= wide_count_t'(Depth)))
  `IDSCP_ASSERT(PopOnlyValid, id_pop_i |-> id_valid_o)
  `IDSCP_ASSERT_KNOWN(IfReqValidKnown, if_req_valid_o)
  `IDSCP_ASSERT_KNOWN_IF(IfReqKnown, if_req_o, if_req_valid_o)
  `IDSCP_ASSERT_KNOWN(IdValidKnown, id_valid_o)
  `IDSCP_ASSERT_KNOWN_IF(IdPcKnown, id_pc_o, id_valid_o)

endmodule
