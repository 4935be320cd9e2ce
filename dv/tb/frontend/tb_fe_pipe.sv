// Pipeline model of tb_frontend. step() runs at every falling edge and drives this cycle's
// fe_pop_i, redirect_i, bp_update_i and hart controls:
//  * resolve: the oldest popped instruction of one hart whose execute delay is over is compared
//    with the program's true control flow (true_next); a control transfer sends bp_update_i, a
//    mispredict (pred_taken/pred_target against the truth) also redirect_i[0] to the true pc;
//    an instruction with fetch_err traps (redirect_i[1] to a random instruction start);
//  * trap: redirect_i[1] of a random hart to a random instruction start (trap_pm per mille);
//  * pop: one valid head of a hart that is not redirected in this cycle, checked against the
//    program at the pc where that hart's path must continue (the redirect target after a
//    redirect), so that a lost or duplicated instruction is seen at once;
//  * hart reset, fetch enable and sleep changes, FENCE.I pulses (rst_pm, en_pm, sleep_pm,
//    fencei_pm per mille);
//  * a directed redirect of a test (dredir_now: port, pc), also of a hart it holds out of the
//    pop and resolve mask.
// A model of the return stacks' pointers and counts on the true path, from the front end
// page's push, pop and restore rules: the resolved stack (ras_res_*_m, which the speculative
// stack equals at each true-path instruction) and the committed stack (ras_cmt_*_m, which a
// writeback redirect copies into it; a test applies the cut of a restore it provokes). It names
// the entry each resolved return pops (ret_log) and is exact while no trap or reset drops
// updates that the model has applied.
// Instructions popped after a mispredicted one are on the wrong path: they are checked against
// the memory at their pc and dropped when the redirect comes.

typedef struct {
  fe_insn_t        insn;
  longint unsigned due;
} pend_t;

bit pipe_run = 1'b0;
int unsigned pop_pct = 80;
int unsigned resolve_delay = 3;
int unsigned trap_pm = 4;
int unsigned rst_pm = 0;
int unsigned en_pm = 0;
int unsigned sleep_pm = 0;
int unsigned fencei_pm = 0;
bit toggles_on = 1'b0;
bit [3:0] pipe_hart_mask = 4'hF;  // harts popped and resolved

bit [31:0] exp_pc[4];
pend_t pend[4][$];
bit [31:0] cstack[4][$];
int unsigned visits[4][bit [31:0]];
int unsigned rst_left[4];
int unsigned en_left[4];
int unsigned sleep_left[4];
longint unsigned idle_cycles[4];

int unsigned n_pop[4];
int unsigned n_ctrl = 0;
int unsigned n_mispred = 0;
int unsigned n_trap = 0;
int unsigned n_ferr = 0;
int unsigned n_wrong_path = 0;
int unsigned n_hart_rst = 0;
int unsigned n_both_ports = 0;
int unsigned acc_ctrl = 0;  // accuracy window counters (set by a test)
int unsigned acc_mispred = 0;
// Fetch-rate and latency counters of the bound tests (fe_rate, fe_accuracy): a bubble is a
// cycle in which a hart could have been popped (in the mask, out of reset, enabled, awake, not
// redirected, pipeline room) but its head was not valid; an empty cycle is one in which no hart
// could be popped while at least one could have been. redirect_lat is the number of cycles from
// a redirect issued here to the first valid head of that hart.
int unsigned n_bubble[4];
int unsigned n_empty = 0;
longint unsigned lat_from[4];
bit lat_pending[4];
int unsigned lat_max = 0;
int unsigned lat_count = 0;
int unsigned n_exit_mispred = 0;  // mispredicts of the kernel's loop-closing branch
// Directed events of fe_accuracy, applied by pipe_step so that they keep its ordering: a hart
// reset to rst_pc (three cycles), or a FENCE.I (hart_fencei_i for one cycle) followed in the
// next cycle by its writeback redirect to fencei_pc. watch_pc: the first resolution of that pc
// after the event records whether it was mispredicted.
bit [3:0] rst_now = '0;
bit [31:0] rst_pc[4];
bit [3:0] fencei_now = '0;
bit [3:0] fencei_due = '0;
bit [31:0] fencei_pc[4];
bit [3:0] watch_armed = '0;
bit [3:0] watch_done = '0;
bit [3:0] watch_mispred = '0;
bit [31:0] watch_pc[4];
int unsigned n_fencei = 0;
bit [3:0] dredir_now = '0;
bit dredir_port[4];
bit [31:0] dredir_pc[4];

