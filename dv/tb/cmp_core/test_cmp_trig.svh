// +test=cmp_trig (included in tb_cmp_core), program cmp_dbg: hart 0's triggers, each kind
// (execute on the loop's increment, load and store on the loop's scratch words, addresses
// learnt from its checked commit stream) with each action, on a different trigger index each
// time. Expected from the debug module page ("Triggers") and the compute pipeline page:
// * enter debug: the hart halts before the matching instruction: the reference model's next
//   instruction matches the trigger, the abstract pc equals the model's pc, a store's memory
//   word is unchanged, and trig_hit pulses once with the trigger's bit; resuming with the
//   trigger still set retires the matching instruction (it is the one the resume starts with)
//   and halts at its next instance;
// * breakpoint exception: the matching instruction traps with mcause 3 and mtval its pc
//   (execute) or the access address (load, store); the program's handler skips it. Each trap
//   comes with one trig_hit pulse.
// The prediction of a match (trig_predict) is written from the specification over the model's
// state; a record the prediction claims is checked here instead of by the scoreboard.

localparam logic [31:0] InsnAddiS2 = 32'h0019_0913;  // addi s2, s2, 1 of cmp_dbg

bit trig_active;
bit trig_first[NumHarts];  // the next record starts a resume
int unsigned bp_traps;
logic [31:0] learn_exec_pc;
logic [31:0] learn_load_addr;
logic [31:0] learn_store_addr;
bit [2:0] learnt;

