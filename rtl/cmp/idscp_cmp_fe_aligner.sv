// Aligner and fetch buffer of one compute hart (front end stage IF2).
//
// Fetch words from IF1 enter a three-entry queue. Each cycle the aligner takes at most one
// instruction, from registered state only (a parcel, two parcels of one word, parcel 3 and
// parcel 0 of the word behind, or the kept low half of a straddling instruction with parcel 0
// of the next word), predecodes it, applies the word's BTB and gshare result and the RAS top,
// expands a compressed instruction, decodes its issue fields (fe_insn_t.iss) and pushes it
// into the FetchBufEntries-entry fetch buffer, whose head goes to the pipeline. A taken
// prediction that IF1 did not already make (or a differing one) raises pred_flush_o with
// pred_target_o and drops the queue. A word with err gives one instruction with fetch_err,
// then the aligner stops (fetch_stop_o) until flush_i (redirect or hart reset). flush_i
// clears the queue and leftover valid bits and the stop at once; the aligner pc and the fetch
// buffer take it one cycle later from flops (the aligner is idle in that cycle and the head
// is hidden), so the redirect inputs reach no wide load enable. Every decision is made
// without flush_i, so the thread select can use wq_count_next_o and fetch_stop_next_o
// without a path from the redirect inputs.
// Latency: a word written in cycle t gives its first instruction at the head in t + 2.
module idscp_cmp_fe_aligner
  import idscp_cmp_pkg::*;
  import idscp_cmp_pipe_pkg::*;
  import idscp_cmp_frontend_pkg::*;