// Return-stack model (true path) and the log of resolved returns.
typedef struct {
  longint unsigned cyc;
  bit [31:0]       pc;
  int              idx;         // entry the return pops, -1 with the modelled stack empty
  bit              pred_taken;  // predicted taken (from the return stack)
  bit              mispred;
} ret_log_t;

int unsigned ras_res_ptr_m[4];
int unsigned ras_res_cnt_m[4];
int unsigned ras_cmt_ptr_m[4];
int unsigned ras_cmt_cnt_m[4];
int ras_pop_idx_m[4];  // resolved-stack entry popped by the last return resolved
ret_log_t ret_log[4][$];

function automatic void ras_model_clear(int h);
  ras_res_ptr_m[h] = 0;
  ras_res_cnt_m[h] = 0;
  ras_cmt_ptr_m[h] = 0;
  ras_cmt_cnt_m[h] = 0;
endfunction

// A writeback redirect copies the committed stack into the others.
function automatic void ras_model_restore_cmt(int h);
  ras_res_ptr_m[h] = ras_cmt_ptr_m[h];
  ras_res_cnt_m[h] = ras_cmt_cnt_m[h];
endfunction

// Push, pop, or both (replace the top) on one stack's pointer and count; returns the entry a
// pop reads, -1 for a pop of an empty stack or no pop.
function automatic int ras_model_step(ref int unsigned ptr, ref int unsigned cnt, input bit push,
                                      input bit pop);
  int unsigned n = Cfg.RasEntries;
  int          rd = (pop && cnt > 0) ? int'(ptr) : -1;
  if (push && pop && cnt > 0) return rd;
  if (push) begin
    ptr = (ptr + 1) % n;
    if (cnt < n) cnt++;
  end else if (pop && cnt > 0) begin
    ptr = (ptr + n - 1) % n;
    cnt--;
  end
  return rd;
endfunction

function automatic void ras_model_op(int h, bit push, bit pop);
  ras_pop_idx_m[h] = ras_model_step(ras_res_ptr_m[h], ras_res_cnt_m[h], push, pop);
  void'(ras_model_step(ras_cmt_ptr_m[h], ras_cmt_cnt_m[h], push, pop));
endfunction

function automatic int unsigned total_pops();
  int unsigned s = 0;
  for (int h = 0; h < NumHarts; h++) s += n_pop[h];
  return s;
endfunction

