// Predictor parity model of tb_frontend, written from the front end page ("Error events"). It
// runs in every test: with nothing planted, any event on err_o or any injection completion is
// an error. A test marks bad entries after planting them (par_btb_bad, par_row_bad) and drives
// the injection input (fe_inj); the model then follows, at each rising edge:
//  * BTB lookups: every cycle the cache answers is a lookup of the entry at the index of its
//    fetch word (pc bits xor the hart in the top index bits); a lookup of a bad entry expects
//    one ErrSrcBtb event on err_o[0] in the next cycle (index, hart, syndrome 0x01) and makes
//    the entry good; in a cycle with no such lookup, err_o[0] must stay low;
//  * BTB writes: a taken conditional branch or jump that is not a return, sent on bp_update_i
//    in cycle k, writes its entry at the end of k + 1, which makes the entry good, or bad when
//    an armed injection with BIT_A below 64 takes that write (a single bit);
//  * pattern-table writes: every conditional branch of bp_update_i writes the counter row of
//    its pc and recorded history at the end of k + 1; an armed injection with BIT_A of 64 to
//    95 takes it and makes the row bad when bit BIT_A - 64 is in the row (0 to 8);
//  * err_o[1]: every event must name a bad row, which it makes good (the model cannot compute
//    the history of every lookup, so a test checks at its end that each bad row was reported);
//  * err_o[2] (return stacks): every event must have the page's fields (ErrSrcBtb,
//    correctable, a hart, syndrome 0x03 to 0x05, an entry index below RasEntries) and come
//    while a test allows one (par_ras_allow, set when it plants an upset); events are logged in
//    par_ras_events for the test to compare with the entry it expects;
//  * inj_done: exactly in the cycle after the write that took the injection; for BIT_A of 96
//    or more (the next speculative return-stack push, which the ports do not show) in any
//    cycle after one in which the injection was armed and not yet taken.

localparam int unsigned PBtbIdxW = $clog2(Cfg.BtbEntries);
localparam int unsigned PHistW = $clog2(Cfg.GshareEntries);
localparam int unsigned PMixW = (PBtbIdxW >= HartIdW) ? HartIdW : PBtbIdxW;
localparam int unsigned PBtbWordW = 31 + 1 + 2 + (29 - PBtbIdxW) + HartIdW + 2;
localparam int unsigned PRowBits = 9;  // four 2-bit counters and the parity bit

bit par_btb_bad[int unsigned];
bit par_row_bad[int unsigned];
int unsigned par_btb_events[int unsigned];
int unsigned par_row_events[int unsigned];
int unsigned par_n_btb = 0;
int unsigned par_n_row = 0;
int unsigned par_n_inj = 0;
bit par_look_valid = 1'b0;  // a request was accepted in the previous cycle
bit [31:0] par_look_addr;
int unsigned par_look_hart;
bit par_btb_exp = 1'b0;  // an event expected on err_o[0] in this cycle
int unsigned par_btb_exp_idx;
int unsigned par_btb_exp_hart;
bit par_wr_valid = 1'b0;  // the update of the previous cycle writes now
bp_update_t par_wr;
bit par_inj_used = 1'b0;
bit par_inj_done_exp = 1'b0;
int unsigned par_inj_last_idx;  // entry or row that the last injection went into
bit par_inj_last_btb;
bit par_ras_open = 1'b0;  // a return-stack injection was armed and not taken in the last cycle
int unsigned par_n_ras_inj = 0;
int unsigned par_ras_allow = 0;  // return-stack events a test expects
typedef struct {
  longint unsigned cyc;
  int unsigned     hart;
  bit [7:0]        syndrome;
  int unsigned     entry;
} par_ras_ev_t;
par_ras_ev_t par_ras_events[$];

function automatic int unsigned tb_btb_index(bit [31:0] addr, int unsigned h);
  int unsigned idx = (addr >> 3) & ((1 << PBtbIdxW) - 1);
  return idx ^ ((h & ((1 << PMixW) - 1)) << (PBtbIdxW - PMixW));
endfunction

