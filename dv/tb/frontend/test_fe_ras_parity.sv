// fe_ras_parity: return-stack parity, from the front end page ("Error events", "Return-address
// stacks"), with the deterministic set-up of fe_accuracy: hart 0 alone on the nested-call
// kernel (tb_fe_prog gen_nested, no conditional branch, so a trained pass has no mispredict),
// trained for +train=<n> passes. The return-stack model of tb_fe_pipe.sv (the page's push and
// pop rules on the true path) names the entry each return pops; tb_fe_parity_mon.sv checks the
// fields of every return-stack event and that none comes unless a part expects one.
//  1. injection input (INJ_CTRL[13], BIT_A 96 + b, b random): it completes once; the return
//     that pops the injected entry reports it (hart 0, syndrome 0x03, the entry the model
//     gives that return) and is not predicted from it, so it is the one mispredict of the
//     window; every other return is predicted (the pop removed the bad entry);
//  2. resolved stack by hierarchy: hart 0 is held once f2's call has resolved (two entries
//     deep); bit b of the older entry (f1's return address) is inverted and an execute
//     redirect of hart 0 to f2 restores from the resolved stack: one event (0x04, that entry);
//     the cut keeps the top, so f2's return is predicted and f1's finds the stack empty (its
//     one mispredict); a second execute redirect before any call reports nothing (the resolved
//     stack was cut);
//  3. committed stack by hierarchy: the same with the top entry (f2's return address) of the
//     committed stack and writeback redirects: one event (0x05); the cut empties the stack, so
//     both returns are mispredicted; the second writeback redirect reports nothing;
//  4. two harts (after a reset, harts 0 and 1 on their own kernels): hart 0's older resolved
//     entry and hart 1's top committed entry, an execute redirect of hart 0 and a writeback
//     redirect of hart 1 in the same cycle: hart 0's event, then hart 1's one cycle later
//     (the shared event output), and the returns of each hart as in parts 2 and 3.
// A return that does not use a bad or dropped entry must not be predicted taken (the BTB
// holds no return).
// Every popped instruction is checked against the program throughout (tb_fe_pipe.sv), so each
// return still continues at its true return address.

localparam int unsigned PRasEntryW = 32;  // return address (pc bits 31:1) and parity bit

// Holds hart h out of the pipeline model's pops and resolutions once its instruction at pc has
// resolved, and lets its updates reach the committed stack.
task automatic ras_hold_after(int h, bit [31:0] pc);
  watch_pc[h]    = pc;
  watch_done[h]  = 1'b0;
  watch_armed[h] = 1'b1;
  for (int w = 0; w < 400 && !watch_done[h]; w++) @(posedge clk);
  void'(tb_check(
      watch_done[h], $sformatf("hart %0d: the instruction at %08h was not resolved", h, pc)
  ));
  pipe_hart_mask[h] = 1'b0;
  repeat (8) @(negedge clk);
endtask

// Directed redirects (port 0 execute, 1 writeback) of the harts in mask, in one cycle, then a
// few cycles.
task automatic ras_redirect(bit [3:0] mask, bit port[4], bit [31:0] pc[4]);
  for (int h = 0; h < NumHarts; h++) begin
    if (mask[h]) begin
      dredir_port[h] = port[h];
      dredir_pc[h]   = pc[h];
    end
  end
  dredir_now = mask;
  for (int w = 0; w < 50 && dredir_now != '0; w++) @(posedge clk);
  void'(tb_check(dredir_now == '0, "a directed redirect was not sent"));
  repeat (12) @(negedge clk);
endtask