// A 32-bit instruction at pc that starts in parcel 3 needs a second fetch word.
function automatic bit straddles(int h, bit [31:0] pc);
  return (prog[h].read_half(pc) & 16'h3) == 16'h3 && pc[2:1] == 2'd3;
endfunction

function automatic bit is_link(bit [4:0] r);
  return (r == 5'd1) || (r == 5'd5);
endfunction

// True next pc of the instruction at pc of hart h, and its branch-update fields. Called once
// per instruction on the true path, in order.
function automatic bit [31:0] true_next(int h, bit [31:0] pc, output bp_update_t u);
  bit          [31:0] w = prog[h].insn32(pc);
  bit          [31:0] raw = prog[h].raw_at(pc);
  bit          [31:0] seq = pc + ((raw[1:0] == 2'b11) ? 32'd4 : 32'd2);
  bit          [31:0] nxt = seq;
  bit                 is_br;
  int unsigned        v;
  u             = '0;
  u.hart        = HartIdW'(h);
  u.pc          = pc;
  u.is_rvc      = (raw[1:0] != 2'b11);
  v             = visits[h].exists(pc) ? visits[h][pc] : 0;
  visits[h][pc] = v + 1;
  case (w[6:0])
    7'b1101111: begin  // JAL
      u.valid   = 1'b1;
      u.is_jump = 1'b1;
      u.is_call = is_link(w[11:7]);
      u.taken   = 1'b1;
      nxt       = prog[h].static_target(pc, is_br);
      if (u.is_call) cstack[h].push_back(seq);
      ras_model_op(h, u.is_call, 1'b0);
    end
    7'b1100111: begin  // JALR
      u.valid   = 1'b1;
      u.is_jump = 1'b1;
      u.is_call = is_link(w[11:7]);
      u.is_ret  = is_link(w[19:15]) && (w[11:7] == 5'd0);
      u.taken   = 1'b1;
      if (u.is_ret && cstack[h].size() > 0) nxt = cstack[h].pop_back();
      else nxt = prog[h].jalr_tab[v%prog[h].jalr_tab.size()];
      if (u.is_call) cstack[h].push_back(seq);
      if (cstack[h].size() > 32) void'(cstack[h].pop_front());
      ras_model_op(h, u.is_call, u.is_ret);
    end
    7'b1100011: begin  // conditional branch
      u.valid   = 1'b1;
      u.is_cond = 1'b1;
      if (prog[h].trip.exists(pc)) u.taken = ((v % prog[h].trip[pc]) != prog[h].trip[pc] - 1);
      else u.taken = prog[h].fwd_taken.exists(pc) && prog[h].fwd_taken[pc];
      if (u.taken) nxt = prog[h].static_target(pc, is_br);
    end
    default: ;
  endcase
  u.target = nxt;
  return nxt;
endfunction

// Checks a popped head against the program at the pc where the hart's path continues.
function automatic void check_pop(int h, fe_insn_t f);
  bit [31:0] raw = prog[h].raw_at(exp_pc[h]);
  bit        rvc = (raw[1:0] != 2'b11);
  bit [31:0] seq = exp_pc[h] + (rvc ? 32'd2 : 32'd4);
  bit        err_lo = prog[h].is_err(exp_pc[h]);
  bit        err_hi = !rvc && (exp_pc[h][2:1] == 2'b11) && prog[h].is_err(exp_pc[h] + 2);
  n_pop[h]++;
  void'(tb_check(
      f.pc == exp_pc[h],
      $sformatf(
          "hart %0d popped pc %08h, expected %08h (lost, duplicated or misdirected instruction)",
          h,
          f.pc,
          exp_pc[h])
  ));
  if (f.pc != exp_pc[h]) begin
    exp_pc[h] = f.pc;  // resynchronise to keep checking the rest of the stream
    raw = prog[h].raw_at(f.pc);
    rvc = (raw[1:0] != 2'b11);
    seq = f.pc + (rvc ? 32'd2 : 32'd4);
    err_lo = prog[h].is_err(f.pc);
    err_hi = !rvc && (f.pc[2:1] == 2'b11) && prog[h].is_err(f.pc + 2);
  end
  void'(tb_check(
      f.fetch_err == (err_lo || err_hi),
      $sformatf(
          "hart %0d pc %08h: fetch_err %0b, expected %0b", h, f.pc, f.fetch_err, err_lo || err_hi)
  ));
  if (f.fetch_err) begin
    n_ferr++;
    if (err_lo || err_hi) begin
      void'(tb_check(
          f.fetch_tval == (err_lo ? f.pc : f.pc + 2),
          $sformatf(
              "hart %0d pc %08h: fetch_tval %08h, expected %08h",
              h,
              f.pc,
              f.fetch_tval,
              err_lo ? f.pc : f.pc + 2)
      ));
    end
    return;
  end
  void'(tb_check(
      f.insn_raw == raw && f.is_rvc == rvc,
      $sformatf(
          "hart %0d pc %08h: insn_raw %08h is_rvc %0b, memory %08h",
          h,
          f.pc,
          f.insn_raw,
          f.is_rvc,
          raw)
  ));
  void'(tb_check(
      f.insn == (rvc ? tb_rvc_ref_pkg::rvc_expand(
          raw[15:0]
      ) : raw),
      $sformatf(
          "hart %0d pc %08h: insn %08h, expansion of %08h is %08h",
          h,
          f.pc,
          f.insn,
          raw,
          rvc ? tb_rvc_ref_pkg::rvc_expand(
              raw[15:0]
          ) : raw)
  ));
  if (!f.pred_taken) begin
    void'(tb_check(
        f.pred_target == seq,
        $sformatf(
            "hart %0d pc %08h: not predicted taken, pred_target %08h, expected %08h",
            h,
            f.pc,
            f.pred_target,
            seq)
    ));
  end else begin
    void'(tb_check(
        tb_rvc_ref_pkg::is_ctrl(
            f.insn
        ),
        $sformatf(
            "hart %0d pc %08h: %08h predicted taken but not a control transfer", h, f.pc, f.insn)
    ));
  end
  exp_pc[h] = f.pred_taken ? f.pred_target : seq;