function automatic int unsigned tb_row_index(bit [31:0] pc, bit [GhrW-1:0] ghr);
  return ((((pc >> 1) ^ 32'(ghr)) & ((1 << PHistW) - 1)) >> 2);
endfunction

function automatic bit tb_btb_writes(bp_update_t u);
  return u.valid && u.taken && !u.is_ret && (u.is_cond || u.is_jump);
endfunction

always @(posedge clk) begin
  if (!rst_n) begin
    par_look_valid   = 1'b0;
    par_btb_exp      = 1'b0;
    par_wr_valid     = 1'b0;
    par_inj_done_exp = 1'b0;
  end else begin
    // Events and completions due in this cycle.
    if (par_btb_exp) begin
      void'(tb_check(
          fe_err[FeErrBtb].valid && fe_err[FeErrBtb].src == ErrSrcBtb &&
                     fe_err[FeErrBtb].sev == SevCorrectable &&
                     fe_err[FeErrBtb].addr == PhysAddrW'(par_btb_exp_idx) &&
                     fe_err[FeErrBtb].syndrome == FeErrSynBtb &&
                     fe_err[FeErrBtb].requester.kind == SrcHart &&
                     32'(fe_err[FeErrBtb].requester.hart) == par_btb_exp_hart,
          $sformatf(
              {
                "BTB parity event for entry %0d of hart %0d: got valid %0b src %0d ",
                "addr %0h syndrome %02h hart %0d"
              },
              par_btb_exp_idx,
              par_btb_exp_hart,
              fe_err[FeErrBtb].valid,
              fe_err[FeErrBtb].src,
              fe_err[FeErrBtb].addr,
              fe_err[FeErrBtb].syndrome,
              fe_err[FeErrBtb].requester.hart)
      ));
      par_n_btb++;
      par_btb_events[par_btb_exp_idx]++;
    end else if (fe_err[FeErrBtb].valid) begin
      void'(tb_check(
          1'b0,
          $sformatf(
              "BTB parity event (addr %0h) without a bad entry looked up", fe_err[FeErrBtb].addr)
      ));
    end
    if (fe_err[FeErrPht].valid) begin
      automatic int unsigned r = int'(fe_err[FeErrPht].addr);
      void'(tb_check(
          par_row_bad.exists(
              r
          ) && fe_err[FeErrPht].src == ErrSrcBtb && fe_err[FeErrPht].sev == SevCorrectable &&
              fe_err[FeErrPht].syndrome == FeErrSynPht && fe_err[FeErrPht].requester.kind ==
              SrcHart && 32'(fe_err[FeErrPht].requester.hart) < NumHarts,
          $sformatf(
              "pattern-table event for row %0h (bad %0b, src %0d, syndrome %02h)",
              r,
              par_row_bad.exists(
                  r
              ),
              fe_err[FeErrPht].src,
              fe_err[FeErrPht].syndrome)
      ));
      if (par_row_bad.exists(r)) par_row_bad.delete(r);
      par_n_row++;
      par_row_events[r]++;
    end
    if (fe_err[FeErrRas].valid) begin
      void'(tb_check(
          par_ras_allow > 0 && fe_err[FeErrRas].src == ErrSrcBtb &&
              fe_err[FeErrRas].sev == SevCorrectable &&
              fe_err[FeErrRas].requester.kind == SrcHart &&
              32'(fe_err[FeErrRas].requester.hart) < NumHarts &&
              fe_err[FeErrRas].syndrome inside {FeErrSynRasSpec, FeErrSynRasRes, FeErrSynRasCmt} &&
              fe_err[FeErrRas].addr < PhysAddrW'(Cfg.RasEntries),
          $sformatf(
              {
                "return-stack event (%0d allowed): src %0d sev %0d hart %0d syndrome %02h ",
                "entry %0h"
              },
              par_ras_allow,
              fe_err[FeErrRas].src,
              fe_err[FeErrRas].sev,
              fe_err[FeErrRas].requester.hart,
              fe_err[FeErrRas].syndrome,
              fe_err[FeErrRas].addr)
      ));
      if (par_ras_allow > 0) par_ras_allow--;
      par_ras_events.push_back('{cyc: cyc, hart: int'(fe_err[FeErrRas].requester.hart),
                               syndrome: fe_err[FeErrRas].syndrome,
                               entry: int'(fe_err[FeErrRas].addr)});
    end
    if (fe_inj_done && !par_inj_done_exp && par_ras_open) begin
      par_inj_used = 1'b1;
      par_n_inj++;
      par_n_ras_inj++;
    end else begin
      void'(tb_check(
          fe_inj_done == par_inj_done_exp,
          $sformatf(
              "inj_done_o %0b, expected %0b", fe_inj_done, par_inj_done_exp)
      ));
    end
    par_inj_done_exp = 1'b0;
    // Lookup of this cycle (the response to the request accepted in the previous cycle), from
    // the state at the start of the cycle.
    par_btb_exp = 1'b0;
    if (par_look_valid) begin
      automatic int unsigned idx = tb_btb_index(par_look_addr, par_look_hart);
      if (par_btb_bad.exists(idx)) begin
        par_btb_exp      = 1'b1;
        par_btb_exp_idx  = idx;
        par_btb_exp_hart = par_look_hart;
        par_btb_bad.delete(idx);
      end
    end
    // Writes at the end of this cycle (the update sent in the previous cycle).
    if (par_wr_valid) begin
      bit fire_btb;
      bit fire_row;
      fire_btb = fe_inj.arm && !par_inj_used && (fe_inj.bit_a < 64) && tb_btb_writes(par_wr);
      fire_row = fe_inj.arm && !par_inj_used && (fe_inj.bit_a >= 64) && (fe_inj.bit_a < 96) &&
          par_wr.is_cond;
      if (tb_btb_writes(par_wr)) begin
        automatic int unsigned idx = tb_btb_index(par_wr.pc, int'(par_wr.hart));
        if (par_btb_bad.exists(idx)) par_btb_bad.delete(idx);
        if (fire_btb) begin
          automatic
          bit
          one = !fe_inj.double_err || (fe_inj.bit_b >= 64) || (fe_inj.bit_b == fe_inj.bit_a);
          if (one && fe_inj.bit_a < PBtbWordW) par_btb_bad[idx] = 1'b1;
          par_inj_last_idx = idx;
          par_inj_last_btb = 1'b1;
        end
      end
      if (fire_row) begin
        automatic int unsigned r = tb_row_index(par_wr.pc, par_wr.ghr);
        automatic
        bit
        one = !fe_inj.double_err || (fe_inj.bit_b < 64) || (fe_inj.bit_b >= 96) ||
            (fe_inj.bit_b == fe_inj.bit_a);
        if (one && (fe_inj.bit_a - 64) < PRowBits) par_row_bad[r] = 1'b1;
        par_inj_last_idx = r;
        par_inj_last_btb = 1'b0;
      end
      if (fire_btb || fire_row) begin
        par_inj_used     = 1'b1;
        par_inj_done_exp = 1'b1;
        par_n_inj++;
      end
    end
    if (!fe_inj.arm) par_inj_used = 1'b0;
    par_ras_open   = fe_inj.arm && !par_inj_used && (fe_inj.bit_a >= 96);
    par_wr_valid   = bp_update.valid;
    par_wr         = bp_update;
    // The request accepted now is looked up in the next cycle.
    par_look_valid = ic_req_valid && ic_req_ready;
    par_look_addr  = ic_req.addr;
    par_look_hart  = int'(ic_req.hart);
  end
end

// Pops of hart 0 seen by the tests: the history of the first instance of par_seen_pc predicted
// taken (par_seen_*), and the prediction of the first instance of par_chk_pc with history
// par_chk_ghr after par_chk_armed (par_chk_*).
bit            par_seen_valid = 1'b1;
bit [    31:0] par_seen_pc;
bit [GhrW-1:0] par_seen_ghr;
bit            par_chk_armed = 1'b0;
bit            par_chk_done = 1'b0;
bit            par_chk_taken;
bit [    31:0] par_chk_pc;
bit [GhrW-1:0] par_chk_ghr;

always @(posedge clk) begin
  if (rst_n && fe_pop[0]) begin
    if (!par_seen_valid && fe_insn[0].pc == par_seen_pc && fe_insn[0].pred_taken) begin
      par_seen_valid = 1'b1;
      par_seen_ghr   = fe_insn[0].ghr;
    end
    if (par_chk_armed && fe_insn[0].pc == par_chk_pc && fe_insn[0].ghr == par_chk_ghr) begin
      par_chk_armed = 1'b0;
      par_chk_done  = 1'b1;
      par_chk_taken = fe_insn[0].pred_taken;
    end
  end
end

// Puts hart h to sleep and waits until it has nothing in flight: no fetch (sleep), its fetch
// buffer popped and every popped instruction resolved, for eight cycles in a row.
task automatic fe_quiet(int h);
  int unsigned calm = 0;
  @(negedge clk);
  hart_sleep[h] = 1'b1;
  for (int w = 0; w < 500 && calm < 8; w++) begin
    @(negedge clk);
    calm = (pend[h].size() == 0 && !fe_valid[h] && !ic_rsp_valid && !bp_update.valid) ?
        calm + 1 : 0;
  end
  void'(tb_check(calm == 8, $sformatf("hart %0d did not go quiet", h)));
endtask

// An upset of bit b of BTB entry idx (front end page, "Stored words"): forced for one cycle,
// so that the entry keeps it, and one more cycle for the entry's check flop to load it.
task automatic fe_flip_btb(int unsigned idx, int unsigned b);
  logic [Cfg.BtbEntries*PBtbWordW-1:0] v;
  @(negedge clk);
  v = u_dut.u_bpred.btb_q;
  v[idx*PBtbWordW+b] = !v[idx*PBtbWordW+b];
  force u_dut.u_bpred.btb_q = v;
  @(negedge clk);
  release u_dut.u_bpred.btb_q;
  @(negedge clk);
endtask

// An upset of bit b (0 to 8) of pattern-table row r: bits 2c+1:2c counter c, bit 8 parity.
task automatic fe_flip_row(int unsigned r, int unsigned b);
  logic [Cfg.GshareEntries*2-1:0] c;
  logic [Cfg.GshareEntries/4-1:0] p;
  @(negedge clk);
  c = u_dut.u_bpred.cnt_q;
  p = u_dut.u_bpred.row_par_q;
  if (b < 8) begin
    c[r*8+b] = !c[r*8+b];
    force u_dut.u_bpred.cnt_q = c;
  end else begin
    p[r] = !p[r];
    force u_dut.u_bpred.row_par_q = p;
  end
  @(negedge clk);
  if (b < 8) release u_dut.u_bpred.cnt_q;
  else release u_dut.u_bpred.row_par_q;
  @(negedge clk);
endtask