// One directed redirect of hart 0.
task automatic ras_redirect0(bit port, bit [31:0] pc);
  bit        ports[4];
  bit [31:0] pcs  [4];
  ports[0] = port;
  pcs[0]   = pc;
  ras_redirect(4'h1, ports, pcs);
endtask

// An upset of bit b of entry idx of hart h's resolved (cmt = 0) or committed (cmt = 1) stack
// (harts 0 and 1): forced for one cycle, so that the entry keeps it.
task automatic fe_flip_ras(int h, bit cmt, int unsigned idx, int unsigned b);
  logic [Cfg.RasEntries*PRasEntryW-1:0] v;
  @(negedge clk);
  case ({
    h[0], cmt
  })
    2'b00:   v = u_dut.gen_hart[0].u_ras.res_stk_q;
    2'b01:   v = u_dut.gen_hart[0].u_ras.cmt_stk_q;
    2'b10:   v = u_dut.gen_hart[1].u_ras.res_stk_q;
    default: v = u_dut.gen_hart[1].u_ras.cmt_stk_q;
  endcase
  v[idx*PRasEntryW+b] = !v[idx*PRasEntryW+b];
  case ({
    h[0], cmt
  })
    2'b00:   force u_dut.gen_hart[0].u_ras.res_stk_q = v;
    2'b01:   force u_dut.gen_hart[0].u_ras.cmt_stk_q = v;
    2'b10:   force u_dut.gen_hart[1].u_ras.res_stk_q = v;
    default: force u_dut.gen_hart[1].u_ras.cmt_stk_q = v;
  endcase
  @(negedge clk);
  case ({
    h[0], cmt
  })
    2'b00:   release u_dut.gen_hart[0].u_ras.res_stk_q;
    2'b01:   release u_dut.gen_hart[0].u_ras.cmt_stk_q;
    2'b10:   release u_dut.gen_hart[1].u_ras.res_stk_q;
    default: release u_dut.gen_hart[1].u_ras.cmt_stk_q;
  endcase
  @(negedge clk);
endtask

// The returns of hart h logged from index from on that were mispredicted, as "pc/entry"
// items, and their count; taken counts those of them that were predicted taken.
function automatic int unsigned ras_mispredicts(int h, int unsigned from, output string items,
                                                output int unsigned taken);
  int unsigned k = 0;
  items = "";
  taken = 0;
  for (int unsigned i = from; i < ret_log[h].size(); i++) begin
    if (ret_log[h][i].mispred) begin
      k++;
      if (ret_log[h][i].pred_taken) taken++;
      items = {items, $sformatf(" %08h/%0d", ret_log[h][i].pc, ret_log[h][i].idx)};
    end
  end
  return k;
endfunction

// Log position of hart h's first mispredicted return from index from on, or -1.
function automatic int ras_first_mispredict(int h, int unsigned from);
  for (int unsigned i = from; i < ret_log[h].size(); i++) begin
    if (ret_log[h][i].mispred) return int'(i);
  end
  return -1;
endfunction

// Checks event number i of the log: the hart, the syndrome and the entry.
function automatic void ras_check_event(int unsigned i, int h, bit [7:0] syn, int entry,
                                        string part);
  bit ok = (par_ras_events.size() > i);
  if (ok) begin
    ok = par_ras_events[i].hart == h && par_ras_events[i].syndrome == syn &&
        int'(par_ras_events[i].entry) == entry;
  end
  void'(tb_check(
      ok,
      $sformatf(
          "%s: return-stack event %0d of %0d, expected hart %0d, syndrome %02h, entry %0d%s",
          part,
          i,
          par_ras_events.size(),
          h,
          syn,
          entry,
          (par_ras_events.size() > i) ? $sformatf(
              " (got hart %0d syndrome %02h entry %0d)",
              par_ras_events[i].hart,
              par_ras_events[i].syndrome,
              par_ras_events[i].entry
          ) : "")
  ));
endfunction

// Waits until hart h has passed the end of its kernel n times.
task automatic ras_train(int h, int unsigned n);
  while ((visits[h].exists(
      prog[h].back_pc
  ) ? visits[h][prog[h].back_pc] : 0) < n) begin
    @(posedge clk);
  end
endtask

