// Branch predictor of the compute front end: gshare counters, BTB and global histories.
//
// Read (IF1): for the fetch word at rd_pc_i of hart rd_hart_i, combinationally from flops,
// the BTB entry of the word (hit, parcel slot, target, conditional) and the gshare counter of
// that slot, indexed by the slot pc xor the hart's speculative history (returned as rd_ghr_o).
// History: per hart, ghr_shift_i shifts in ghr_taken_i; ghr_restore_i (one cycle after a
// mispredict) loads the update's history with its outcome; ghr_restore_cmt_i (one cycle after
// a writeback redirect) loads the committed history, which every committed conditional
// branch (cmt_*) shifts; hart_clear_i zeroes both. Update: upd_valid_i with upd_i trains the
// counter of a conditional branch and writes the BTB for a taken branch or jump that is not a
// return; btb_flush_i[h] invalidates every BTB entry of hart h and blocks its write.
// Parity: every BTB entry and pattern-table row has even parity, checked at a lookup (lookup_i,
// a cycle the cache answers) by its own parity tree from the flops, selected with the fields:
// a bad entry gives no hit, a bad row predicts not taken; the entry is repaired at the end of
// the cycle and err_o[0] (BTB) or err_o[1] (row) pulses one cycle later, from flops. inj_i
// (InjBtb) inverts bits of the next BTB word (bit_a < 64), pattern-table row (64 to 95) or
// speculative return-stack entry pushed (96 to 127, ras_inj_o to the lowest hart pushing);
// inj_done_o pulses one cycle after that write. Updates take effect on the next edge.
module idscp_cmp_fe_bpred
  import idscp_pkg::*;
  import idscp_cmp_pkg::*;
  import idscp_cmp_frontend_pkg::*;
