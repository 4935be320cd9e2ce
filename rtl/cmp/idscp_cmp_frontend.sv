// Compute front end: thread select, fetch, branch prediction, alignment and fetch buffers.
//
// IF0: the fetch request (valid, hart, address) comes from registers, chosen one cycle ahead:
// a round-robin pick among the harts that can fetch in the next cycle (out of reset, fetch
// enabled and not sleeping in this cycle, not waiting for a cache wake, no fetch error
// outstanding, fewer than three fetch words queued or in flight), or the hart that a redirect of
// this cycle sends to a new pc. IF1: the cache answers exactly one cycle after acceptance; in
// parallel the predictor reads the BTB and gshare for the word, and a taken prediction sends
// the hart's next fetch to the BTB target; the word and its prediction enter the hart's queue.
// IF2: the hart's aligner pushes one instruction per cycle into its fetch buffer, confirms or
// corrects the prediction with the predecode and the return-address stack. A redirect (index 1
// wins for one hart) or a hart reset drops only that hart's buffers and in-flight fetch; it
// fetches from the new pc in the next cycle. A hit = 0 answer parks the hart until its
// ic_wake_i bit; it then re-requests the missed word. Responses younger than a redirect, flush
// or miss of their hart are dropped. Branch updates are registered once before they train the
// predictor; their return-stack and history parts reach the committed state two cycles later,
// unless a writeback redirect of their hart came in between.
module idscp_cmp_frontend
  import idscp_pkg::*;
  import idscp_cmp_pkg::*;
  import idscp_cmp_frontend_pkg::*;
