// Branch predictor of the compute front end: gshare counters, BTB and global histories.
//
// Read (IF1): for the fetch word at rd_pc_i of hart rd_hart_i, combinationally from flops,
// the BTB entry of the word (hit, parcel slot, target, conditional) and the gshare counter of
// that slot, indexed by the slot pc xor the hart's speculative history (returned as rd_ghr_o).
// History: per hart, ghr_shift_i shifts in ghr_taken_i (newest in bit 0); ghr_restore_i
// (one cycle after a mispredict) loads the history recorded with the update, with the real
// outcome shifted in for a conditional branch; ghr_restore_cmt_i (one cycle after a writeback
// redirect) loads the committed history, into which every conditional branch that has left
// writeback (cmt_*) shifts its outcome; hart_clear_i (hart reset) zeroes both.
// Update: upd_valid_i with upd_i (the front end's registered bp_update_t): the counter of a
// conditional branch moves towards the outcome; a taken branch or jump that is not a return
// writes the BTB. btb_flush_i[h] (hart reset, FENCE.I) invalidates every BTB entry of hart h
// and blocks its write in that cycle. All arrays are flops; updates take effect on the next
// edge.
module idscp_cmp_fe_bpred
  import idscp_pkg::*;
  import idscp_cmp_pkg::*;
  import idscp_cmp_frontend_pkg::*;