#(
    parameter int unsigned NumHarts      = 4,
    parameter int unsigned GshareEntries = 512,
    parameter int unsigned BtbEntries    = 32
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    // Read in IF1
    input  logic                               lookup_i,           // the cache answers
    input  logic             [    HartIdW-1:0] rd_hart_i,
    input  logic             [           31:3] rd_pc_i,            // fetch word address
    output logic                               rd_btb_hit_o,
    output logic             [      SlotW-1:0] rd_btb_slot_o,
    output logic             [           31:1] rd_btb_target_o,
    output logic                               rd_btb_cond_o,      // a conditional branch
    output logic                               rd_dir_taken_o,
    output logic             [       GhrW-1:0] rd_ghr_o,           // history of the index
    // Speculative histories
    input  logic             [   NumHarts-1:0] hart_clear_i,
    input  logic             [   NumHarts-1:0] ghr_shift_i,
    input  logic             [   NumHarts-1:0] ghr_taken_i,
    input  logic             [   NumHarts-1:0] ghr_restore_i,
    input  logic             [   NumHarts-1:0] ghr_restore_cmt_i,
    // Committed conditional branches (one per cycle)
    input  logic                               cmt_valid_i,
    input  logic             [    HartIdW-1:0] cmt_hart_i,
    input  logic                               cmt_taken_i,
    // Update from the registered branch resolution
    input  logic                               upd_valid_i,
    input  bp_update_t                         upd_i,
    // BTB invalidation per hart
    input  logic             [   NumHarts-1:0] btb_flush_i,
    // Parity events (0 BTB, 1 pattern table) and error injection (InjBtb), also into the
    // speculative return stacks (a push of this cycle, bits to invert)
    output idscp_err_event_t [BpredNumErr-1:0] err_o,
    input  idscp_err_inj_t                     inj_i,
    output logic                               inj_done_o,
    input  logic             [   NumHarts-1:0] ras_push_i,
    output ras_entry_t       [   NumHarts-1:0] ras_inj_o
);

  `include "idscp_assert.svh"

  localparam int unsigned HistW = $clog2(GshareEntries);  // history and index bits
  localparam int unsigned RowW = HistW - SlotW;  // gshare row index bits
  localparam int unsigned Rows = GshareEntries / HalfsPerWord;
  localparam int unsigned BtbIdxW = $clog2(BtbEntries);
  localparam int unsigned BtbTagW = 29 - BtbIdxW;  // pc bits 31 : 3 + BtbIdxW
  localparam int unsigned HartMixW = (BtbIdxW >= HartIdW) ? HartIdW : BtbIdxW;
  localparam int unsigned RowBitsW = 2 * HalfsPerWord;  // counter bits of a row
  localparam int unsigned InjRangeW = InjRasBase - InjRowBase;  // bits of each injection range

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

  // A BTB entry as stored, target in the low bits (the injection's bit numbering). The parity
  // bit makes the XOR of the whole word zero.
  typedef struct packed {
    logic               par;
    logic               valid;
    logic [HartIdW-1:0] hart;
    logic [BtbTagW-1:0] tag;
    logic [SlotW-1:0]   slot;
    logic               cond;
    logic [31:1]        target;
  } btb_word_t;

  localparam int unsigned BtbWordW = $bits(btb_word_t);

  // A pattern-table row as stored: counter c in bits 2c+1:2c, then the parity bit.
  typedef logic [HalfsPerWord-1:0][1:0] cnt_row_t;

  localparam cnt_row_t RowReset = {HalfsPerWord{CntWeakNotTaken}};
  localparam logic RowResetPar = ^RowReset;

  // BTB index of a fetch word: word address bits xor the hart in the top index bits.
  function automatic logic [BtbIdxW-1:0] btb_index(logic [BtbIdxW-1:0] pc_bits,
                                                   logic [HartIdW-1:0] hart);
    logic [BtbIdxW-1:0] idx;
    idx = pc_bits;
    idx[BtbIdxW-1-:HartMixW] = idx[BtbIdxW-1-:HartMixW] ^ hart[HartMixW-1:0];
    return idx;
  endfunction

  // Injection bits of a range starting at base: bit a - base, and bit b - base when double
  // and b lies in the same range (bits past the stored word invert nothing).
  function automatic logic [InjRowBase-1:0] inj_mask(logic [6:0] a, logic [6:0] b, logic dbl,
                                                     int unsigned base, int unsigned size);
    logic [InjRowBase-1:0] m;
    logic                  b_in;
    m    = '0;
    b_in = dbl && (32'(b) >= base) && (32'(b) < base + size);
    for (int unsigned i = 0; i < InjRowBase; i++) begin
      if ((i < size) && ((32'(a) == base + i) || (b_in && (32'(b) == base + i)))) begin
        m[i] = 1'b1;
      end
    end
    return m;
  endfunction

  // ------------------------------------------------------------------------------------------
  // State
  // ------------------------------------------------------------------------------------------
  logic [HistW-1:0] ghr_q[NumHarts];
  logic [HistW-1:0] ghr_d[NumHarts];
  logic [HistW-1:0] cmt_ghr_q[NumHarts];
  logic [HistW-1:0] cmt_ghr_d[NumHarts];
  // The arrays are packed, so that a testbench can force an upset into them.
  cnt_row_t [Rows-1:0] cnt_q;
  cnt_row_t [Rows-1:0] cnt_d;
  logic [Rows-1:0] row_par_q;
  logic [Rows-1:0] row_par_d;
  logic [Rows-1:0] row_chk;  // parity of the stored row (1: bad)
  btb_word_t [BtbEntries-1:0] btb_q;
  btb_word_t [BtbEntries-1:0] btb_d;
  logic [BtbEntries-1:0] btb_dpar;  // parity of the stored fields below valid
  logic [BtbEntries-1:0] btb_chk;  // parity of the stored entry (1: bad)

  // Each entry's and row's parity tree works from the flops, in parallel with the index
  // decode, so that its output is ready when the select passes it with the fields. The
  // fields' tree also gives the parity bit of a repaired (invalidated) entry.
  always_comb begin
    for (int unsigned e = 0; e < BtbEntries; e++) begin
      btb_dpar[e] = ^{btb_q[e].hart, btb_q[e].tag, btb_q[e].slot, btb_q[e].cond, btb_q[e].target};
      btb_chk[e]  = btb_q[e].valid ^ btb_q[e].par ^ btb_dpar[e];
    end
    for (int unsigned r = 0; r < Rows; r++) begin
      row_chk[r] = (^cnt_q[r]) ^ row_par_q[r];
    end
  end

  // ------------------------------------------------------------------------------------------
  // Read. The check bits pass the same selects as the fields, so the parity adds one input to
  // the hit and direction ANDs; the selected fields still need the tag compare.
  // ------------------------------------------------------------------------------------------
  logic [HistW-1:0] rd_ghr;
  logic rd_hart_ok;
  logic [BtbIdxW-1:0] rd_btb_idx;
  btb_word_t rd_btb;
  logic rd_btb_chk;
  logic [RowW-1:0] rd_row;
  logic [SlotW-1:0] rd_col;
  cnt_row_t rd_row_cnt;
  logic rd_row_chk;
  logic btb_bad;  // this lookup reads a BTB entry with a parity error
  logic row_bad;  // this lookup reads a row with a parity error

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
  assign rd_btb = btb_q[rd_btb_idx];
  assign rd_btb_chk = btb_chk[rd_btb_idx];
  assign btb_bad = lookup_i && rd_btb_chk;

  assign rd_btb_hit_o    = rd_btb.valid && (rd_btb.hart == rd_hart_i) &&
                           (rd_btb.tag == rd_pc_i[31 -: BtbTagW]) && !rd_btb_chk;
  assign rd_btb_slot_o = rd_btb.slot;
  assign rd_btb_target_o = rd_btb.target;
  assign rd_btb_cond_o = rd_btb.cond;

  // The row of the word's four counters does not depend on the BTB; the slot selects in it.
  assign rd_row = rd_pc_i[3+:RowW] ^ rd_ghr[HistW-1:SlotW];
  assign rd_row_cnt = cnt_q[rd_row];
  assign rd_row_chk = row_chk[rd_row];
  assign row_bad = lookup_i && rd_row_chk;
  assign rd_col = rd_btb_slot_o ^ rd_ghr[SlotW-1:0];
  assign rd_dir_taken_o = rd_row_cnt[rd_col][1] && !rd_row_chk;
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
  // Error injection: the next BTB write (bit_a below 64), pattern-table write (64 to 95) or
  // speculative return-stack push (96 to 127).
  // ------------------------------------------------------------------------------------------
  logic                       upd_btb_we;
  logic                       upd_cnt_wr;
  logic                       inj_to_btb;
  logic                       inj_to_row;
  logic                       inj_to_ras;
  logic                       inj_fire;
  logic                       inj_used_q;  // performed, arm not yet cleared
  logic                       inj_done_q;
  logic      [InjRowBase-1:0] inj_btb_bits;
  logic      [InjRowBase-1:0] inj_row_bits;
  logic      [InjRowBase-1:0] inj_ras_bits;
  logic      [  NumHarts-1:0] ras_first;  // the lowest hart pushing in this cycle
  btb_word_t                  btb_flip;
  logic      [    RowBitsW:0] row_flip;  // {parity, counters}

  assign inj_to_btb = (32'(inj_i.bit_a) < InjRowBase);
  assign inj_to_row = !inj_to_btb && (32'(inj_i.bit_a) < InjRasBase);
  assign inj_to_ras = (32'(inj_i.bit_a) >= InjRasBase);
  assign inj_fire = inj_i.arm && !inj_used_q &&
                    ((inj_to_btb && upd_btb_we) || (inj_to_row && upd_cnt_wr) ||
                     (inj_to_ras && (|ras_push_i)));
  assign inj_btb_bits = inj_mask(inj_i.bit_a, inj_i.bit_b, inj_i.double_err, 0, InjRowBase);
  assign inj_row_bits = inj_mask(inj_i.bit_a, inj_i.bit_b, inj_i.double_err, InjRowBase, InjRangeW);
  assign inj_ras_bits = inj_mask(inj_i.bit_a, inj_i.bit_b, inj_i.double_err, InjRasBase, InjRangeW);
  assign btb_flip = (inj_fire && inj_to_btb) ? BtbWordW'(inj_btb_bits) : '0;
  assign row_flip = (inj_fire && inj_to_row) ? inj_row_bits[RowBitsW:0] : '0;

  // The pushes come late in IF2 (the aligner's decision); they only select the hart here.
  always_comb begin
    ras_first = '0;
    for (int unsigned h = 0; h < NumHarts; h++) begin
      if (ras_push_i[h] && (ras_first == '0)) begin
        ras_first[h] = 1'b1;
      end
    end
    for (int unsigned h = 0; h < NumHarts; h++) begin
      ras_inj_o[h] = (inj_fire && inj_to_ras && ras_first[h]) ? inj_ras_bits[RasEntryW-1:0] : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inj_used_q <= 1'b0;
      inj_done_q <= 1'b0;
    end else begin
      inj_done_q <= inj_fire;
      if (!inj_i.arm) begin
        inj_used_q <= 1'b0;
      end else if (inj_fire) begin
        inj_used_q <= 1'b1;
      end
    end
  end

  assign inj_done_o = inj_done_q;

  // ------------------------------------------------------------------------------------------
  // Pattern table: one counter update per cycle, read-modify-write of the flop array. The
  // row's parity bit is updated by the difference of the old and new counter, so an error
  // elsewhere in the row survives the update; a row found bad by a lookup is reset instead
  // (its update of the same cycle is dropped).
  // ------------------------------------------------------------------------------------------
  logic [HistW-1:0] upd_cnt_idx;
  logic [ RowW-1:0] upd_row;
  logic [SlotW-1:0] upd_col;
  logic [      1:0] upd_cnt_old;
  logic [      1:0] upd_cnt_new;
  logic             upd_row_par;

  assign upd_cnt_idx = upd_i.pc[HistW:1] ^ upd_ghr;
  assign upd_row     = upd_cnt_idx[HistW-1:SlotW];
  assign upd_col     = upd_cnt_idx[SlotW-1:0];
  assign upd_cnt_old = cnt_q[upd_row][upd_col];
  assign upd_cnt_wr  = upd_valid_i && upd_i.is_cond && !(row_bad && (rd_row == upd_row));
  assign upd_row_par = row_par_q[upd_row] ^ (^upd_cnt_old) ^ (^upd_cnt_new) ^ row_flip[RowBitsW];

  always_comb begin
    upd_cnt_new = upd_cnt_old;
    if (upd_i.taken && (upd_cnt_old != CntStrongTaken)) begin
      upd_cnt_new = upd_cnt_old + 2'd1;
    end else if (!upd_i.taken && (upd_cnt_old != CntStrongNot)) begin
      upd_cnt_new = upd_cnt_old - 2'd1;
    end
  end

  // A write keeps the row's parity except for the injected bits; a repair leaves a good row.
  always_comb begin
    for (int unsigned r = 0; r < Rows; r++) begin
      cnt_d[r]     = cnt_q[r];
      row_par_d[r] = row_par_q[r];
      if (row_bad && (rd_row == RowW'(r))) begin
        cnt_d[r]     = RowReset;
        row_par_d[r] = RowResetPar;
      end else if (upd_cnt_wr && (upd_row == RowW'(r))) begin
        cnt_d[r][upd_col] = upd_cnt_new;
        cnt_d[r]          = cnt_d[r] ^ row_flip[RowBitsW-1:0];
        row_par_d[r]      = upd_row_par;
      end
    end
  end

  // The counters are reset so that the first predictions are defined (weakly not taken).
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cnt_q     <= {Rows{RowReset}};
      row_par_q <= {Rows{RowResetPar}};
    end else begin
      cnt_q     <= cnt_d;
      row_par_q <= row_par_d;
    end
  end

  // ------------------------------------------------------------------------------------------
  // BTB update: taken conditional branches and jumps other than returns.
  // ------------------------------------------------------------------------------------------
  logic      [BtbIdxW-1:0] upd_btb_idx;
  logic                    upd_flushed;
  btb_word_t               btb_wr;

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

  always_comb begin
    btb_wr        = '0;
    btb_wr.valid  = 1'b1;
    btb_wr.hart   = upd_i.hart;
    btb_wr.tag    = upd_i.pc[31-:BtbTagW];
    btb_wr.slot   = upd_i.pc[2:1];
    btb_wr.cond   = upd_i.is_cond;
    btb_wr.target = upd_i.target[31:1];
    btb_wr.par    = ^btb_wr;
  end

  // Per entry: a write stores a new word (and the injected bits); otherwise a lookup that
  // found the entry bad invalidates it with a parity bit matching its fields; otherwise the
  // invalidation of its hart clears valid and inverts the parity bit, so that an error stays.
  always_comb begin
    for (int unsigned e = 0; e < BtbEntries; e++) begin
      logic flushed;
      flushed = 1'b0;
      for (int unsigned h = 0; h < NumHarts; h++) begin
        if (btb_flush_i[h] && (32'(btb_q[e].hart) == h)) begin
          flushed = 1'b1;
        end
      end
      btb_d[e] = btb_q[e];
      if (upd_btb_we && (upd_btb_idx == BtbIdxW'(e))) begin
        btb_d[e] = btb_wr ^ btb_flip;
      end else if (btb_bad && (rd_btb_idx == BtbIdxW'(e))) begin
        btb_d[e].valid = 1'b0;
        btb_d[e].par   = btb_dpar[e];
      end else if (flushed && btb_q[e].valid) begin
        btb_d[e].valid = 1'b0;
        btb_d[e].par   = !btb_q[e].par;
      end
    end
  end

  // Every field is reset, so that the parity of an entry never written is defined.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      btb_q <= '0;
    end else begin
      btb_q <= btb_d;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Parity events, registered: one per bad entry read (the repair makes the next lookup good).
  // ------------------------------------------------------------------------------------------
  idscp_err_event_t err_base;
  idscp_err_event_t [BpredNumErr-1:0] err_d;
  idscp_err_event_t [BpredNumErr-1:0] err_q;

  always_comb begin
    err_base                 = ErrEventNone;
    err_base.src             = ErrSrcBtb;
    err_base.sev             = SevCorrectable;
    err_base.requester.kind  = SrcHart;
    err_base.requester.hart  = rd_hart_i;
    err_d[FeErrBtb]          = err_base;
    err_d[FeErrBtb].valid    = btb_bad;
    err_d[FeErrBtb].addr     = PhysAddrW'(rd_btb_idx);
    err_d[FeErrBtb].syndrome = FeErrSynBtb;
    err_d[FeErrPht]          = err_base;
    err_d[FeErrPht].valid    = row_bad;
    err_d[FeErrPht].addr     = PhysAddrW'(rd_row);
    err_d[FeErrPht].syndrome = FeErrSynPht;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q <= '0;
    end else begin
      for (int unsigned k = 0; k < BpredNumErr; k++) begin
        err_q[k] <= err_d[k].valid ? err_d[k] : ErrEventNone;
      end
    end
  end

  assign err_o = err_q;

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
  // Fields used elsewhere in the front end (return-address stack, redirect) or above the
  // configured history width; injection bits past the BTB word, the row or the stack entry;
  // the parity bit of the entry read (its parity tree includes it).
  logic unused_upd;

  assign unused_upd = ^{upd_i.valid, upd_i.mispredict, upd_i.is_call, upd_i.is_rvc,
                        upd_i.target[0], upd_i.ghr, inj_btb_bits, inj_row_bits, inj_ras_bits,
                        rd_btb.par};

  `IDSCP_ASSERT(RdHartInRange, rd_hart_ok)
  `IDSCP_ASSERT(UpdHartInRange, upd_valid_i |-> upd_hart_ok)
  `IDSCP_ASSERT(UpdCondNotJump, upd_valid_i |-> !(upd_i.is_cond && upd_i.is_jump))
  `IDSCP_ASSERT(RestoreNeedsUpdate, (|ghr_restore_i) |-> upd_valid_i)
  `IDSCP_ASSERT(OneRestorePerHart, (ghr_restore_i & ghr_restore_cmt_i) == '0)
  `IDSCP_ASSERT(CmtHartInRange, cmt_valid_i |-> (32'(cmt_hart_i) < NumHarts))
  `IDSCP_ASSERT(NoHitOnBadEntry, rd_btb_chk |-> !rd_btb_hit_o)
  `IDSCP_ASSERT(NotTakenOnBadRow, rd_row_chk |-> !rd_dir_taken_o)
  `IDSCP_ASSERT(InjDoneAfterFire, inj_done_o |-> inj_used_q)
  `IDSCP_ASSERT(RasInjOneHart, $onehot0(ras_first))
  `IDSCP_ASSERT(RasInjOnPush, (ras_first & ~ras_push_i) == '0)
  `IDSCP_ASSERT_KNOWN(RdBtbHitKnown, rd_btb_hit_o)
  `IDSCP_ASSERT_KNOWN(RdGhrKnown, rd_ghr_o)
  `IDSCP_ASSERT_KNOWN_IF(RdBtbKnown, {rd_btb_slot_o, rd_btb_target_o, rd_btb_cond_o, rd_dir_taken_o
                         }, rd_btb_hit_o)
  `IDSCP_ASSERT_KNOWN(ErrValidKnown, {err_o[FeErrBtb].valid, err_o[FeErrPht].valid})
  `IDSCP_ASSERT_KNOWN(InjDoneKnown, inj_done_o)

endmodule