#(
    parameter idscp_cfg_pkg::idscp_cfg_t Cfg = idscp_cfg_pkg::ServerMain,
    // Derived, do not override
    parameter int unsigned NumHarts = Cfg.NumHarts
) (
    input logic clk_i,
    input logic rst_ni,
    // Hart control
    input logic [NumHarts-1:0] hart_rst_i,  // held in reset: pc <= boot pc
    input logic [NumHarts-1:0][31:0] hart_boot_pc_i,
    input logic [NumHarts-1:0] hart_fetch_en_i,  // fetch starts the cycle after it rises
    input logic [NumHarts-1:0] hart_sleep_i,  // WFI, stopped, halted, quiescing: no fetch
    input logic [NumHarts-1:0] hart_fencei_i,  // FENCE.I sent: invalidate the hart's BTB entries
    // Instruction cache
    output logic ic_req_valid_o,
    input logic ic_req_ready_i,
    output ic_req_t ic_req_o,
    input logic ic_rsp_valid_i,  // one cycle after acceptance
    input ic_rsp_t ic_rsp_i,
    input logic [NumHarts-1:0] ic_wake_i,  // retry after hit = 0
    // Fetch buffer heads
    output logic [NumHarts-1:0] fe_valid_o,
    output fe_insn_t [NumHarts-1:0] fe_insn_o,
    input logic [NumHarts-1:0] fe_pop_i,
    // Redirects and branch updates
    input redirect_t [1:0] redirect_i,  // 0 execute, 1 writeback (wins)
    input bp_update_t bp_update_i,
    // Predictor parity events (FeErr* indices) and error injection (InjBtb)
    output idscp_err_event_t [FeNumErr-1:0] err_o,
    input idscp_err_inj_t inj_i,
    output logic inj_done_o
);

  `include "idscp_assert.svh"

  localparam int unsigned WqCountW = $clog2(WordQueueDepth + 1);
  localparam int unsigned HartSelW = (NumHarts > 1) ? $clog2(NumHarts) : 1;
  localparam logic [SlotW-1:0] LastSlot = SlotW'(HalfsPerWord - 1);

  `IDSCP_PARAM_CHECK(gen_cfg_check, idscp_cfg_pkg::cfg_is_legal(Cfg),
                     "idscp_cmp_frontend: illegal configuration")
  `IDSCP_PARAM_CHECK(gen_harts_check, NumHarts == Cfg.NumHarts,
                     "idscp_cmp_frontend: NumHarts is derived and must not be overridden")
  `IDSCP_PARAM_CHECK(gen_ghr_check, $clog2(Cfg.GshareEntries) <= GhrW,
                     "idscp_cmp_frontend: GshareEntries exceeds the history width GhrW")

  // ------------------------------------------------------------------------------------------
  // Redirect and reset decode per hart
  // ------------------------------------------------------------------------------------------
  logic [NumHarts-1:0]       redir0_hit;
  logic [NumHarts-1:0]       redir1_hit;
  logic [NumHarts-1:0]       flush;  // redirect or hart reset in this cycle
  logic [NumHarts-1:0][31:1] flush_pc;

  always_comb begin
    for (int unsigned h = 0; h < NumHarts; h++) begin
      redir0_hit[h] = redirect_i[0].valid && (32'(redirect_i[0].hart) == h);
      redir1_hit[h] = redirect_i[1].valid && (32'(redirect_i[1].hart) == h);
      flush[h]      = hart_rst_i[h] || redir0_hit[h] || redir1_hit[h];
      if (hart_rst_i[h]) begin
        flush_pc[h] = hart_boot_pc_i[h][31:1];
      end else if (redir1_hit[h]) begin
        flush_pc[h] = redirect_i[1].pc[31:1];
      end else begin
        flush_pc[h] = redirect_i[0].pc[31:1];
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Per-hart fetch state
  // ------------------------------------------------------------------------------------------
  logic [NumHarts-1:0][        31:3] fetch_pc_q;  // next fetch word
  logic [NumHarts-1:0][        31:3] fetch_pc_d;
  logic [NumHarts-1:0][        31:3] fetch_pc_next;  // fetch_pc_d without a redirect or reset
  logic [NumHarts-1:0]               wait_q;  // waiting for ic_wake_i
  logic [NumHarts-1:0][   SlotW-1:0] fetch_slot_q;  // entry parcel of the next fetch word
  logic [NumHarts-1:0][   SlotW-1:0] fetch_slot_d;
  logic [NumHarts-1:0][   SlotW-1:0] fetch_slot_next;
  logic [NumHarts-1:0]               wait_d;
  logic [NumHarts-1:0][WqCountW-1:0] wq_count;
  logic [NumHarts-1:0][WqCountW-1:0] wq_count_next;  // unless the hart is flushed
  logic [NumHarts-1:0]               pred_flush;
  logic [NumHarts-1:0][        31:1] pred_target;
  logic [NumHarts-1:0]               fetch_stop;
  logic [NumHarts-1:0]               fetch_stop_next;  // unless the hart is flushed
  logic [NumHarts-1:0]               inflight;

  // ------------------------------------------------------------------------------------------
  // IF0: request registers, chosen in the previous cycle
  // ------------------------------------------------------------------------------------------
  // The request is the registered choice, so the cache address and valid start at flops. The
  // choice for the next cycle is made from this cycle's next state: the hart's queue count,
  // wait and stop without this cycle's redirect (so that the redirect inputs do not reach the
  // arbiter), and this cycle's reset, fetch enable and sleep inputs (so a change of those
  // takes effect on the request one cycle later). A redirect of this cycle instead takes the
  // next request directly for its hart (index 1 first), which after the redirect can always
  // fetch unless it is in reset, disabled or sleeping.
  logic                              req_valid_q;
  logic [ HartIdW-1:0]               req_hart_q;
  logic [        31:3]               req_pc_q;
  logic [   SlotW-1:0]               req_slot_q;
  logic                              req_valid_d;
  logic [ HartIdW-1:0]               req_hart_d;
  logic [        31:3]               req_pc_d;
  logic [   SlotW-1:0]               req_slot_d;
  logic                              req_accept;
  logic [NumHarts-1:0]               req_hart_dec;
  logic [NumHarts-1:0]               hart_open;  // not in reset, enabled, not sleeping
  logic [NumHarts-1:0]               wait_next;  // wait_d without this cycle's redirect
  logic [NumHarts-1:0]               inflight_next;
  logic [NumHarts-1:0]               can_fetch_next;
  logic [NumHarts-1:0]               rr_mask_q;  // harts above the last accepted one
  logic [NumHarts-1:0]               rr_mask_next;
  logic [NumHarts-1:0]               pick_gnt;
  logic [HartSelW-1:0]               pick_idx;
  logic [NumHarts-1:0]               redir_take;  // a redirected hart takes the next request
  logic [HartSelW-1:0]               redir_idx;

  always_comb begin
    for (int unsigned h = 0; h < NumHarts; h++) begin
      req_hart_dec[h] = (32'(req_hart_q) == h);
    end
  end

  assign req_accept = req_valid_q && ic_req_ready_i;

  always_comb begin
    for (int unsigned h = 0; h < NumHarts; h++) begin
      hart_open[h] = !hart_rst_i[h] && hart_fetch_en_i[h] && !hart_sleep_i[h];
      inflight_next[h] = req_accept && req_hart_dec[h];
      // Words queued plus the one in flight must leave room for the new word.
      can_fetch_next[h] = hart_open[h] && !wait_next[h] && !fetch_stop_next[h] &&
                          ((32'(wq_count_next[h]) + 32'(inflight_next[h])) < WordQueueDepth);
    end
  end

  // Round-robin pick for the next cycle: the mask moves past the hart accepted in this cycle.
  always_comb begin
    rr_mask_next = rr_mask_q;
    if (req_accept) begin
      for (int unsigned h = 0; h < NumHarts; h++) begin
        rr_mask_next[h] = (h > 32'(req_hart_q));
      end
    end
  end

  always_comb begin
    logic [NumHarts-1:0] masked;
    logic [NumHarts-1:0] gnt_masked;
    logic [NumHarts-1:0] gnt_any;
    masked     = can_fetch_next & rr_mask_next;
    gnt_masked = '0;
    gnt_any    = '0;
    for (int h = int'(NumHarts) - 1; h >= 0; h--) begin
      if (masked[h]) begin
        gnt_masked    = '0;
        gnt_masked[h] = 1'b1;
      end
      if (can_fetch_next[h]) begin
        gnt_any    = '0;
        gnt_any[h] = 1'b1;
      end
    end
    pick_gnt = (|masked) ? gnt_masked : gnt_any;
    pick_idx = '0;
    for (int unsigned h = 0; h < NumHarts; h++) begin
      if (pick_gnt[h]) begin
        pick_idx = pick_idx | HartSelW'(h);
      end
    end
  end

  // A redirected hart that can fetch takes the next request (port 1 first).
  always_comb begin
    logic [NumHarts-1:0] take1;
    logic [NumHarts-1:0] take0;
    take1      = redir1_hit & hart_open;
    take0      = redir0_hit & hart_open;
    redir_take = (|take1) ? take1 : take0;
    redir_idx  = '0;
    for (int unsigned h = 0; h < NumHarts; h++) begin
      if (redir_take[h]) begin
        redir_idx = redir_idx | HartSelW'(h);
      end
    end
  end

  // The picked hart is neither redirected nor in reset (it is open, and an open redirected hart
  // takes the request instead), so its next fetch pc is the one without the redirect term;
  // the redirect pc enters at the last 2:1 select.
  logic [31:1] redir_pc;

  assign redir_pc = (|(redir1_hit & hart_open)) ? redirect_i[1].pc[31:1] : redirect_i[0].pc[31:1];

  always_comb begin
    req_valid_d = (|redir_take) || (|can_fetch_next);
    req_hart_d  = HartIdW'(pick_idx);
    req_pc_d    = '0;
    req_slot_d  = '0;
    for (int unsigned h = 0; h < NumHarts; h++) begin
      if (pick_gnt[h]) begin
        req_pc_d   = req_pc_d | fetch_pc_next[h];
        req_slot_d = req_slot_d | fetch_slot_next[h];
      end
    end
    if (|redir_take) begin
      req_hart_d = HartIdW'(redir_idx);
      req_pc_d   = redir_pc[31:3];
      req_slot_d = redir_pc[2:1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      req_hart_q  <= '0;
      rr_mask_q   <= '0;
    end else begin
      req_valid_q <= req_valid_d;
      req_hart_q  <= req_hart_d;
      rr_mask_q   <= rr_mask_next;
    end
  end

  // The address and parcel of the chosen hart: datapath (qualified by req_valid_q).
  always_ff @(posedge clk_i) begin
    req_pc_q   <= req_pc_d;
    req_slot_q <= req_slot_d;
  end

  assign ic_req_valid_o = req_valid_q;
  assign ic_req_o.addr  = {req_pc_q, 3'b000};
  assign ic_req_o.hart  = req_hart_q;

  // ------------------------------------------------------------------------------------------
  // IF1: response stage
  // ------------------------------------------------------------------------------------------
  logic                if1_valid_q;
  logic                if1_kill_q;  // its hart was flushed or missed in the request cycle
  logic [ HartIdW-1:0] if1_hart_q;
  logic [        31:3] if1_pc_q;
  logic [NumHarts-1:0] if1_hart_dec;
  logic                rsp_ok;  // not killed in its request cycle
  logic                rsp_live;  // ... nor by the aligner's flush of its hart in this cycle
  logic [NumHarts-1:0] rsp_miss_next;  // hit = 0 of a live response (redirects left out)
  logic [NumHarts-1:0] kill_now;
  logic                req_kill;
  logic [   SlotW-1:0] if1_slot_q;  // parcel where the fetched path enters the word
  logic                if1_early;  // the word's BTB entry predicts a taken transfer
  logic [NumHarts-1:0] early_redirect;  // IF1 sends the hart's fetch to the BTB target

  always_comb begin
    for (int unsigned h = 0; h < NumHarts; h++) begin
      if1_hart_dec[h] = (32'(if1_hart_q) == h);
      inflight[h]     = if1_valid_q && if1_hart_dec[h];
    end
  end

  // A response survives unless its request was killed or its hart is flushed now. The
  // redirect and reset of this cycle are left out of the live terms: wherever these are used
  // (the kill below, the fetch pc) the flush of the hart wins anyway, so the redirect inputs
  // reach only the last select or OR there.
  assign rsp_ok        = if1_valid_q && !if1_kill_q;
  assign rsp_live      = rsp_ok && !(|(if1_hart_dec & pred_flush));
  assign rsp_miss_next = (rsp_live && !ic_rsp_i.hit) ? if1_hart_dec : '0;

  // Anything that makes the hart's sequential fetch wrong in this cycle kills a request made
  // for it in this cycle; its response is dropped next cycle.
  assign kill_now      = flush | pred_flush | rsp_miss_next | early_redirect;
  assign req_kill      = |(req_hart_dec & kill_now);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      if1_valid_q <= 1'b0;
      if1_kill_q  <= 1'b0;
      if1_hart_q  <= '0;
      if1_slot_q  <= '0;
    end else begin
      if1_valid_q <= req_accept;
      if1_kill_q  <= req_accept && req_kill;
      if (req_accept) begin
        if1_hart_q <= req_hart_q;
        if1_slot_q <= req_slot_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_accept) begin
      if1_pc_q <= req_pc_q;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Predictor
  // ------------------------------------------------------------------------------------------
  logic                      bpu_valid_q;  // registered branch update
  bp_update_t                bpu_q;
  logic                      bpu_wb_kill_q;  // a writeback redirect of its hart came with it
  logic       [NumHarts-1:0] ghr_shift;
  logic       [NumHarts-1:0] ghr_taken;
  logic       [NumHarts-1:0] ghr_restore;
  logic       [NumHarts-1:0] ghr_restore_cmt;
  logic                      rd_btb_hit;
  logic       [   SlotW-1:0] rd_btb_slot;
  logic       [        31:1] rd_btb_target;
  logic                      rd_btb_cond;
  logic                      rd_dir_taken;
  logic       [    GhrW-1:0] rd_ghr;
  logic                      bpu_wb_kill;
  logic       [NumHarts-1:0] btb_flush;
  logic       [NumHarts-1:0] fencei_q;
  // Predictor parity: the BTB's and pattern table's events, the return stacks' checks per hart
  // and the injection into a speculative return-stack push.
  localparam int unsigned RasPtrW = (Cfg.RasEntries > 1) ? $clog2(Cfg.RasEntries) : 1;
  idscp_err_event_t [BpredNumErr-1:0]              bpred_err;
  idscp_err_event_t                                ras_err;
  logic             [   NumHarts-1:0]              ras_spec_push;
  ras_entry_t       [   NumHarts-1:0]              ras_inj;
  logic             [   NumHarts-1:0]              ras_chk_valid;
  logic             [   NumHarts-1:0][        7:0] ras_chk_syndrome;
  logic             [   NumHarts-1:0][RasPtrW-1:0] ras_chk_entry;

  assign bpu_wb_kill = redirect_i[1].valid && (redirect_i[1].hart == bp_update_i.hart);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bpu_valid_q   <= 1'b0;
      bpu_wb_kill_q <= 1'b0;
      fencei_q      <= '0;
    end else begin
      bpu_valid_q   <= bp_update_i.valid;
      bpu_wb_kill_q <= bp_update_i.valid && bpu_wb_kill;
      fencei_q      <= hart_fencei_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (bp_update_i.valid) begin
      bpu_q <= bp_update_i;
    end
  end

  // A hart's BTB entries are invalidated while it is in reset and in the cycle after it sent a
  // FENCE.I (which completes, and redirects fetch, one cycle after the request at the earliest).
  assign btb_flush = hart_rst_i | fencei_q;

  // Return address of a resolved call.
  logic [31:1] bpu_ret_addr;

  assign bpu_ret_addr = bpu_q.pc[31:1] + (bpu_q.is_rvc ? 31'd1 : 31'd2);

  // Commit of the return-stack and history parts of an update. An update registered in cycle
  // k + 1 (its instruction in MEM) is in the second stage in k + 2 (the instruction in WB) and
  // reaches the committed stack and history at the end of k + 3. A writeback redirect of its
  // hart in k + 1 (an older instruction) or in k + 2 (the instruction itself, taking a trap or
  // an interrupt) drops it, so that the committed state holds exactly the calls, returns and
  // conditional branches that have left writeback.
  typedef struct packed {
    logic [HartIdW-1:0] hart;
    logic               is_cond;
    logic               taken;
    logic               is_call;
    logic               is_ret;
    logic [31:1]        ret_addr;
  } cmt_upd_t;

  logic     cmt1_valid_q;
  logic     cmt2_valid_q;
  cmt_upd_t cmt1_q;
  cmt_upd_t cmt2_q;
  cmt_upd_t cmt0;
  logic     cmt0_valid;
  logic     cmt1_kill;
  logic     cmt2_live;

  assign cmt0_valid = bpu_valid_q && !bpu_wb_kill_q;
  assign cmt1_kill  = redirect_i[1].valid && (redirect_i[1].hart == cmt1_q.hart);

  always_comb begin
    cmt0.hart     = bpu_q.hart;
    cmt0.is_cond  = bpu_q.is_cond;
    cmt0.taken    = bpu_q.taken;
    cmt0.is_call  = bpu_q.is_call;
    cmt0.is_ret   = bpu_q.is_ret;
    cmt0.ret_addr = bpu_ret_addr;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmt1_valid_q <= 1'b0;
      cmt2_valid_q <= 1'b0;
    end else begin
      cmt1_valid_q <= cmt0_valid && !(redirect_i[1].valid && (redirect_i[1].hart == bpu_q.hart));
      cmt2_valid_q <= cmt1_valid_q && !cmt1_kill;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cmt0_valid) begin
      cmt1_q <= cmt0;
    end
    if (cmt1_valid_q) begin
      cmt2_q <= cmt1_q;
    end
  end

  // The last stage is also dropped by a reset of its hart.
  always_comb begin
    cmt2_live = 1'b0;
    for (int unsigned h = 0; h < NumHarts; h++) begin
      if (32'(cmt2_q.hart) == h) begin
        cmt2_live = cmt2_valid_q && !hart_rst_i[h];
      end
    end
  end

  // History repair the cycle after a redirect: from the committed history after a writeback
  // redirect (index 1), from the update itself after an execute mispredict.
  logic [NumHarts-1:0] redir1_q;  // redirect index 1 (or a debug resume) in the previous cycle

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      redir1_q <= '0;
    end else begin
      redir1_q <= redir1_hit & ~hart_rst_i;
    end
  end

  always_comb begin
    for (int unsigned h = 0; h < NumHarts; h++) begin
      ghr_restore_cmt[h] = redir1_q[h] && !hart_rst_i[h];
      ghr_restore[h] = bpu_valid_q && bpu_q.mispredict && !bpu_wb_kill_q &&
                       (32'(bpu_q.hart) == h) && !hart_rst_i[h] && !ghr_restore_cmt[h];
    end
  end

  idscp_cmp_fe_bpred #(
      .NumHarts     (NumHarts),
      .GshareEntries(Cfg.GshareEntries),
      .BtbEntries   (Cfg.BtbEntries)
  ) u_bpred (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .lookup_i         (if1_valid_q),
      .rd_hart_i        (if1_hart_q),
      .rd_pc_i          (if1_pc_q),
      .rd_btb_hit_o     (rd_btb_hit),
      .rd_btb_slot_o    (rd_btb_slot),
      .rd_btb_target_o  (rd_btb_target),
      .rd_btb_cond_o    (rd_btb_cond),
      .rd_dir_taken_o   (rd_dir_taken),
      .rd_ghr_o         (rd_ghr),
      .hart_clear_i     (hart_rst_i),
      .ghr_shift_i      (ghr_shift),
      .ghr_taken_i      (ghr_taken),
      .ghr_restore_i    (ghr_restore),
      .ghr_restore_cmt_i(ghr_restore_cmt),
      .cmt_valid_i      (cmt2_live && cmt2_q.is_cond),
      .cmt_hart_i       (cmt2_q.hart),
      .cmt_taken_i      (cmt2_q.taken),
      .upd_valid_i      (bpu_valid_q),
      .upd_i            (bpu_q),
      .btb_flush_i      (btb_flush),
      .err_o            (bpred_err),
      .inj_i            (inj_i),
      .inj_done_o       (inj_done_o),
      .ras_push_i       (ras_spec_push),
      .ras_inj_o        (ras_inj)
  );

  fe_word_t if1_word;

  always_comb begin
    if1_word             = '0;
    if1_word.data        = ic_rsp_i.rdata;
    if1_word.err         = ic_rsp_i.err;
    if1_word.btb_hit     = rd_btb_hit;
    if1_word.btb_slot    = rd_btb_slot;
    if1_word.btb_target  = rd_btb_target;
    if1_word.dir_taken   = rd_dir_taken;
    if1_word.early_taken = if1_early;
    if1_word.ghr         = rd_ghr;
  end

  // Early redirect in IF1, from the predictor flops only (the cache hit gates nothing here: a
  // miss rewinds the fetch pc with priority). The BTB entry must lie on the fetched path (at or
  // after the entry parcel) and not in parcel 3, where a 32-bit instruction would need the
  // next sequential word. The aligner confirms the prediction with the predecode and undoes it
  // when it disagrees.
  assign if1_early = rd_btb_hit && (rd_btb_slot != LastSlot) && (rd_btb_slot >= if1_slot_q) &&
                     (!rd_btb_cond || rd_dir_taken);
  assign early_redirect = (rsp_live && if1_early) ? if1_hart_dec : '0;

  // ------------------------------------------------------------------------------------------
  // Per hart: aligner, fetch buffer, return-address stack, fetch pc and wait state
  // ------------------------------------------------------------------------------------------
  logic [NumHarts-1:0] ras_restore_q;  // the hart was redirected in the previous cycle

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ras_restore_q <= '0;
    end else begin
      ras_restore_q <= flush & ~hart_rst_i;
    end
  end

  for (genvar gh = 0; gh < NumHarts; gh++) begin : gen_hart
    logic        word_valid;
    logic [31:1] ras_top;
    logic        ras_valid;
    logic        ras_push;
    logic        ras_pop;
    logic [31:1] ras_push_addr;
    logic        res_upd;
    logic        cmt_upd;

    // The queue drops a word that comes with a flush of the hart; the count for the thread
    // select counts it (see wq_count_next).
    assign word_valid = rsp_ok && ic_rsp_i.hit && if1_hart_dec[gh];

    idscp_cmp_fe_aligner #(
        .FetchBufEntries(Cfg.FetchBufEntries)
    ) u_aligner (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .flush_i          (flush[gh]),
        .flush_pc_i       (flush_pc[gh]),
        .word_valid_i     (word_valid),
        .word_i           (if1_word),
        .wq_count_o       (wq_count[gh]),
        .wq_count_next_o  (wq_count_next[gh]),
        .pred_flush_o     (pred_flush[gh]),
        .pred_target_o    (pred_target[gh]),
        .fetch_stop_o     (fetch_stop[gh]),
        .fetch_stop_next_o(fetch_stop_next[gh]),
        .ghr_shift_o      (ghr_shift[gh]),
        .ghr_taken_o      (ghr_taken[gh]),
        .ras_top_i        (ras_top),
        .ras_valid_i      (ras_valid),
        .ras_push_o       (ras_push),
        .ras_pop_o        (ras_pop),
        .ras_push_addr_o  (ras_push_addr),
        .fe_valid_o       (fe_valid_o[gh]),
        .fe_insn_o        (fe_insn_o[gh]),
        .fe_pop_i         (fe_pop_i[gh])
    );

    // Resolved calls and returns of this hart, unless an older trap flushed them; committed
    // ones from the last commit stage.
    assign res_upd = bpu_valid_q && !bpu_wb_kill_q && (32'(bpu_q.hart) == gh);
    assign cmt_upd = cmt2_live && (32'(cmt2_q.hart) == gh);

    assign ras_spec_push[gh] = ras_push;

    idscp_cmp_fe_ras #(
        .Entries(Cfg.RasEntries)
    ) u_ras (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .clear_i         (hart_rst_i[gh]),
        .spec_push_i     (ras_push),
        .spec_pop_i      (ras_pop),
        .spec_push_addr_i(ras_push_addr),
        .spec_inj_i      (ras_inj[gh]),
        .top_o           (ras_top),
        .valid_o         (ras_valid),
        .res_push_i      (res_upd && bpu_q.is_call),
        .res_pop_i       (res_upd && bpu_q.is_ret),
        .res_push_addr_i (bpu_ret_addr),
        .cmt_push_i      (cmt_upd && cmt2_q.is_call),
        .cmt_pop_i       (cmt_upd && cmt2_q.is_ret),
        .cmt_push_addr_i (cmt2_q.ret_addr),
        .restore_res_i   (ras_restore_q[gh] && !redir1_q[gh]),
        .restore_cmt_i   (redir1_q[gh]),
        .err_valid_o     (ras_chk_valid[gh]),
        .err_syndrome_o  (ras_chk_syndrome[gh]),
        .err_entry_o     (ras_chk_entry[gh])
    );

    // Fetch pc: reset or redirect, predicted target, return to a missed word, or advance. The
    // redirect enters last, at a 2:1 select.
    always_comb begin
      fetch_pc_next[gh] = fetch_pc_q[gh];
      if (pred_flush[gh]) begin
        fetch_pc_next[gh] = pred_target[gh][31:3];
      end else if (rsp_miss_next[gh]) begin
        fetch_pc_next[gh] = if1_pc_q;
      end else if (early_redirect[gh]) begin
        fetch_pc_next[gh] = rd_btb_target[31:3];
      end else if (req_accept && req_hart_dec[gh]) begin
        fetch_pc_next[gh] = fetch_pc_q[gh] + 29'd1;
      end
      fetch_pc_d[gh] = flush[gh] ? flush_pc[gh][31:3] : fetch_pc_next[gh];
    end

    // Entry parcel of the next fetch word: nonzero only for the first word after a jump.
    always_comb begin
      fetch_slot_next[gh] = fetch_slot_q[gh];
      if (pred_flush[gh]) begin
        fetch_slot_next[gh] = pred_target[gh][2:1];
      end else if (rsp_miss_next[gh]) begin
        fetch_slot_next[gh] = if1_slot_q;
      end else if (early_redirect[gh]) begin
        fetch_slot_next[gh] = rd_btb_target[2:1];
      end else if (req_accept && req_hart_dec[gh]) begin
        fetch_slot_next[gh] = '0;
      end
      fetch_slot_d[gh] = flush[gh] ? flush_pc[gh][2:1] : fetch_slot_next[gh];
    end

    // Wait for wake: set by a miss of a live response, ended by the wake or by a flush. The
    // thread select uses the same without this cycle's redirect.
    always_comb begin
      wait_next[gh] = wait_q[gh];
      if (pred_flush[gh]) begin
        wait_next[gh] = 1'b0;
      end else if (rsp_miss_next[gh]) begin
        wait_next[gh] = 1'b1;
      end else if (ic_wake_i[gh]) begin
        wait_next[gh] = 1'b0;
      end
      wait_d[gh] = flush[gh] ? 1'b0 : wait_next[gh];
    end
  end

  // The return stacks' events of all harts onto one port, from flops.
  idscp_cmp_fe_ras_err #(
      .NumHarts(NumHarts),
      .EntryW  (RasPtrW)
  ) u_ras_err (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .chk_valid_i   (ras_chk_valid),
      .chk_syndrome_i(ras_chk_syndrome),
      .chk_entry_i   (ras_chk_entry),
      .err_o         (ras_err)
  );

  assign err_o[FeErrBtb] = bpred_err[FeErrBtb];
  assign err_o[FeErrPht] = bpred_err[FeErrPht];
  assign err_o[FeErrRas] = ras_err;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q       <= '0;
      fetch_pc_q   <= '0;
      fetch_slot_q <= '0;
    end else begin
      wait_q       <= wait_d;
      fetch_pc_q   <= fetch_pc_d;
      fetch_slot_q <= fetch_slot_d;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
  // The response valid and hart are implied by the request stage; they are only checked.
  logic unused_rsp;

  assign unused_rsp = ic_rsp_valid_i ^ (^ic_rsp_i.hart);

  // The registered request is the state of its hart: its fetch pc and entry parcel, a hart
  // that is not waiting, has no fetch error outstanding and has room for the word.
  logic [NumHarts-1:0] req_hart_ok;

  always_comb begin
    for (int unsigned h = 0; h < NumHarts; h++) begin
      req_hart_ok[h] = (fetch_pc_q[h] == req_pc_q) && (fetch_slot_q[h] == req_slot_q) &&
                       !wait_q[h] && !fetch_stop[h] &&
                       ((32'(wq_count[h]) + 32'(inflight[h])) < WordQueueDepth);
    end
  end

  `IDSCP_ASSERT(PickOneHot, $onehot0(pick_gnt))
  `IDSCP_ASSERT(PickOnlyEligible, (pick_gnt & ~can_fetch_next) == '0)
  `IDSCP_ASSERT(RedirTakeOneHot, $onehot0(redir_take))
  `IDSCP_ASSERT(ReqHartInRange, ic_req_valid_o |-> (32'(req_hart_q) < NumHarts))
  `IDSCP_ASSERT(ReqIsHartState, ic_req_valid_o |-> (|(req_hart_dec & req_hart_ok)))
  `IDSCP_ASSERT(RspOneCycleAfterReq, ic_rsp_valid_i == if1_valid_q)
  `IDSCP_ASSERT(RspHartMatches, ic_rsp_valid_i |-> (ic_rsp_i.hart == if1_hart_q))
  `IDSCP_ASSERT(ReqAddrAligned, ic_req_valid_o |-> (ic_req_o.addr[2:0] == 3'b000))
  `IDSCP_ASSERT(Redirect0HartInRange, redirect_i[0].valid |-> (32'(redirect_i[0].hart) < NumHarts))
  `IDSCP_ASSERT(Redirect1HartInRange, redirect_i[1].valid |-> (32'(redirect_i[1].hart) < NumHarts))
  `IDSCP_ASSERT(PopOneHart, $onehot0(fe_pop_i))
  `IDSCP_ASSERT(PopOnlyValidHead, (fe_pop_i & ~fe_valid_o) == '0)
  `IDSCP_ASSERT(InflightAtMostOne, $onehot0(inflight))
  `IDSCP_ASSERT_KNOWN(IcReqValidKnown, ic_req_valid_o)
  `IDSCP_ASSERT_KNOWN_IF(IcReqKnown, ic_req_o, ic_req_valid_o)
  `IDSCP_ASSERT_KNOWN(FeValidKnown, fe_valid_o)
  `IDSCP_ASSERT_KNOWN(ErrValidKnown, {err_o[FeErrBtb].valid, err_o[FeErrPht].valid,
                                      err_o[FeErrRas].valid})
  `IDSCP_ASSERT_KNOWN(InjDoneKnown, inj_done_o)
  // A hart that sleeps, is held in reset or is disabled in a cycle sends no request from the
  // next cycle on (the check register is loaded on the same edge as the request registers).
  logic [NumHarts-1:0] chk_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_open_q <= '0;
    end else begin
      chk_open_q <= hart_open;
    end
  end

  `IDSCP_ASSERT(SleepSendsNothing, ic_req_valid_o |-> (|(req_hart_dec & chk_open_q)))
  `IDSCP_ASSERT_KNOWN_IF(RspKnown, {ic_rsp_i.hit, ic_rsp_i.err}, ic_rsp_valid_i)

  for (genvar gh = 0; gh < NumHarts; gh++) begin : gen_assert_hart
    `IDSCP_ASSERT_KNOWN_IF(FeInsnKnown, fe_insn_o[gh], fe_valid_o[gh])
  end

endmodule