#(
    parameter int unsigned FetchBufEntries = 2,
    // Derived, do not override
    parameter int unsigned WqCountW        = $clog2(WordQueueDepth + 1)
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    // Redirect or reset of the hart
    input  logic                    flush_i,
    input  logic     [        31:1] flush_pc_i,
    // Fetch words from IF1
    input  logic                    word_valid_i,
    input  fe_word_t                word_i,
    output logic     [WqCountW-1:0] wq_count_o,         // queued words (credit for thread select)
    output logic     [WqCountW-1:0] wq_count_next_o,    // ... after this cycle, unless flush_i
    // Prediction result towards the hart's fetch pc
    output logic                    pred_flush_o,       // predicted taken: fetch from pred_target_o
    output logic     [        31:1] pred_target_o,
    output logic                    fetch_stop_o,       // a fetch error was delivered
    output logic                    fetch_stop_next_o,  // ... after this cycle, unless flush_i
    // Global history
    output logic                    ghr_shift_o,        // a conditional branch was predicted
    output logic                    ghr_taken_o,        // its predicted direction
    // Return-address stack
    input  logic     [        31:1] ras_top_i,
    input  logic                    ras_valid_i,        // the top may be used (parity good)
    output logic                    ras_push_o,
    output logic                    ras_pop_o,
    output logic     [        31:1] ras_push_addr_o,
    // Fetch buffer head
    output logic                    fe_valid_o,
    output fe_insn_t                fe_insn_o,
    input  logic                    fe_pop_i
);

  `include "idscp_assert.svh"

  localparam int unsigned InsnW = $bits(fe_insn_t);
  localparam int unsigned FbCntW = $clog2(FetchBufEntries + 1);
  localparam logic [SlotW-1:0] LastSlot = SlotW'(HalfsPerWord - 1);

  `IDSCP_PARAM_CHECK(gen_fb_check, FetchBufEntries >= 2,
                     "idscp_cmp_fe_aligner: FetchBufEntries must be 2 or more")
  `IDSCP_PARAM_CHECK(gen_wqcw_check, WqCountW == $clog2(WordQueueDepth + 1),
                     "idscp_cmp_fe_aligner: WqCountW is derived and must not be overridden")

  // ------------------------------------------------------------------------------------------
  // Fetch-word queue
  // ------------------------------------------------------------------------------------------
  // WordQueueDepth entries in flops, the head (0) and the words behind it, all visible: a
  // 32-bit instruction in parcel 3 of the head takes its upper half from entry 1 in the same
  // cycle. A pop moves every entry one place towards the head; a push fills the first free
  // entry after the pop. A flush empties the queue and drops a push of the same cycle.
  logic                          wq_flush;
  logic                          wq_pop;
  logic                          wq_push;
  fe_word_t                      wq_word_q                                  [WordQueueDepth];
  logic     [WordQueueDepth-1:0] wq_valid_q;
  logic     [WordQueueDepth-1:0] wq_valid_d;
  logic     [WordQueueDepth-1:0] wq_shift;  // entry takes the one behind it
  logic     [WordQueueDepth-1:0] wq_fill;  // entry takes the pushed word
  logic     [WordQueueDepth-1:0] wq_kept;  // valid after the pop
  logic                          wq_head_valid;
  logic                          wq_next_valid;
  fe_word_t                      wq_head;
  fe_word_t                      wq_next;

  `IDSCP_PARAM_CHECK(gen_wq_check, WordQueueDepth >= 2,
                     "idscp_cmp_fe_aligner: the fetch-word queue needs two entries or more")

  assign wq_head       = wq_word_q[0];
  assign wq_next       = wq_word_q[1];
  assign wq_head_valid = wq_valid_q[0];
  assign wq_next_valid = wq_valid_q[1];
  // The entries load without the redirect (flush_i): a flush clears only the valid bits, so
  // the redirect inputs reach three flops here instead of every entry's load enable.
  assign wq_push       = word_valid_i && !pred_flush_o;

  always_comb begin
    wq_count_o = '0;
    for (int unsigned i = 0; i < WordQueueDepth; i++) begin
      wq_count_o = wq_count_o + WqCountW'(wq_valid_q[i]);
    end
  end

  // The valid bits are a thermometer from the head: the pushed word goes to the first entry
  // that is free after the pop.
  always_comb begin
    for (int unsigned i = 0; i < WordQueueDepth; i++) begin
      wq_kept[i]  = wq_pop ? ((i + 1 < WordQueueDepth) ? wq_valid_q[(i+1)%WordQueueDepth] : 1'b0) :
                             wq_valid_q[i];
      wq_shift[i] = wq_pop && (i + 1 < WordQueueDepth) && wq_valid_q[(i+1)%WordQueueDepth];
      wq_fill[i]  = wq_push && !wq_kept[i] && ((i == 0) || wq_kept[(i+WordQueueDepth-1)%
                                                               WordQueueDepth]);
      wq_valid_d[i] = !wq_flush && (wq_kept[i] || wq_fill[i]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wq_valid_q <= '0;
    end else begin
      wq_valid_q <= wq_valid_d;
    end
  end

  // Entries: datapath, qualified by their valid bits.
  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < WordQueueDepth; i++) begin
      if (wq_fill[i]) begin
        wq_word_q[i] <= word_i;
      end else if (wq_shift[i]) begin
        wq_word_q[i] <= wq_word_q[(i+1)%WordQueueDepth];
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Aligner state
  // ------------------------------------------------------------------------------------------
  logic [31:1] al_pc_q;  // pc of the next instruction
  logic [31:1] al_pc_d;
  logic lo_valid_q;  // low half of a straddling instruction kept; al_pc_q is its pc
  logic lo_valid_d;
  logic [15:0] lo_half_q;
  logic lo_btb_hit_q;  // prediction of parcel 3 of the word it came from
  logic [31:1] lo_target_q;
  logic lo_dir_q;
  logic [GhrW-1:0] lo_ghr_q;
  logic stop_q;
  logic stop_d;
  // The flush registered: in the cycle after a flush the queue, the leftover half and the
  // in-flight fetch of the hart are empty or discarded, so nothing is aligned and the aligner
  // pc and the fetch buffer can take the flush one cycle late, from flops, at no cost in
  // redirect latency.
  logic flush_q;
  logic [31:1] flush_pc_q;

  // ------------------------------------------------------------------------------------------
  // Instruction selection
  // ------------------------------------------------------------------------------------------
  logic [SlotW-1:0] al_slot;  // parcel of the head word where the instruction starts
  logic [15:0] parcel[HalfsPerWord];
  logic [15:0] first_half;
  logic [15:0] second_half;
  logic first_is_rvc;
  logic fb_ready;
  logic can_push;
  logic sel_valid;  // an instruction (or an error) is available
  logic sel_err;
  logic sel_to_lo;  // 32-bit instruction in parcel 3, no word behind: keep its low half
  logic straddle_direct;  // 32-bit instruction in parcel 3 completed from the word behind
  logic sel_rvc;
  logic [31:0] sel_raw;
  logic sel_pops_word;
  logic push;
  logic fb_push_ready;
  logic [FbCntW-1:0] fb_count;

  assign al_slot = lo_valid_q ? '0 : al_pc_q[2:1];

  always_comb begin
    for (int unsigned k = 0; k < HalfsPerWord; k++) begin
      parcel[k] = wq_head.data[16*k+:16];
    end
  end

  // Parcels of the instruction: the leftover and parcel 0, parcels slot and slot + 1, or
  // parcel 3 and parcel 0 of the word behind.
  assign first_half = lo_valid_q ? lo_half_q : parcel[al_slot];
  assign second_half  = lo_valid_q ? parcel[0] :
                        (al_slot == LastSlot) ? wq_next.data[15:0] : parcel[al_slot + 1'b1];
  assign first_is_rvc = (first_half[1:0] != 2'b11);

  assign fb_ready = fb_push_ready && !stop_q;
  assign sel_err = wq_head.err;
  assign sel_valid = wq_head_valid && !stop_q;
  // A word behind that carries err goes through the leftover register, so that the error is
  // reported with the straddling instruction's pc (fetch_tval pc + 2).
  assign straddle_direct = !lo_valid_q && !first_is_rvc && (al_slot == LastSlot) &&
                           wq_next_valid && !wq_next.err;
  assign sel_to_lo = sel_valid && !sel_err && !lo_valid_q && !first_is_rvc &&
                     (al_slot == LastSlot) && !straddle_direct;
  assign sel_rvc = !lo_valid_q && first_is_rvc;
  assign sel_raw = sel_rvc ? {16'h0000, first_half} : {second_half, first_half};
  // A push in the cycle of flush_i is emptied with the buffer in the next cycle.
  assign can_push = sel_valid && !sel_to_lo && fb_ready;
  assign push = can_push;

  // The head word is used up by a compressed instruction in parcel 3, a 32-bit one in parcels
  // 2 and 3 or in parcel 3 and the word behind, or by moving parcel 3 to the leftover
  // register.
  assign sel_pops_word = (!lo_valid_q && sel_rvc && (al_slot == LastSlot)) ||
                         (!lo_valid_q && !sel_rvc && (al_slot == (LastSlot - 1'b1))) ||
                         straddle_direct;

  // ------------------------------------------------------------------------------------------
  // Predecode, prediction and next pc
  // ------------------------------------------------------------------------------------------
  fe_predecode_t            pd;
  logic                     pred_slot_hit;
  logic          [    31:1] pred_btb_target;
  logic                     pred_dir;
  logic          [GhrW-1:0] pred_ghr;
  logic                     use_ras;
  logic                     pred_taken;
  logic          [    31:1] pred_target;
  logic          [    31:1] pc_plus2;
  logic          [    31:1] pc_plus4;
  logic          [    31:1] next_seq_pc;
  logic                     at_early_slot;  // the instruction IF1 already predicted taken
  logic                     early_agree;  // ... and this stage predicts the same target
  logic                     early_crossed;  // an instruction covers the early parcel
  logic                     need_flush;

  idscp_cmp_fe_predecode u_predecode (
      .insn_i  (sel_raw),
      .is_rvc_i(sel_rvc),
      .pd_o    (pd)
  );

  assign pred_slot_hit   = lo_valid_q ? lo_btb_hit_q :
                           (wq_head.btb_hit && (wq_head.btb_slot == al_slot));
  assign pred_btb_target = lo_valid_q ? lo_target_q : wq_head.btb_target;
  assign pred_dir = lo_valid_q ? lo_dir_q : wq_head.dir_taken;
  assign pred_ghr = lo_valid_q ? lo_ghr_q : wq_head.ghr;

  assign use_ras = pd.is_ret && ras_valid_i;
  assign pred_taken  = use_ras ||
                       (pred_slot_hit && ((pd.is_cond && pred_dir) || pd.is_jal || pd.is_jalr));
  assign pred_target = use_ras ? ras_top_i : pred_btb_target;

  assign pc_plus2 = al_pc_q + 31'd1;
  assign pc_plus4 = al_pc_q + 31'd2;
  assign next_seq_pc = sel_rvc ? pc_plus2 : pc_plus4;

  // IF1 may already have sent fetch to the BTB target of the head word (early_taken). At that
  // parcel the prediction here must match, else fetch is redirected again; an instruction that
  // covers that parcel without starting there means the early target was not on the path.
  assign at_early_slot = !lo_valid_q && wq_head.early_taken && (al_slot == wq_head.btb_slot);
  assign early_agree = pred_taken && (pred_target == wq_head.btb_target);
  // A straddling instruction covers parcel 0 of the word behind (the head when it came
  // through the leftover register).
  always_comb begin
    if (lo_valid_q) begin
      early_crossed = wq_head.early_taken && (wq_head.btb_slot == '0);
    end else if (straddle_direct) begin
      early_crossed = wq_next.early_taken && (wq_next.btb_slot == '0);
    end else begin
      early_crossed = wq_head.early_taken && !sel_rvc && (al_slot != LastSlot) &&
                      ((al_slot + 1'b1) == wq_head.btb_slot);
    end
  end
  assign need_flush = at_early_slot ? !early_agree : (pred_taken || early_crossed);

  // A fetch error carries no prediction and pushes or pops nothing.
  assign pred_flush_o = push && !sel_err && need_flush;
  assign pred_target_o = pred_taken ? pred_target : next_seq_pc;
  assign ghr_shift_o = push && !sel_err && pd.is_cond && !flush_i;
  assign ghr_taken_o = pred_taken;
  // A push or pop in the cycle of a flush is undone in the next cycle, when the front end
  // restores the speculative stack (from the resolved or committed stack, or empties it for a
  // hart reset), and the aligner is then idle: so the redirect does not gate them.
  assign ras_push_o = push && !sel_err && pd.is_call;
  assign ras_pop_o = push && !sel_err && pd.is_ret;
  assign ras_push_addr_o = next_seq_pc;
  assign fetch_stop_o = stop_q;

  // ------------------------------------------------------------------------------------------
  // Expansion and the fetch buffer entry
  // ------------------------------------------------------------------------------------------
  logic     [31:0] rvc_insn;
  logic            rvc_illegal;
  logic     [31:0] sel_insn;  // the selected instruction, expanded
  dec_t            sel_dec;
  fe_insn_t        fb_entry;

  idscp_cmp_fe_rvc_expand u_rvc_expand (
      .rvc_i    (first_half),
      .insn_o   (rvc_insn),
      .illegal_o(rvc_illegal)
  );

  assign sel_insn = sel_rvc ? rvc_insn : sel_raw;

  // The issue fields (fe_insn_t.iss) come from the pipeline's own decoder, of which only those
  // outputs are used here: the register fields, their use flags and the class bits, after the
  // expander and in parallel with the next-pc increment, into the fetch buffer.
  idscp_cmp_decode u_issue_decode (
      .insn_i(sel_insn),
      .dec_o (sel_dec)
  );

  always_comb begin
    fb_entry     = '0;
    fb_entry.pc  = {al_pc_q, 1'b0};
    fb_entry.ghr = pred_ghr;
    if (sel_err) begin
      // The access that failed: this word, which starts at pc + 2 after a leftover half.
      fb_entry.fetch_err   = 1'b1;
      fb_entry.fetch_tval  = lo_valid_q ? {pc_plus2, 1'b0} : {al_pc_q, 1'b0};
      fb_entry.pred_target = {al_pc_q, 1'b0};
    end else begin
      fb_entry.insn        = sel_insn;
      fb_entry.iss         = issue_dec_of(sel_dec);
      fb_entry.insn_raw    = sel_raw;
      fb_entry.is_rvc      = sel_rvc;
      fb_entry.pred_taken  = pred_taken;
      fb_entry.pred_target = pred_taken ? {pred_target, 1'b0} : {next_seq_pc, 1'b0};
    end
  end

  // ------------------------------------------------------------------------------------------
  // Fetch buffer
  // ------------------------------------------------------------------------------------------
  // The buffer is emptied in the cycle after the flush; its head is hidden in that cycle, so
  // no wrong-path instruction is popped (the pipeline also kills the hart's issue in the
  // flush cycle itself).
  logic fb_valid;

  assign fe_valid_o = fb_valid && !flush_q;

  idscp_fifo_sync #(
      .Width      (InsnW),
      .Depth      (FetchBufEntries),
      .FallThrough(1'b0)
  ) u_fetch_buffer (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush_q),
      .push_valid_i(push),
      .push_ready_o(fb_push_ready),
      .push_data_i (fb_entry),
      .pop_valid_o (fb_valid),
      .pop_ready_i (fe_pop_i),
      .pop_data_o  (fe_insn_o),
      .count_o     (fb_count)
  );

  // ------------------------------------------------------------------------------------------
  // Next state
  // ------------------------------------------------------------------------------------------
  assign wq_flush = flush_i || pred_flush_o;
  // The head word is also done after an instruction whose early prediction was confirmed.
  assign wq_pop = !pred_flush_o &&
                  ((push && !sel_err && (sel_pops_word || at_early_slot)) || sel_to_lo);

  // Queue occupancy and stop after this cycle when flush_i is low (flush_i empties the queue
  // and clears the stop).
  always_comb begin
    wq_count_next_o = wq_count_o;
    if (pred_flush_o) begin
      wq_count_next_o = '0;
    end else begin
      wq_count_next_o = wq_count_o + WqCountW'(word_valid_i) - WqCountW'(wq_pop);
    end
  end

  assign fetch_stop_next_o = stop_q || (push && sel_err);

  always_comb begin
    al_pc_d = al_pc_q;
    if (flush_q) begin
      al_pc_d = flush_pc_q;
    end else if (push && !sel_err) begin
      al_pc_d = pred_taken ? pred_target : next_seq_pc;
    end
  end

  always_comb begin
    lo_valid_d = lo_valid_q;
    if (flush_i || pred_flush_o) begin
      lo_valid_d = 1'b0;
    end else if (sel_to_lo) begin
      lo_valid_d = 1'b1;
    end else if (push && !sel_err) begin
      lo_valid_d = 1'b0;
    end
  end

  always_comb begin
    stop_d = stop_q;
    if (flush_i) begin
      stop_d = 1'b0;
    end else if (push && sel_err) begin
      stop_d = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      al_pc_q    <= '0;
      lo_valid_q <= 1'b0;
      stop_q     <= 1'b0;
      flush_q    <= 1'b0;
    end else begin
      al_pc_q    <= al_pc_d;
      lo_valid_q <= lo_valid_d;
      stop_q     <= stop_d;
      flush_q    <= flush_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (flush_i) begin
      flush_pc_q <= flush_pc_i;
    end
  end

  // Leftover half and the prediction of the parcel it came from: datapath (a flush clears
  // lo_valid_q).
  always_ff @(posedge clk_i) begin
    if (sel_to_lo) begin
      lo_half_q    <= first_half;
      lo_btb_hit_q <= wq_head.btb_hit && (wq_head.btb_slot == LastSlot);
      lo_target_q  <= wq_head.btb_target;
      lo_dir_q     <= wq_head.dir_taken;
      lo_ghr_q     <= wq_head.ghr;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
  logic unused_fb_count;
  dec_t unused_sel_dec;  // only the issue fields of the decode are kept

  assign unused_sel_dec = sel_dec;
  logic unused_wq_next;  // only parcel 0, err and the early prediction of entry 1 are used

  assign unused_wq_next = ^wq_next;
  logic unused_rvc_illegal;

  assign unused_fb_count    = ^fb_count;
  assign unused_rvc_illegal = rvc_illegal;  // the all-zero expansion already marks it

  `IDSCP_ASSERT(WordQueueNoOverflow,
                word_valid_i |-> !wq_valid_q[WordQueueDepth-1] || wq_pop || wq_flush)
  `IDSCP_ASSERT(WordQueueInOrder, (wq_valid_q & (wq_valid_q + 1'b1)) == '0)
  `IDSCP_ASSERT(PopOnlyQueued, wq_pop |-> wq_head_valid)
  `IDSCP_ASSERT(PopOnlyValid, fe_pop_i |-> fe_valid_o)
  `IDSCP_ASSERT(LeftoverAtParcel3, lo_valid_q |-> (al_pc_q[2:1] == LastSlot))
  `IDSCP_ASSERT(NoPushWhenStopped, stop_q |-> !push)
  // The registered flush relies on an idle aligner in the cycle after a flush.
  `IDSCP_ASSERT(IdleAfterFlush, flush_q |-> !push && !sel_to_lo && !wq_head_valid && !lo_valid_q)
  `IDSCP_ASSERT(EarlyParcelNotSkipped, (wq_pop && wq_head.early_taken) |-> at_early_slot)
  `IDSCP_ASSERT_KNOWN(FeValidKnown, fe_valid_o)
  `IDSCP_ASSERT_KNOWN_IF(FeInsnKnown, fe_insn_o, fe_valid_o)
  `IDSCP_ASSERT_KNOWN(PredFlushKnown, pred_flush_o)
  `IDSCP_ASSERT_KNOWN_IF(PredTargetKnown, pred_target_o, pred_flush_o)
  `IDSCP_ASSERT_KNOWN(WqCountKnown, wq_count_o)

endmodule