#(
    parameter int unsigned NumHarts      = 4,
    parameter int unsigned GshareEntries = 512,
    parameter int unsigned BtbEntries    = 32
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    // Read in IF1
    input  logic       [ HartIdW-1:0] rd_hart_i,
    input  logic       [        31:3] rd_pc_i,            // fetch word address
    output logic                      rd_btb_hit_o,
    output logic       [   SlotW-1:0] rd_btb_slot_o,
    output logic       [        31:1] rd_btb_target_o,
    output logic                      rd_btb_cond_o,      // the entry is a conditional branch
    output logic                      rd_dir_taken_o,
    output logic       [    GhrW-1:0] rd_ghr_o,           // history used for the counter index
    // Speculative histories
    input  logic       [NumHarts-1:0] hart_clear_i,
    input  logic       [NumHarts-1:0] ghr_shift_i,
    input  logic       [NumHarts-1:0] ghr_taken_i,
    input  logic       [NumHarts-1:0] ghr_restore_i,
    input  logic       [NumHarts-1:0] ghr_restore_cmt_i,
    // Committed conditional branches (one per cycle)
    input  logic                      cmt_valid_i,
    input  logic       [ HartIdW-1:0] cmt_hart_i,
    input  logic                      cmt_taken_i,
    // Update from the registered branch resolution
    input  logic                      upd_valid_i,
    input  bp_update_t                upd_i,
    // BTB invalidation per hart
    input  logic       [NumHarts-1:0] btb_flush_i
);

  `include "idscp_assert.svh"

  localparam int unsigned HistW = $clog2(GshareEntries);  // history and index bits
  localparam int unsigned RowW = HistW - SlotW;  // gshare row index bits
  localparam int unsigned Rows = GshareEntries / HalfsPerWord;
  localparam int unsigned BtbIdxW = $clog2(BtbEntries);
  localparam int unsigned BtbTagW = 29 - BtbIdxW;  // pc bits 31 : 3 + BtbIdxW
  localparam int unsigned HartMixW = (BtbIdxW >= HartIdW) ? HartIdW : BtbIdxW;

  localparam logic [1:0] CntWeakNotTaken = 2'b01;
  localparam logic [1:0] CntStrongTaken = 2'b11;
  localparam logic [1:0] CntStrongNot = 2'b00;

  `IDSCP_PARAM_CHECK(gen_harts_check, (NumHarts >= 1) && (NumHarts <= 4),
                     "idscp_cmp_fe_bpred: NumHarts must be 1 to 4")
  `IDSCP_PARAM_CHECK(
      gen_gshare_check, (GshareEntries >= 16) && (GshareEntries <= 512) && idscp_cfg_pkg::is_pow2(
      GshareEntries), "idscp_cmp_fe_bpred: GshareEntries must be a power of two, 16 to 512")
  `IDSCP_PARAM_CHECK(gen_btb_check, (BtbEntries >= 4) && idscp_cfg_pkg::is_pow2(BtbEntries),
                     "idscp_cmp_fe_bpred: BtbEntries must be a power of two, 4 or more")

  // BTB index of a fetch word: word address bits xor the hart in the top index bits.
  function automatic logic [BtbIdxW-1:0] btb_index(logic [BtbIdxW-1:0] pc_bits,
                                                   logic [HartIdW-1:0] hart);
    logic [BtbIdxW-1:0] idx;
    idx = pc_bits;
    idx[BtbIdxW-1-:HartMixW] = idx[BtbIdxW-1-:HartMixW] ^ hart[HartMixW-1:0];
    return idx;
  endfunction

  // ------------------------------------------------------------------------------------------
  // State
  // ------------------------------------------------------------------------------------------
  logic [  HistW-1:0] ghr_q       [    NumHarts];
  logic [  HistW-1:0] ghr_d       [    NumHarts];
  logic [  HistW-1:0] cmt_ghr_q   [    NumHarts];
  logic [  HistW-1:0] cmt_ghr_d   [    NumHarts];
  logic [        1:0] cnt_q       [        Rows] [HalfsPerWord];
  logic               btb_valid_q [  BtbEntries];
  logic [HartIdW-1:0] btb_hart_q  [  BtbEntries];
  logic [BtbTagW-1:0] btb_tag_q   [  BtbEntries];
  logic [  SlotW-1:0] btb_slot_q  [  BtbEntries];
  logic               btb_cond_q  [  BtbEntries];
  logic [       31:1] btb_target_q[  BtbEntries];

  // ------------------------------------------------------------------------------------------
  // Read
  // ------------------------------------------------------------------------------------------
  logic [  HistW-1:0] rd_ghr;
  logic               rd_hart_ok;
  logic [BtbIdxW-1:0] rd_btb_idx;
  logic [   RowW-1:0] rd_row;
  logic [  SlotW-1:0] rd_col;
  logic [        1:0] rd_row_cnt  [HalfsPerWord];

  assign rd_hart_ok = (32'(rd_hart_i) < NumHarts);

  // History of the reading hart (a select, so that any hart count indexes safely).
  always_comb begin
    rd_ghr = '0;
    for (int unsigned h = 0; h < NumHarts; h++) begin
      if (32'(rd_hart_i) == h) begin
        rd_ghr = ghr_q[h];
      end
    end
  end

  assign rd_btb_idx = btb_index(rd_pc_i[3+:BtbIdxW], rd_hart_i);

  assign rd_btb_hit_o    = btb_valid_q[rd_btb_idx] && (btb_hart_q[rd_btb_idx] == rd_hart_i) &&
                           (btb_tag_q[rd_btb_idx] == rd_pc_i[31 -: BtbTagW]);
  assign rd_btb_slot_o = btb_slot_q[rd_btb_idx];
  assign rd_btb_target_o = btb_target_q[rd_btb_idx];
  assign rd_btb_cond_o = btb_cond_q[rd_btb_idx];

  // The row of the word's four counters does not depend on the BTB; the slot selects in it.
  assign rd_row = rd_pc_i[3+:RowW] ^ rd_ghr[HistW-1:SlotW];
  assign rd_row_cnt = cnt_q[rd_row];
  assign rd_col = rd_btb_slot_o ^ rd_ghr[SlotW-1:0];
  assign rd_dir_taken_o = rd_row_cnt[rd_col][1];
  assign rd_ghr_o = GhrW'(rd_ghr);

  // ------------------------------------------------------------------------------------------
  // Histories
  // ------------------------------------------------------------------------------------------
  logic             upd_hart_ok;
  logic [HistW-1:0] upd_ghr;
  logic [HistW-1:0] restore_ghr;

  assign upd_hart_ok = (32'(upd_i.hart) < NumHarts);
  assign upd_ghr     = upd_i.ghr[HistW-1:0];
  assign restore_ghr = upd_i.is_cond ? {upd_ghr[HistW-2:0], upd_i.taken} : upd_ghr;

  // Committed history: the outcomes of the conditional branches that left writeback.
  always_comb begin
    for (int unsigned h = 0; h < NumHarts; h++) begin
      cmt_ghr_d[h] = cmt_ghr_q[h];
      if (hart_clear_i[h]) begin
        cmt_ghr_d[h] = '0;
      end else if (cmt_valid_i && (32'(cmt_hart_i) == h)) begin
        cmt_ghr_d[h] = {cmt_ghr_q[h][HistW-2:0], cmt_taken_i};
      end
    end
  end

  always_comb begin
    for (int unsigned h = 0; h < NumHarts; h++) begin
      ghr_d[h] = ghr_q[h];
      if (hart_clear_i[h]) begin
        ghr_d[h] = '0;
      end else if (ghr_restore_cmt_i[h]) begin
        ghr_d[h] = cmt_ghr_d[h];
      end else if (ghr_restore_i[h]) begin
        ghr_d[h] = restore_ghr;
      end else if (ghr_shift_i[h]) begin
        ghr_d[h] = {ghr_q[h][HistW-2:0], ghr_taken_i[h]};
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned h = 0; h < NumHarts; h++) begin
        ghr_q[h]     <= '0;
        cmt_ghr_q[h] <= '0;
      end
    end else begin
      ghr_q     <= ghr_d;
      cmt_ghr_q <= cmt_ghr_d;
    end
  end

  // ------------------------------------------------------------------------------------------
  // gshare update: one counter per cycle, read-modify-write of the flop array.
  // ------------------------------------------------------------------------------------------
  logic [HistW-1:0] upd_cnt_idx;
  logic [ RowW-1:0] upd_row;
  logic [SlotW-1:0] upd_col;
  logic [      1:0] upd_cnt_old;
  logic [      1:0] upd_cnt_new;
  logic             upd_cnt_we;

  assign upd_cnt_idx = upd_i.pc[HistW:1] ^ upd_ghr;
  assign upd_row     = upd_cnt_idx[HistW-1:SlotW];
  assign upd_col     = upd_cnt_idx[SlotW-1:0];
  assign upd_cnt_old = cnt_q[upd_row][upd_col];
  assign upd_cnt_we  = upd_valid_i && upd_i.is_cond;

  always_comb begin
    upd_cnt_new = upd_cnt_old;
    if (upd_i.taken && (upd_cnt_old != CntStrongTaken)) begin
      upd_cnt_new = upd_cnt_old + 2'd1;
    end else if (!upd_i.taken && (upd_cnt_old != CntStrongNot)) begin
      upd_cnt_new = upd_cnt_old - 2'd1;
    end
  end

  // The counters are reset so that the first predictions are defined (weakly not taken).
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned r = 0; r < Rows; r++) begin
        for (int unsigned c = 0; c < HalfsPerWord; c++) begin
          cnt_q[r][c] <= CntWeakNotTaken;
        end
      end
    end else if (upd_cnt_we) begin
      cnt_q[upd_row][upd_col] <= upd_cnt_new;
    end
  end

  // ------------------------------------------------------------------------------------------
  // BTB update: taken conditional branches and jumps other than returns.
  // ------------------------------------------------------------------------------------------
  logic               upd_btb_we;
  logic [BtbIdxW-1:0] upd_btb_idx;
  logic               upd_flushed;
  logic               btb_valid_d [BtbEntries];

  // A write of a hart whose entries are invalidated in this cycle belongs to an instruction
  // that the reset or the FENCE.I leaves behind: it is dropped.
  always_comb begin
    upd_flushed = 1'b0;
    for (int unsigned h = 0; h < NumHarts; h++) begin
      if (btb_flush_i[h] && (32'(upd_i.hart) == h)) begin
        upd_flushed = 1'b1;
      end
    end
  end

  assign upd_btb_we  = upd_valid_i && upd_hart_ok && upd_i.taken && !upd_i.is_ret &&
                       (upd_i.is_cond || upd_i.is_jump) && !upd_flushed;
  assign upd_btb_idx = btb_index(upd_i.pc[3+:BtbIdxW], upd_i.hart);

  // Valid bits: cleared for every entry of a flushed hart (a compare of the stored hart in
  // each entry, in parallel), set by a write.
  always_comb begin
    for (int unsigned e = 0; e < BtbEntries; e++) begin
      btb_valid_d[e] = btb_valid_q[e];
      for (int unsigned h = 0; h < NumHarts; h++) begin
        if (btb_flush_i[h] && (32'(btb_hart_q[e]) == h)) begin
          btb_valid_d[e] = 1'b0;
        end
      end
      if (upd_btb_we && (upd_btb_idx == BtbIdxW'(e))) begin
        btb_valid_d[e] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned e = 0; e < BtbEntries; e++) begin
        btb_valid_q[e] <= 1'b0;
      end
    end else begin
      btb_valid_q <= btb_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (upd_btb_we) begin
      btb_hart_q[upd_btb_idx]   <= upd_i.hart;
      btb_tag_q[upd_btb_idx]    <= upd_i.pc[31 -: BtbTagW];
      btb_slot_q[upd_btb_idx]   <= upd_i.pc[2:1];
      btb_cond_q[upd_btb_idx]   <= upd_i.is_cond;
      btb_target_q[upd_btb_idx] <= upd_i.target[31:1];
    end
  end

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
  // Fields used elsewhere in the front end (return-address stack, redirect) or above the
  // configured history width.
  logic unused_upd;

  assign unused_upd = ^{upd_i.valid, upd_i.mispredict, upd_i.is_call, upd_i.is_rvc, upd_i.target[0],
                        upd_i.ghr};

  `IDSCP_ASSERT(RdHartInRange, rd_hart_ok)
  `IDSCP_ASSERT(UpdHartInRange, upd_valid_i |-> upd_hart_ok)
  `IDSCP_ASSERT(UpdCondNotJump, upd_valid_i |-> !(upd_i.is_cond && upd_i.is_jump))
  `IDSCP_ASSERT(RestoreNeedsUpdate, (|ghr_restore_i) |-> upd_valid_i)
  `IDSCP_ASSERT(OneRestorePerHart, (ghr_restore_i & ghr_restore_cmt_i) == '0)
  `IDSCP_ASSERT(CmtHartInRange, cmt_valid_i |-> (32'(cmt_hart_i) < NumHarts))
  `IDSCP_ASSERT_KNOWN(RdBtbHitKnown, rd_btb_hit_o)
  `IDSCP_ASSERT_KNOWN(RdGhrKnown, rd_ghr_o)
  `IDSCP_ASSERT_KNOWN_IF(RdBtbKnown, {rd_btb_slot_o, rd_btb_target_o, rd_btb_cond_o, rd_dir_taken_o
                         }, rd_btb_hit_o)

endmodule