task automatic test_fe_ras_parity();
  int unsigned        n;
  int unsigned        train;
  int unsigned        b;
  int unsigned        b1;
  int unsigned        ev0;
  int unsigned        log0;
  int unsigned        log1;
  int unsigned        mis0;
  int unsigned        k;
  int unsigned        k1;
  int unsigned        taken;
  int unsigned        taken1;
  int unsigned        idx;
  int unsigned        top;
  int unsigned        ni;
  int                 pos;
  int                 pos1;
  string              items;
  string              items1;
  bit                 ports  [4];
  bit          [31:0] pcs    [4];
  if (!$value$plusargs("pops=%d", n)) n = 3000;
  if (!$value$plusargs("train=%d", train)) train = 30;
  bound_setup();
  for (int h = 0; h < NumHarts; h++) begin
    prog[h] = new();
    prog[h].gen_nested(32'h8000_0000 + 32'(h * 32'h1_0000), 6);
  end
  bound_start(4'h1);
  ras_train(0, train);
  // The trained kernel: no mispredict at all.
  mis0 = n_mispred;
  log0 = ret_log[0].size();
  run_pops(n / 4);
  k = ras_mispredicts(0, log0, items, taken);
  void'(tb_check(
      n_mispred == mis0 && k == 0 && ret_log[0].size() > log0,
      $sformatf(
          "trained kernel: %0d mispredicts (%0d returns:%s)", n_mispred - mis0, k, items)
  ));

  // 1. Injection into the next speculative push.
  b             = $urandom_range(PRasEntryW - 1);
  ev0           = par_ras_events.size();
  log0          = ret_log[0].size();
  mis0          = n_mispred;
  ni            = par_n_ras_inj;
  par_ras_allow = 1;
  @(negedge clk);
  fe_inj = '{arm: 1'b1, double_err: 1'b0, bit_a: 7'(96 + b), bit_b: 7'd0};
  for (int w = 0; w < 400 && par_n_ras_inj == ni; w++) @(posedge clk);
  void'(tb_check(
      par_n_ras_inj == ni + 1, $sformatf("return-stack injection of bit %0d not taken", b)
  ));
  @(negedge clk);
  fe_inj = ErrInjNone;
  run_pops(n);
  par_ras_allow = 0;
  k = ras_mispredicts(0, log0, items, taken);
  pos = ras_first_mispredict(0, log0);
  ras_check_event(ev0, 0, FeErrSynRasSpec, (pos >= 0) ? ret_log[0][pos].idx : -1, "injection");
  void'(tb_check(
      par_ras_events.size() == ev0 + 1 && k == 1 && taken == 0 && n_mispred == mis0 + 1,
      $sformatf(
          {
            "injection of bit %0d: %0d events, %0d mispredicts, %0d of returns (%s), ",
            "%0d predicted taken; expected one return, not predicted taken"
          },
          b,
          par_ras_events.size() - ev0,
          n_mispred - mis0,
          k,
          items,
          taken)
  ));
  idscp_dv_report::info("fe_ras_parity", $sformatf(
                        "injection of entry bit %0d: %0d event, return not predicted:%s",
                        b,
                        par_ras_events.size() - ev0,
                        items
                        ));

  // 2. Resolved stack: the older of two entries, then an execute redirect to f2.
  ras_hold_after(0, prog[0].call2_pc);
  top = ras_res_ptr_m[0];
  void'(tb_check(
      ras_res_cnt_m[0] == 2, $sformatf("model stack depth %0d in f2", ras_res_cnt_m[0])
  ));
  idx  = (top + Cfg.RasEntries - 1) % Cfg.RasEntries;
  b    = $urandom_range(PRasEntryW - 1);
  ev0  = par_ras_events.size();
  log0 = ret_log[0].size();
  mis0 = n_mispred;
  fe_flip_ras(0, 1'b0, idx, b);
  par_ras_allow = 1;
  ras_redirect0(1'b0, prog[0].f2_pc);
  ras_check_event(ev0, 0, FeErrSynRasRes, idx, "resolved stack");
  par_ras_allow    = 0;
  ras_res_cnt_m[0] = 1;  // the cut keeps the top (the committed stack is not checked)
  ras_redirect0(1'b0, prog[0].f2_pc);
  void'(tb_check(
      par_ras_events.size() == ev0 + 1, "resolved stack: the second restore reported again"
  ));
  pipe_hart_mask[0] = 1'b1;
  run_pops(n);
  k   = ras_mispredicts(0, log0, items, taken);
  pos = ras_first_mispredict(0, log0);
  void'(tb_check(
      k == 1 && taken == 0 && ret_log[0][pos].pc == prog[0].ret1_pc && n_mispred == mis0 + 1,
      $sformatf(
          "resolved stack, bit %0d of entry %0d: %0d mispredicts, returns:%s; expected %s",
          b,
          idx,
          n_mispred - mis0,
          items,
          $sformatf(
              "f1's return %08h only, not predicted taken", prog[0].ret1_pc
          ))
  ));
  idscp_dv_report::info(
      "fe_ras_parity", $sformatf(
      "resolved stack entry %0d bit %0d: reported once, mispredicted:%s", idx, b, items));

  // 3. Committed stack: the top entry, then a writeback redirect to f2.
  ras_hold_after(0, prog[0].call2_pc);
  top = ras_cmt_ptr_m[0];
  void'(tb_check(
      ras_cmt_cnt_m[0] == 2, $sformatf("model stack depth %0d in f2", ras_cmt_cnt_m[0])
  ));
  b    = $urandom_range(PRasEntryW - 1);
  ev0  = par_ras_events.size();
  log0 = ret_log[0].size();
  mis0 = n_mispred;
  fe_flip_ras(0, 1'b1, top, b);
  par_ras_allow = 1;
  ras_redirect0(1'b1, prog[0].f2_pc);
  ras_check_event(ev0, 0, FeErrSynRasCmt, top, "committed stack");
  par_ras_allow    = 0;
  ras_cmt_cnt_m[0] = 0;  // the cut empties the stack and its copies
  ras_res_cnt_m[0] = 0;
  ras_redirect0(1'b1, prog[0].f2_pc);
  void'(tb_check(
      par_ras_events.size() == ev0 + 1, "committed stack: the second restore reported again"
  ));
  pipe_hart_mask[0] = 1'b1;
  run_pops(n);
  k   = ras_mispredicts(0, log0, items, taken);
  pos = ras_first_mispredict(0, log0);
  void'(tb_check(
      k == 2 && taken == 0 && ret_log[0][pos].pc == prog[0].ret2_pc && n_mispred == mis0 + 2,
      $sformatf(
          "committed stack, bit %0d of entry %0d: %0d mispredicts, returns:%s; expected %s",
          b,
          top,
          n_mispred - mis0,
          items,
          "f2's return, then f1's, not predicted taken")
  ));
  idscp_dv_report::info(
      "fe_ras_parity", $sformatf(
      "committed stack entry %0d bit %0d: reported once, mispredicted:%s", top, b, items));

  // 4. Two harts' checks in one cycle: harts 0 and 1 held in f2, hart 0's older resolved
  // entry and hart 1's top committed entry upset, then an execute redirect of hart 0 and a
  // writeback redirect of hart 1 in the same cycle. Both events are new in the same cycle:
  // hart 0's leaves first, hart 1's waits and leaves in the next cycle.
  bound_start(4'h3);
  ras_train(0, train);
  ras_train(1, train);
  ras_hold_after(0, prog[0].call2_pc);
  ras_hold_after(1, prog[1].call2_pc);
  void'(tb_check(
      ras_res_cnt_m[0] == 2 && ras_cmt_cnt_m[1] == 2,
      $sformatf(
          "model stack depths %0d and %0d in f2", ras_res_cnt_m[0], ras_cmt_cnt_m[1])
  ));
  idx  = (ras_res_ptr_m[0] + Cfg.RasEntries - 1) % Cfg.RasEntries;
  top  = ras_cmt_ptr_m[1];
  b    = $urandom_range(PRasEntryW - 1);
  b1   = $urandom_range(PRasEntryW - 1);
  ev0  = par_ras_events.size();
  log0 = ret_log[0].size();
  log1 = ret_log[1].size();
  fe_flip_ras(0, 1'b0, idx, b);
  fe_flip_ras(1, 1'b1, top, b1);
  par_ras_allow = 2;
  ports[0]      = 1'b0;
  pcs[0]        = prog[0].f2_pc;
  ports[1]      = 1'b1;
  pcs[1]        = prog[1].f2_pc;
  ras_redirect(4'h3, ports, pcs);
  ras_check_event(ev0, 0, FeErrSynRasRes, idx, "two harts, hart 0");
  ras_check_event(ev0 + 1, 1, FeErrSynRasCmt, top, "two harts, hart 1");
  void'(tb_check(
      par_ras_events.size() == ev0 + 2 && par_ras_events[ev0+1].cyc == par_ras_events[ev0].cyc + 1,
      $sformatf(
          "two harts: %0d events, hart 1's %0d cycles after hart 0's, expected 2 and 1",
          par_ras_events.size() - ev0,
          (par_ras_events.size() == ev0 + 2) ?
                     int'(par_ras_events[ev0+1].cyc - par_ras_events[ev0].cyc) : -1)
  ));
  par_ras_allow    = 0;
  ras_res_cnt_m[0] = 1;
  ras_cmt_cnt_m[1] = 0;
  ras_res_cnt_m[1] = 0;
  pipe_hart_mask   = 4'h3;
  run_pops(n);
  k    = ras_mispredicts(0, log0, items, taken);
  pos  = ras_first_mispredict(0, log0);
  k1   = ras_mispredicts(1, log1, items1, taken1);
  pos1 = ras_first_mispredict(1, log1);
  void'(tb_check(
      k == 1 && taken == 0 && ret_log[0][pos].pc == prog[0].ret1_pc && k1 == 2 &&
                     taken1 == 0 && ret_log[1][pos1].pc == prog[1].ret2_pc,
      $sformatf(
          {
            "two harts: mispredicted returns of hart 0:%s, of hart 1:%s; expected f1's ",
            "of hart 0, f2's and f1's of hart 1, none predicted taken"
          },
          items,
          items1)
  ));
  idscp_dv_report::info(
      "fe_ras_parity", $sformatf(
      "two harts: hart 0 then hart 1 one cycle later; mispredicted:%s and%s", items, items1));
endtask