// Learns the loop's addresses from hart 0's records (called with every record).
function automatic void trig_learn(int unsigned h, idscp_trace_t rec);
  if ((h != 0) || rec.trap) return;
  if (rec.insn == InsnAddiS2) begin
    learn_exec_pc = rec.pc;
    learnt[0]     = 1'b1;
  end
  if (rec.mem_valid && !rec.mem_we && (rec.insn[6:0] == 7'h03) && (rec.insn[14:12] == 3'd2)) begin
    learn_load_addr = rec.mem_addr;
    learnt[1]       = 1'b1;
  end
  if (rec.mem_valid && rec.mem_we && (rec.insn[6:0] == 7'h23) && (rec.mem_addr != Tohost) &&
        (rec.mem_addr != Tohost + 4)) begin
    learn_store_addr = rec.mem_addr;
    learnt[2]        = 1'b1;
  end
endfunction

// Would the model's next instruction on hart h match the trigger configuration? Execute:
// its pc equals the address. Load, store: the address lies within the bytes of a naturally
// aligned access (AMOs and SC count as both, LR as a load). An enter-debug match wins.
function automatic void trig_predict(int unsigned h, output bit fire, output bit dbg_act,
                                     output logic [31:0] tval, output logic [NumTrig-1:0] hits);
  idscp_model_hart        m;
  idscp_dbg_trig_t        cfg;
  logic            [31:0] insn;
  logic            [31:0] addr;
  logic            [31:0] imm;
  int unsigned            size;
  bit                     is_load;
  bit                     is_store;
  m        = cpx.cmp[h];
  cfg      = trig_drv[h];
  insn     = m.mem.read(m.pc, 4);
  hits     = '0;
  tval     = m.pc;
  is_load  = 1'b0;
  is_store = 1'b0;
  addr     = '0;
  size     = 4;
  for (int t = 0; t < NumTrig; t++) if (cfg.exec_en[t] && (cfg.addr[t] == m.pc)) hits[t] = 1'b1;
  if ((hits == '0) && (insn[1:0] == 2'b11)) begin
    if (insn[6:0] == 7'h03) begin
      imm     = {{20{insn[31]}}, insn[31:20]};
      addr    = m.x[insn[19:15]] + imm;
      size    = 1 << insn[13:12];
      is_load = 1'b1;
    end else if (insn[6:0] == 7'h23) begin
      imm      = {{20{insn[31]}}, insn[31:25], insn[11:7]};
      addr     = m.x[insn[19:15]] + imm;
      size     = 1 << insn[13:12];
      is_store = 1'b1;
    end else if (insn[6:0] == 7'h2f) begin
      addr     = m.x[insn[19:15]];
      is_load  = 1'b1;
      is_store = (insn[31:27] != 5'b00010);
    end
    if ((is_load || is_store) && ((addr & (size - 1)) == 0)) begin
      for (int t = 0; t < NumTrig; t++) begin
        if (((cfg.load_en[t] && is_load) || (cfg.store_en[t] && is_store)) &&
              (cfg.addr[t] >= addr) && (cfg.addr[t] < addr + size)) begin
          hits[t] = 1'b1;
        end
      end
      tval = addr;
    end
  end
  dbg_act = (hits & ~cfg.action_exc) != '0;
  if (dbg_act) hits = hits & ~cfg.action_exc;
  fire = (hits != '0);
endfunction

// Called for every record of a running hart before the scoreboard; returns 1 when the record
// was the predicted breakpoint trap and has been checked here.
function automatic bit trig_check(int unsigned h, idscp_trace_t dut);
  bit                         first;
  bit                         fire;
  bit                         dbg_act;
  logic         [       31:0] tval;
  logic         [NumTrig-1:0] hits;
  idscp_trace_t               exp;
  string                      why;
  first         = trig_first[h];
  trig_first[h] = 1'b0;
  if (!trig_active || first) return 1'b0;
  trig_predict(h, fire, dbg_act, tval, hits);
  if (!fire) return 1'b0;
  if (dbg_act) begin
    sb.error(
        $sformatf(
        "cycle %0d hart %0d pc %08h: retired although its trigger enters debug", cycle, h, dut.pc));
    return 1'b0;
  end
  exp       = '0;
  exp.valid = 1'b1;
  exp.pc    = cpx.cmp[h].pc;
  exp.insn  = cpx.cmp[h].mem.read(cpx.cmp[h].pc, 4);
  cpx.cmp[h].take_trap(exp, 32'd3, tval);
  bp_traps++;
  if (!idscp_model_retire::compare(dut, exp, why)) begin
    sb.error($sformatf(
             "cycle %0d hart %0d pc %08h: breakpoint trigger (dut/model):%s", cycle, h, dut.pc, why
             ));
  end
  return 1'b1;
endfunction

task automatic trig_expect_hits(int unsigned h, int unsigned pulses, logic [NumTrig-1:0] bits,
                                string what);
  repeat (2) @(negedge clk);
  if ((trig_hit_pulses[h] != pulses) || (trig_hit_seen[h] != bits)) begin
    sb.error($sformatf(
             "%s: %0d trig_hit pulses with bits %b, expected %0d with %b",
             what,
             trig_hit_pulses[h],
             trig_hit_seen[h],
             pulses,
             bits
             ));
  end
endtask

task automatic test_trig();
  int unsigned               t;
  int unsigned               n;
  int unsigned               base;
  bit                        fire;
  bit                        dbg_act;
  logic        [       31:0] tval;
  logic        [       31:0] addr;
  logic        [NumTrig-1:0] hits;
  string                     what;
  wait ((retired_cnt[0] >= 300) && (learnt == 3'b111));
  dbg_halt(0, 50);
  for (int kind = 0; kind < 3; kind++) begin
    for (int act = 0; act < 2; act++) begin
      t = (2 * kind + act) % NumTrig;
      addr = (kind == 0) ? learn_exec_pc : (kind == 1) ? learn_load_addr : learn_store_addr;
      what = $sformatf(
          "trigger %0d %s at %08h, %s",
          t,
          (kind == 0) ? "execute" : (kind == 1) ? "load" : "store",
          addr,
          (act != 0) ? "breakpoint" : "enter debug"
      );
      $display("tb_cmp_core: cycle %0d: %s", cycle, what);
      trig_drv[0]               = '0;
      trig_drv[0].addr[t]       = addr;
      trig_drv[0].exec_en[t]    = (kind == 0);
      trig_drv[0].load_en[t]    = (kind == 1);
      trig_drv[0].store_en[t]   = (kind == 2);
      trig_drv[0].action_exc[t] = act[0];
      trig_active               = 1'b1;
      trig_hit_pulses[0]        = 0;
      trig_hit_seen[0]          = '0;
      if (act == 0) begin
        for (int rep = 0; rep < 2; rep++) begin
          n             = retired_cnt[0];
          trig_first[0] = 1'b1;
          dbg_resume(0, 1'b0);
          dbg_wait_halted(0, 300);
          trig_first[0] = 1'b0;
          trig_predict(0, fire, dbg_act, tval, hits);
          if (!fire || !dbg_act) begin
            sb.error($sformatf(
                     "%s: halted at %08h, where the model's instruction does not match",
                     what,
                     cpx.cmp[0].pc
                     ));
          end
          if ((rep == 1) && (retired_cnt[0] == n)) begin
            sb.error($sformatf("%s: no progress after resuming at the trigger", what));
          end
          dbg_expect(0, 6'd32, cpx.cmp[0].pc, "pc at a trigger halt");
          dbg_expect(0, 6'd33, dcsr_value(3'd2), "dcsr at a trigger halt");
          dbg_reg_idle(0);
          if (mem.read(learn_store_addr, 4) != cpx.mem.read(learn_store_addr, 4)) begin
            sb.error($sformatf("%s: the store before the halt was performed", what));
          end
          trig_expect_hits(0, rep + 1, 4'(1 << t), what);
        end
      end else begin
        base          = bp_traps;
        trig_first[0] = 1'b1;
        dbg_resume(0, 1'b0);
        n = 0;
        while ((bp_traps < base + 3) && (n < 400)) begin
          @(negedge clk);
          n++;
        end
        dbg_halt(0, 50);
        if (bp_traps < base + 3) sb.error($sformatf("%s: %0d traps", what, bp_traps - base));
        trig_expect_hits(0, bp_traps - base, 4'(1 << t), what);
      end
      trig_drv[0] = '0;
      trig_active = 1'b0;
    end
  end
  dbg_resume(0, 1'b0);
  dbg_checks_done = 1'b1;
endtask