endfunction

function automatic void redirect_hart(int h, bit [31:0] pc);
  pend[h].delete();
  exp_pc[h] = pc;
endfunction

task automatic pipe_step();
  bit         redir_h[4];
  int         cand   [$];
  bp_update_t u;
  @(negedge clk);
  cyc++;
  fe_pop      = '0;
  redirect    = '0;
  bp_update   = '0;
  hart_fencei = '0;
  if (!rst_n || !pipe_run) return;
  for (int h = 0; h < 4; h++) redir_h[h] = 1'b0;
  // Hart controls.
  for (int h = 0; h < NumHarts; h++) begin
    if (rst_now[h]) begin
      rst_now[h]      = 1'b0;
      rst_left[h]     = 3;
      hart_rst[h]     = 1'b1;
      hart_boot_pc[h] = rst_pc[h];
      redirect_hart(h, rst_pc[h]);
      cstack[h].delete();
      ras_model_clear(h);
      lat_pending[h] = 1'b0;
      n_hart_rst++;
    end else if (rst_left[h] > 0) begin
      rst_left[h]--;
      if (rst_left[h] < 3) begin
        void'(tb_check(!fe_valid[h], $sformatf("hart %0d in reset with a valid head", h)));
      end
      if (rst_left[h] == 0) hart_rst[h] = 1'b0;
    end else if (toggles_on && $urandom_range(999) < rst_pm) begin
      rst_left[h]     = $urandom_range(8, 3);
      hart_rst[h]     = 1'b1;
      hart_boot_pc[h] = prog[h].random_start();
      redirect_hart(h, hart_boot_pc[h]);
      cstack[h].delete();
      ras_model_clear(h);
      n_hart_rst++;
    end
    if (en_left[h] > 0) begin
      en_left[h]--;
      if (en_left[h] == 0) hart_fetch_en[h] = 1'b1;
    end else if (toggles_on && $urandom_range(999) < en_pm) begin
      en_left[h]       = $urandom_range(40, 1);
      hart_fetch_en[h] = 1'b0;
    end
    // A FENCE.I without its redirect only costs predictions: random pulses with the toggles.
    if (toggles_on && $urandom_range(999) < fencei_pm) hart_fencei[h] = 1'b1;
    if (sleep_left[h] > 0) begin
      sleep_left[h]--;
      if (sleep_left[h] == 0) hart_sleep[h] = 1'b0;
    end else if (toggles_on && $urandom_range(999) < sleep_pm) begin
      sleep_left[h] = $urandom_range(40, 1);
      hart_sleep[h] = 1'b1;
    end
  end
  // Resolve the oldest instruction of one hart.
  for (int h = 0; h < NumHarts; h++) begin
    // A hart whose FENCE.I redirects in this cycle resolves nothing (the pipeline kills its
    // younger instructions).
    if (pipe_hart_mask[h] && !hart_rst[h] && !fencei_due[h] && pend[h].size() > 0 &&
        pend[h][0].due <= cyc) begin
      cand.push_back(h);
    end
  end
  if (cand.size() > 0) begin
    int              h = cand[$urandom_range(cand.size()-1)];
    fe_insn_t        f = pend[h][0].insn;
    bit       [31:0] nxt;
    bit       [31:0] pred;
    void'(pend[h].pop_front());
    if (f.fetch_err) begin
      redirect[1] = '{valid: 1'b1, hart: HartIdW'(h), pc: prog[h].random_start()};
      redirect_hart(h, redirect[1].pc);
      ras_model_restore_cmt(h);
      redir_h[h] = 1'b1;
      lat_from[h] = cyc;
      lat_pending[h] = !straddles(h, redirect[1].pc);
      n_trap++;
    end else begin
      nxt  = true_next(h, f.pc, u);
      pred = f.pred_taken ? f.pred_target : f.pc + (f.is_rvc ? 32'd2 : 32'd4);
      if (watch_armed[h] && f.pc == watch_pc[h]) begin
        watch_armed[h]   = 1'b0;
        watch_done[h]    = 1'b1;
        watch_mispred[h] = (pred != nxt);
      end
      if (u.is_ret) begin
        ret_log[h].push_back('{cyc: cyc, pc: f.pc, idx: ras_pop_idx_m[h],
                             pred_taken: f.pred_taken, mispred: (pred != nxt)});
      end
      if (u.valid) begin
        n_ctrl++;
        acc_ctrl++;
      end
      u.ghr = f.ghr;
      if (pred != nxt) begin
        u.valid      = 1'b1;
        u.mispredict = 1'b1;
        redirect[0]  = '{valid: 1'b1, hart: HartIdW'(h), pc: nxt};
        n_wrong_path += pend[h].size();
        redirect_hart(h, nxt);
        redir_h[h] = 1'b1;
        lat_from[h] = cyc;
        lat_pending[h] = !straddles(h, nxt);
        if (f.pc == prog[h].exit_pc) n_exit_mispred++;
        n_mispred++;
        acc_mispred++;
      end
      bp_update = u;
    end
  end
  // Trap of a random hart (port 1; wins over port 0 for the same hart).
  if (!redirect[1].valid && $urandom_range(999) < trap_pm) begin
    int h = $urandom_range(NumHarts - 1);
    if (pipe_hart_mask[h] && !hart_rst[h]) begin
      if (redirect[0].valid && redirect[0].hart == HartIdW'(h)) n_both_ports++;
      redirect[1] = '{valid: 1'b1, hart: HartIdW'(h), pc: prog[h].random_start()};
      redirect_hart(h, redirect[1].pc);
      ras_model_restore_cmt(h);
      redir_h[h] = 1'b1;
      lat_from[h] = cyc;
      lat_pending[h] = !straddles(h, redirect[1].pc);
      n_trap++;
    end
  end
  // FENCE.I: the request cycle, then its writeback redirect (port 1 wins over this cycle's
  // mispredict of the hart).
  for (int h = 0; h < NumHarts; h++) begin
    if (fencei_due[h] && !redirect[1].valid) begin
      fencei_due[h] = 1'b0;
      redirect[1]   = '{valid: 1'b1, hart: HartIdW'(h), pc: fencei_pc[h]};
      redirect_hart(h, fencei_pc[h]);
      ras_model_restore_cmt(h);
      cstack[h].delete();
      redir_h[h]     = 1'b1;
      lat_pending[h] = 1'b0;
    end else if (fencei_now[h]) begin
      fencei_now[h]  = 1'b0;
      fencei_due[h]  = 1'b1;
      hart_fencei[h] = 1'b1;
      n_fencei++;
    end
  end
  // Directed redirects of a test, each when its port is free and the other port does not
  // redirect the same hart in this cycle (two harts can take the two ports together).
  for (int h = 0; h < NumHarts; h++) begin
    if (dredir_now[h] && !redirect[dredir_port[h]].valid &&
        !(redirect[!dredir_port[h]].valid && redirect[!dredir_port[h]].hart == HartIdW'(h))) begin
      dredir_now[h] = 1'b0;
      redirect[dredir_port[h]] = '{valid: 1'b1, hart: HartIdW'(h), pc: dredir_pc[h]};
      redirect_hart(h, dredir_pc[h]);
      if (dredir_port[h]) ras_model_restore_cmt(h);
      redir_h[h]     = 1'b1;
      lat_pending[h] = 1'b0;
    end
  end
  // Redirect latency: the first valid head after a redirect of the hart.
  for (int h = 0; h < NumHarts; h++) begin
    if (lat_pending[h] && !redir_h[h] && fe_valid[h]) begin
      lat_pending[h] = 1'b0;
      lat_count++;
      if (cyc - lat_from[h] > lat_max) lat_max = cyc - lat_from[h];
    end
    if (hart_rst[h] || !hart_fetch_en[h] || hart_sleep[h]) lat_pending[h] = 1'b0;
  end
  // Pop one head.
  cand.delete();
  for (int h = 0; h < NumHarts; h++) begin
    if (pipe_hart_mask[h] && fe_valid[h] && !hart_rst[h] && !redir_h[h] && pend[h].size() < 4) begin
      cand.push_back(h);
    end
  end
  begin
    bit runnable = 1'b0;
    for (int h = 0; h < NumHarts; h++) begin
      if (pipe_hart_mask[h] && !hart_rst[h] && hart_fetch_en[h] && !hart_sleep[h] && !redir_h[h]
          && pend[h].size() < 4) begin
        runnable = 1'b1;
        if (!fe_valid[h]) n_bubble[h]++;
      end
    end
    if (runnable && cand.size() == 0) n_empty++;
  end
  if (cand.size() > 0 && $urandom_range(99) < pop_pct) begin
    int    h = cand[$urandom_range(cand.size() - 1)];
    pend_t p;
    check_pop(h, fe_insn[h]);
    p.insn = fe_insn[h];
    p.due  = cyc + $urandom_range(resolve_delay);
    pend[h].push_back(p);
    fe_pop[h] = 1'b1;
    idle_cycles[h] = 0;
  end
  // Progress of harts that can run.
  for (int h = 0; h < NumHarts; h++) begin
    if (!pipe_hart_mask[h] || hart_rst[h] || !hart_fetch_en[h] || hart_sleep[h] || fe_pop[h]) begin
      idle_cycles[h] = 0;
    end else begin
      idle_cycles[h]++;
      if (idle_cycles[h] == 3000) begin
        void'(tb_check(1'b0, $sformatf("hart %0d made no progress for 3000 cycles (pc %08h)", h,
                                       exp_pc[h])));
      end
    end
  end
endtask

initial begin : pipe_engine
  forever pipe_step();
end

// Resets the front end and starts every hart at a random instruction start of its program.
task automatic fe_start();
  rst_n = 1'b0;
  for (int h = 0; h < NumHarts; h++) begin
    hart_rst[h]      = 1'b1;
    hart_fetch_en[h] = 1'b0;
    hart_sleep[h]    = 1'b0;
    hart_boot_pc[h]  = prog[h].random_start();
    exp_pc[h]        = hart_boot_pc[h];
    rst_left[h]      = 0;
    en_left[h]       = 0;
    sleep_left[h]    = 0;
    idle_cycles[h]   = 0;
    n_pop[h]         = 0;
  end
  repeat (3) @(negedge clk);
  rst_n = 1'b1;
  repeat (2) @(negedge clk);
  hart_rst = '0;
  @(negedge clk);
  hart_fetch_en = '1;
  pipe_run = 1'b1;
endtask

task automatic run_pops(int unsigned n);
  int unsigned target = total_pops() + n;
  while (total_pops() < target) @(posedge clk);
endtask

function automatic void print_stats();
  idscp_dv_report::info("tb_frontend", $sformatf(
                        {
                          "%0d instructions popped (%0d on wrong paths), %0d control transfers ",
                          "resolved, ",
                          "%0d mispredicts, %0d traps, %0d fetch errors, %0d hart resets, %0d ",
                          "same-hart ",
                          "two-port redirects; %0d fetches, %0d hit = 0, %0d stale wakes"
                        },
                        total_pops(),
                        n_wrong_path,
                        n_ctrl,
                        n_mispred,
                        n_trap,
                        n_ferr,
                        n_hart_rst,
                        n_both_ports,
                        n_fetch,
                        n_fetch_miss,
                        n_stale
                        ));
endfunction
