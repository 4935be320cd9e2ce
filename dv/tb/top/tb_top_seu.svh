// Top-level testbench, included in module tb_top: single-event-upset injection for the SEU
// campaign (dv/scripts/seu_campaign.py, time-frame method) and its make-test sample.
// Flop upsets: +seu_target=<index> +seu_bit=<bit> +seu_cycle=<cycle>: at that testbench cycle
// the target register of tb_top_seu_targets.svh (generated; index as in seu_targets.tsv) is
// captured, bit <bit> inverted and forced, and released at the next falling edge, so the flop
// holds the upset for one whole cycle and reloads on the next rising edge as usual.
// Array upsets: +seu_array=<instance> +seu_array_bit=<n> +seu_array_cycle=<cycle>: at the first
// falling edge from that cycle on, stored bit n (modulo the instance's stored bits: word n /
// width, bit n % width) of the instance is inverted in its storage, whether the word is read
// or not. Instances (kind * SeuInstMax + way, bank or hart; listed at time 0 as "SEU array"
// lines): the ITCM, both DTCM banks, every way's tag and data arrays of both caches, every
// hart's register file (x1 to x31, each {parity, data} and its two valid-bit copies), the BTB,
// the pattern table and every hart's speculative return stack. The upset must then be logged:
// an error event of the array's source that names the upset (TCM word address, cache set,
// word and way, register-file hart and register, predictor entry) reaches the error management
// unit before the end, unless the design rewrote the bit first (masked), the word is dead at
// the end (below), or, in an array without a scrubber, the word was never read from the upset
// to the end (unread).
// A flop upset in a control-core copy must give a control-core voter event, one in a context
// queue copy a queue voter event, one in a supervisory-path copy (crossbar, system control,
// hart run controller, TCM, fetch-enable synchronizer) exactly one supervisory voter event.
// +seu_tcm_cycle=<cycle>: at that cycle one stored bit (bit 0 of the codeword) of the ITCM word
// holding the control core's last retired instruction is inverted, which the control core's
// next fetch of that word reads; a new error record must follow.
// +seu_outcome_only: a control-core exit code other than 0 does not fail the test; the
// outcome of the upset is printed instead (a hang still fails through the watchdog). For a
// compute-core upset the run is classified as the campaign classifies it ("SEU class" line):
// masked (results right, no hart restart), recovered (results right after a watchdog
// restart) or failed (a wrong result). A compute hart that traps or ends is a hart failure
// (tb_top.sv): the run goes on and the watchdog times the hart out.
// +seu_cmp_upset: set by the test runner for a sample line that runs past design assertion
// messages, as the campaign's compute-core runs do; any other upset with it fails the test.
// Campaign: +seu_plan=<file> +seu_out=<folder> +seu_jobs=<n> +seu_run_timeout=<s>: the
// process runs the golden program and, at the cycle of each plan line "<run> flop <target>
// <bit> <cycle>" or "<run> array <array> <bit> <cycle>" (sorted by cycle), copies itself
// (seu_fork.cpp); the copy makes that one upset in <folder>/<run> and runs to the end, with
// at most <n> copies at a time. Every run prints one "SEU RESULT" line.
// Probes (read-only): the error management unit's event inputs and bank valid bits, the
// arrays' read and write ports, the control core's stores to the testbench report word
// SeuReportAddr (the firmware's count of hart restarts), the cache and register-file
// scrubbers' position steps, the caches' tag valid bits, and the register files' write ports,
// hart resets and valid bits.
// Scrubbers: a run whose array upset is neither logged nor rewritten when the program ends runs
// on (seu_drain) until each cache's scrubber has checked every position once more (4 * sets
// steps), every hart's register-file scrubber has swept once more (16 steps and the registers
// behind the read) and, for a TCM upset, the TCM scrubber has read the word, so that an upset
// of a word no access reads again is found before the logging rule is classified; more than
// SeuDrainMaxCycles fails the run. A data-word upset still unlogged then, in a cache line whose
// tag is invalid at the end or in a register whose valid copies are both clear, is reported as
// dead: such data is used only after a refill or write rewrites it, and carries no check.

`include "tb_top_seu_targets.svh"

import "DPI-C" function int seu_fork_run(
  input string run_dir,
  input int    max_children,
  input int    timeout_s
);
import "DPI-C" function void seu_wait_runs();
import "DPI-C" function real seu_run_seconds();

localparam logic [31:0] SeuReportAddr = 32'h4000_0050;

// Array upsets: see "Array upsets" below for the instance numbers.
int                 seu_target = -1;
int unsigned        seu_bit = 0;
longint             seu_cycle = -1;
int                 seu_array = -1;
int unsigned        seu_array_bit = 0;
longint             seu_array_cycle = -1;
longint             seu_tcm_cycle = -1;
bit                 seu_outcome_only = 1'b0;
bit                 seu_cmp_upset = 1'b0;
bit                 seu_done = 1'b0;
bit                 seu_held = 1'b0;
bit                 seu_tcm_done = 1'b0;
logic        [31:0] seu_tcm_banks = '0;
logic        [31:0] seu_ctrl_pc = '0;
string              seu_run = "";
int                 seu_restarts = -1;
// Array upset state: flipped (word, bit), logged, masked by a write, dead or never read, the
// last read of the word.
bit                 seu_arr_done = 1'b0;
int                 seu_arr_word = -1;
int unsigned        seu_arr_bitpos = 0;
bit                 seu_logged = 1'b0;
bit                 seu_masked = 1'b0;
bit                 seu_dead = 1'b0;
bit                 seu_unread = 1'b0;
longint             seu_read_cycle = -1;
longint             seu_flip_cycle = -1;
longint             seu_log_cycle = -1;

// Campaign plan (golden process only).
typedef struct {
  string  run;
  bit     is_array;
  int     index;
  int     bit_sel;
  longint cycle;
} seu_plan_t;
seu_plan_t   seu_plan               [$];
string       seu_out = "";
int          seu_jobs = 1;
int          seu_run_timeout = 3600;
int unsigned seu_forked = 0;

initial begin
  string plan_file;
  void'($value$plusargs("seu_target=%d", seu_target));
  void'($value$plusargs("seu_bit=%d", seu_bit));
  void'($value$plusargs("seu_cycle=%d", seu_cycle));
  void'($value$plusargs("seu_array=%d", seu_array));
  void'($value$plusargs("seu_array_bit=%d", seu_array_bit));
  void'($value$plusargs("seu_array_cycle=%d", seu_array_cycle));
  void'($value$plusargs("seu_tcm_cycle=%d", seu_tcm_cycle));
  void'($value$plusargs("seu_out=%s", seu_out));
  void'($value$plusargs("seu_jobs=%d", seu_jobs));
  void'($value$plusargs("seu_run_timeout=%d", seu_run_timeout));
  seu_outcome_only = $test$plusargs("seu_outcome_only") != 0;
  seu_cmp_upset = $test$plusargs("seu_cmp_upset") != 0;
  if ($value$plusargs("seu_plan=%s", plan_file)) seu_read_plan(plan_file);
end

// Reads the plan: one run a line, sorted by cycle. An unreadable plan or line fails the test.
function automatic void seu_read_plan(string file);
  int        fd;
  int        n;
  string     kind;
  seu_plan_t p;
  longint    last = -1;
  fd = $fopen(file, "r");
  if (fd == 0) begin
    idscp_dv_report::error("top", $sformatf("SEU plan %s cannot be read", file));
    return;
  end
  while (!$feof(
      fd
  )) begin
    n = $fscanf(fd, "%s %s %d %d %d\n", p.run, kind, p.index, p.bit_sel, p.cycle);
    if (n <= 0) break;
    if (n != 5 || !(kind inside {"flop", "array"}) || p.cycle < last) begin
      idscp_dv_report::error("top", $sformatf("SEU plan %s: bad line after run %s", file, p.run));
      break;
    end
    p.is_array = kind == "array";
    last       = p.cycle;
    seu_plan.push_back(p);
  end
  $fclose(fd);
  if (seu_out == "") idscp_dv_report::error("top", "SEU plan without +seu_out");
  idscp_dv_report::info("top", $sformatf("SEU plan %s: %0d runs", file, seu_plan.size()));
endfunction

always @(posedge clk_core) begin
  if (running && !ended && ctrl_tr.valid && !ctrl_tr.trap) seu_ctrl_pc = ctrl_tr.pc;
  if (running && is_store(ctrl_tr) && ctrl_tr.mem_addr == SeuReportAddr) begin
    seu_restarts = int'(ctrl_tr.mem_wdata);
  end
end

// ---------------------------------------------------------------------------------------------
// Flop upsets
// ---------------------------------------------------------------------------------------------

// One upset of a flop: the value is captured after the rising edge has updated the register,
// forced with one bit inverted, and released at the falling edge; the register keeps the
// forced value until its next rising edge, which is checked just before that edge.
task automatic seu_inject();
  logic [SeuMaxWidth-1:0] orig_value;
  logic [SeuMaxWidth-1:0] upset;
  #100ps;
  orig_value = seu_read_target(int'(seu_target));
  seu_flip_cycle = longint'(cycle);
  seu_force_target(int'(seu_target), seu_bit);
  upset = orig_value ^ (SeuMaxWidth'(1) << seu_bit);
  idscp_dv_report::info("top", $sformatf(
                        "SEU inject target %0d bit %0d at cycle %0d: %0h -> %0h",
                        seu_target,
                        seu_bit,
                        cycle,
                        orig_value,
                        upset
                        ));
  @(negedge clk_core);
  seu_release_target(int'(seu_target));
  #1100ps;
  seu_held = seu_read_target(int'(seu_target)) == upset;
endtask

// The ITCM word of the last retired control-core instruction (64-bit words from ItcmBase).
task automatic seu_inject_tcm();
  int unsigned word;
  word = int'((seu_ctrl_pc - ItcmBase) >> 3) & ($size(u_dut.u_tcm.u_itcm.u_ram.mem_q) - 1);
  #100ps;
  seu_tcm_banks = 32'(u_dut.u_emu.u_alloc.bank_valid_q);
  u_dut.u_tcm.u_itcm.u_ram.mem_q[word][0] = ~u_dut.u_tcm.u_itcm.u_ram.mem_q[word][0];
  idscp_dv_report::info("top", $sformatf(
                        "SEU inject ITCM word %0d (pc %08h) bit 0 at cycle %0d, banks valid %0h",
                        word,
                        seu_ctrl_pc,
                        cycle,
                        seu_tcm_banks
                        ));
endtask

// Makes the copy of one plan line: in the copy, the line's upset is armed for this cycle.
// Returns 1 in the copy.
function automatic bit seu_fork_line(seu_plan_t p);
  int r;
  r = seu_fork_run({seu_out, "/", p.run}, seu_jobs, seu_run_timeout);
  if (r < 0) begin
    idscp_dv_report::error("top", $sformatf("SEU run %s: the process copy failed", p.run));
    return 1'b0;
  end
  if (r == 0) begin
    seu_forked++;
    return 1'b0;
  end
  seu_run = p.run;
  seu_plan.delete();
  if (p.is_array) begin
    seu_array       = p.index;
    seu_array_bit   = p.bit_sel;
    seu_array_cycle = p.cycle;
  end else begin
    seu_target = p.index;
    seu_bit    = p.bit_sel;
    seu_cycle  = p.cycle;
  end
  return 1'b1;
endfunction

always @(posedge clk_core) begin
  // Campaign: copies for the plan lines of this cycle (before the injection below, so that a
  // copy injects in the same cycle).
  while (running && !ended && seu_plan.size() != 0 && longint'(cycle) >= seu_plan[0].cycle) begin
    automatic seu_plan_t p = seu_plan.pop_front();
    if (seu_fork_line(p)) break;
  end
  if (running && !seu_done && seu_target >= 0 && longint'(cycle) >= seu_cycle) begin
    seu_done = 1'b1;
    if (seu_target < int'(SeuNumTargets)) begin
      fork
        seu_inject();
      join_none
    end
  end
  if (running && !seu_tcm_done && seu_tcm_cycle >= 0 && longint'(cycle) >= seu_tcm_cycle) begin
    seu_tcm_done = 1'b1;
    fork
      seu_inject_tcm();
    join_none
  end
end

// ---------------------------------------------------------------------------------------------
// Array upsets
// ---------------------------------------------------------------------------------------------

// Storage of the arrays.
`define SEU_ITCM u_dut.u_tcm.u_itcm.u_ram
`define SEU_DTCM(B) u_dut.u_tcm.gen_dtcm_bank[B].u_bank.u_ram
`define SEU_IC(W) u_dut.u_icache.gen_way[W].u_way
`define SEU_DC(W) u_dut.u_lsu.u_mem.u_dcache.gen_way[W].u_way
`define SEU_RF(H) u_dut.u_cmp.u_pipeline.u_harts.gen_hart[H].u_regfile
`define SEU_BP u_dut.u_cmp.u_frontend.u_bpred
`define SEU_RAS(H) u_dut.u_cmp.u_frontend.gen_hart[H].u_ras

// Instruction-cache metadata: one set word per RAM row, {data parity of the line's beats,
// parity, valid, tag}.
function automatic int unsigned seu_ic_meta_w();
  return $bits(`SEU_IC(0).u_meta_ram.u_ram.mem_q[0]);
endfunction
function automatic int unsigned seu_ic_tag_w();
  return seu_ic_meta_w() - idscp_icache_pkg::LineParW;
endfunction
localparam int unsigned SeuIcDataW = 64;  // the data RAM word (its parity is in the metadata)
localparam int unsigned SeuIcSets = Cfg.IcacheBytes / (Cfg.IcacheWays * Cfg.LineBytes);
// A register file: x1 to x31, each {parity, data} (bits 0-32) and its two valid copies (bits 33
// and 34).
localparam int unsigned SeuRfWordW = 33;
localparam int unsigned SeuRfRegs = 31;
localparam int unsigned SeuDcCodeW = idscp_lsu_pkg::CodeW;
localparam int unsigned SeuDcSets = Cfg.DcacheBytes / (Cfg.DcacheWays * Cfg.LineBytes);
localparam int unsigned SeuItcmWords = Cfg.ItcmBytes / 8;  // 64-bit words
localparam int unsigned SeuDtcmWords = Cfg.DtcmBytes / 8;  // 32-bit words a bank
localparam int unsigned SeuNumDtcmBanks = 2;

// The instance of an array upset: +seu_array=<kind * SeuInstMax + way, bank or hart>.
localparam int unsigned SeuInstMax = 8;
localparam int unsigned SeuKItcm = 0;
localparam int unsigned SeuKDtcm = 1;  // instance: the bank
localparam int unsigned SeuKIcTag = 2;  // instance: the way
localparam int unsigned SeuKIcData = 3;
localparam int unsigned SeuKDcTag = 4;
localparam int unsigned SeuKDcData = 5;
localparam int unsigned SeuKRf = 6;  // instance: the hart
localparam int unsigned SeuKBtb = 7;
localparam int unsigned SeuKPht = 8;
localparam int unsigned SeuKRas = 9;  // the hart's speculative return stack
localparam int unsigned SeuNumKinds = 10;

function automatic int unsigned seu_kind(int a);
  return int'(unsigned'(a) / SeuInstMax);
endfunction
function automatic int unsigned seu_inst(int a);
  return int'(unsigned'(a) % SeuInstMax);
endfunction

// Instances of a kind in this configuration.
function automatic int unsigned seu_kind_count(int unsigned k);
  case (k)
    SeuKItcm, SeuKBtb, SeuKPht: return 1;
    SeuKDtcm:                   return SeuNumDtcmBanks;
    SeuKIcTag, SeuKIcData:      return Cfg.IcacheWays;
    SeuKDcTag, SeuKDcData:      return Cfg.DcacheWays;
    SeuKRf, SeuKRas:            return NumHarts;
    default:                    return 0;
  endcase
endfunction

function automatic bit seu_arr_exists(int a);
  return a >= 0 && seu_kind(a) < SeuNumKinds && seu_inst(a) < seu_kind_count(seu_kind(a));
endfunction

function automatic string seu_arr_name(int a);
  string k;
  case (seu_kind(
      a
  ))
    SeuKItcm:   return "itcm";
    SeuKDtcm:   k = "dtcm";
    SeuKIcTag:  k = "icache_tag_way";
    SeuKIcData: k = "icache_data_way";
    SeuKDcTag:  k = "dcache_tag_way";
    SeuKDcData: k = "dcache_data_way";
    SeuKRf:     k = "regfile";
    SeuKBtb:    return "btb";
    SeuKPht:    return "pht";
    SeuKRas:    k = "ras";
    default:    return "none";
  endcase
  return $sformatf("%s%0d", k, seu_inst(a));
endfunction

// Words and stored bits of a word of each kind. icache_tag: the set's {parity, valid, tag};
// icache_data: word {set, beat}, the 8-byte data word and its two parity bits (in the set's
// metadata); dcache_data: the set's line-wide word (SECDED code k at bits k * CodeW); regfile:
// x1 to x31 with the valid copies; pht: a row's counters and its parity bit.
function automatic int unsigned seu_arr_words(int a);
  case (seu_kind(
      a
  ))
    SeuKItcm:   return SeuItcmWords;
    SeuKDtcm:   return SeuDtcmWords;
    SeuKIcTag:  return SeuIcSets;
    SeuKIcData: return $size(`SEU_IC(0).u_data_ram.u_ram.mem_q);
    SeuKDcTag:  return SeuDcSets;
    SeuKDcData: return $size(`SEU_DC(0).u_data_ram.mem_q);
    SeuKRf:     return SeuRfRegs;
    SeuKBtb:    return $size(`SEU_BP.btb_q);
    SeuKPht:    return $size(`SEU_BP.cnt_q);
    SeuKRas:    return $size(`SEU_RAS(0).spec_stk_q);
    default:    return 0;
  endcase
endfunction

function automatic int unsigned seu_arr_width(int a);
  case (seu_kind(
      a
  ))
    SeuKItcm:   return $bits(`SEU_ITCM.mem_q[0]);
    SeuKDtcm:   return $bits(`SEU_DTCM(0).mem_q[0]);
    SeuKIcTag:  return seu_ic_tag_w();
    SeuKIcData: return SeuIcDataW + idscp_icache_pkg::DataParW;
    SeuKDcTag:  return $bits(`SEU_DC(0).u_tag_ram.u_ram.mem_q[0]);
    SeuKDcData: return $bits(`SEU_DC(0).u_data_ram.mem_q[0]);
    SeuKRf:     return SeuRfWordW + 2;
    SeuKBtb:    return $bits(`SEU_BP.btb_q[0]);
    SeuKPht:    return $bits(`SEU_BP.cnt_q[0]) + 1;
    SeuKRas:    return $bits(`SEU_RAS(0).spec_stk_q[0]);
    default:    return 0;
  endcase
endfunction

// Arrays with a background scrubber: an upset left there is found by the sweep after the end,
// so "never read" is no outcome for them.
function automatic bit seu_arr_scrubbed(int a);
  return
      seu_kind(a) inside {SeuKItcm, SeuKDtcm, SeuKIcTag, SeuKIcData, SeuKDcTag, SeuKDcData, SeuKRf};
endfunction

// The campaign reads the instance list from the golden run's log.
initial begin
  for (int unsigned k = 0; k < SeuNumKinds; k++) begin
    for (int unsigned i = 0; i < seu_kind_count(k); i++) begin
      automatic int a = int'(k * SeuInstMax + i);
      idscp_dv_report::info("top", $sformatf(
                            "SEU array %0d %s words %0d width %0d",
                            a,
                            seu_arr_name(
                                a
                            ),
                            seu_arr_words(
                                a
                            ),
                            seu_arr_width(
                                a
                            )
                            ));
    end
  end
end

// Bit b (< SeuIcDataW + 2) of data word w ({set, beat}) that lives in the metadata: the beat's
// parity bits follow the set's {parity, valid, tag}.
function automatic int unsigned seu_ic_dpar_bit(int w, int unsigned b);
  int beat = w % idscp_icache_pkg::BeatsPerLine;
  return seu_ic_tag_w() + beat * idscp_icache_pkg::DataParW + b - SeuIcDataW;
endfunction

// True when a register-file write (the register, or a pair from it) writes register r.
function automatic bit seu_rf_writes(bit en, bit pair, int addr, int r);
  return en && (addr == r || (pair && addr + 1 == r));
endfunction

// Common state of the armed array upset. seu_arr_due: the instance's flip is due at this
// falling edge; the instance's block then flips and calls seu_arr_flipped.
function automatic bit seu_arr_due(int a);
  return running && !ended && seu_array == a && !seu_arr_done && longint'(cycle) >= seu_array_cycle;
endfunction

// The word and bit of drawn number n: uniform over the instance's stored bits (for a register
// file, word 0 is x1).
function automatic void seu_arr_pick(int a, int unsigned n, output int w, output int unsigned b);
  int unsigned width = seu_arr_width(a);
  int unsigned k = n % (seu_arr_words(a) * width);
  w = int'(k / width) + ((seu_kind(a) == SeuKRf) ? 1 : 0);
  b = k % width;
endfunction

function automatic void seu_arr_flipped(int a, int w, int unsigned b);
  seu_arr_done   = 1'b1;
  seu_arr_word   = w;
  seu_arr_bitpos = b;
  seu_flip_cycle = longint'(cycle);
  idscp_dv_report::info("top", $sformatf(
                        "SEU inject %s word %0d bit %0d at cycle %0d", seu_arr_name(a), w, b, cycle
                        ));
endfunction

// True while the upset of instance a is watched for reads and rewrites.
function automatic bit seu_arr_watch(int a);
  return running && seu_arr_done && seu_array == a && !seu_logged;
endfunction

// A read of the upset word at the next rising edge (a check where the array has one); a write
// that rewrites the upset bit before any error event masks it.
function automatic void seu_arr_note(bit rd, bit wr);
  if (rd) seu_read_cycle = longint'(cycle);
  if (wr && !seu_masked) begin
    seu_masked = 1'b1;
    idscp_dv_report::info("top", $sformatf(
                          "SEU: %s word %0d rewritten at cycle %0d before any error event",
                          seu_arr_name(
                              seu_array
                          ),
                          seu_arr_word,
                          cycle
                          ));
  end
endfunction

// Per-instance flips (at a falling edge) and probes (at a rising edge). A masked write keeps an
// upset bit outside its mask.
always @(negedge clk_core) begin
  automatic int w;
  automatic int unsigned b;
  automatic int a = int'(SeuKItcm * SeuInstMax);
  if (seu_arr_due(a)) begin
    seu_arr_pick(a, seu_array_bit, w, b);
    `SEU_ITCM.mem_q[w][b] = ~`SEU_ITCM.mem_q[w][b];
    seu_arr_flipped(a, w, b);
  end
  a = int'(SeuKBtb * SeuInstMax);
  if (seu_arr_due(a)) begin
    seu_arr_pick(a, seu_array_bit, w, b);
    `SEU_BP.btb_q[w][b] = ~`SEU_BP.btb_q[w][b];
    seu_arr_flipped(a, w, b);
  end
  a = int'(SeuKPht * SeuInstMax);
  if (seu_arr_due(a)) begin
    seu_arr_pick(a, seu_array_bit, w, b);
    // Row bits 2c+1:2c are counter c; the bit past the counters is the row's parity bit.
    if (b < $bits(`SEU_BP.cnt_q[0])) begin
      `SEU_BP.cnt_q[w][b/2][b%2] = ~`SEU_BP.cnt_q[w][b/2][b%2];
    end else begin
      `SEU_BP.row_par_q[w] = ~`SEU_BP.row_par_q[w];
    end
    seu_arr_flipped(a, w, b);
  end
end

always @(posedge clk_core) begin
  automatic int a = int'(SeuKItcm * SeuInstMax);
  if (seu_arr_watch(a)) begin
    seu_arr_note(`SEU_ITCM.req_i && !`SEU_ITCM.we_i && int'(`SEU_ITCM.addr_i) == seu_arr_word,
                 `SEU_ITCM.req_i && `SEU_ITCM.we_i && int'(`SEU_ITCM.addr_i) == seu_arr_word);
  end
  // A BTB write replaces the whole entry; a counter update keeps an upset of its row (its
  // parity bit moves by the difference of the old and new counter).
  a = int'(SeuKBtb * SeuInstMax);
  if (seu_arr_watch(a)) begin
    seu_arr_note(`SEU_BP.lookup_i && int'(`SEU_BP.rd_btb_idx) == seu_arr_word,
                 `SEU_BP.upd_btb_we && int'(`SEU_BP.upd_btb_idx) == seu_arr_word);
  end
  a = int'(SeuKPht * SeuInstMax);
  if (seu_arr_watch(a)) begin
    seu_arr_note(`SEU_BP.lookup_i && int'(`SEU_BP.rd_row) == seu_arr_word, 1'b0);
  end
end

for (genvar g = 0; g < SeuNumDtcmBanks; g++) begin : g_seu_dtcm
  localparam int A = int'(SeuKDtcm * SeuInstMax) + g;
  always @(negedge clk_core) begin
    automatic int w;
    automatic int unsigned b;
    if (seu_arr_due(A)) begin
      seu_arr_pick(A, seu_array_bit, w, b);
      `SEU_DTCM(g).mem_q[w][b] = ~`SEU_DTCM(g).mem_q[w][b];
      seu_arr_flipped(A, w, b);
    end
  end
  always @(posedge clk_core) begin
    if (seu_arr_watch(A)) begin
      seu_arr_note(`SEU_DTCM(g).req_i && !`SEU_DTCM(g).we_i && int'(`SEU_DTCM(g).addr_i
                   ) == seu_arr_word, `SEU_DTCM(g).req_i && `SEU_DTCM(g).we_i && int'(
                   `SEU_DTCM(g).addr_i) == seu_arr_word);
    end
  end
end

for (genvar g = 0; g < Cfg.IcacheWays; g++) begin : g_seu_ic
  localparam int ATag = int'(SeuKIcTag * SeuInstMax) + g;
  localparam int AData = int'(SeuKIcData * SeuInstMax) + g;
  always @(negedge clk_core) begin
    automatic int w;
    automatic int unsigned b;
    automatic int unsigned m;
    if (seu_arr_due(ATag)) begin
      seu_arr_pick(ATag, seu_array_bit, w, b);
      `SEU_IC(g).u_meta_ram.u_ram.mem_q[w][b] = ~`SEU_IC(g).u_meta_ram.u_ram.mem_q[w][b];
      seu_arr_flipped(ATag, w, b);
    end
    if (seu_arr_due(AData)) begin
      seu_arr_pick(AData, seu_array_bit, w, b);
      if (b < SeuIcDataW) begin
        `SEU_IC(g).u_data_ram.u_ram.mem_q[w][b] = ~`SEU_IC(g).u_data_ram.u_ram.mem_q[w][b];
      end else begin
        m = seu_ic_dpar_bit(w, b);
        `SEU_IC(g).u_meta_ram.u_ram.mem_q[w>>idscp_icache_pkg::WordSelW][m]
        = ~
        `SEU_IC(g).u_meta_ram.u_ram.mem_q[w>>idscp_icache_pkg::WordSelW][m];
      end
      seu_arr_flipped(AData, w, b);
    end
  end
  always @(posedge clk_core) begin
    automatic int w = seu_arr_word;
    automatic int unsigned b = seu_arr_bitpos;
    automatic int s = w >> idscp_icache_pkg::WordSelW;
    if (seu_arr_watch(ATag)) begin
      seu_arr_note(`SEU_IC(g).rd_req_i && int'(`SEU_IC(g).rd_set_i) == w,
                   `SEU_IC(g).u_meta_ram.wr_req_i && int'(`SEU_IC(g).u_meta_ram.wr_addr_i) == w);
    end
    if (seu_arr_watch(AData)) begin
      if (b < SeuIcDataW) begin
        seu_arr_note(`SEU_IC(g).u_data_ram.rd_req_i && int'(`SEU_IC(g).u_data_ram.rd_addr_i) == w,
                     `SEU_IC(g).u_data_ram.wr_req_i && int'(`SEU_IC(g).u_data_ram.wr_addr_i) == w);
      end else begin
        seu_arr_note(`SEU_IC(g).u_data_ram.rd_req_i && int'(`SEU_IC(g).u_data_ram.rd_addr_i) == w,
                     `SEU_IC(g).u_meta_ram.wr_req_i && int'(`SEU_IC(g).u_meta_ram.wr_addr_i) == s);
      end
    end
  end
  // The line of data word w ({set, beat}) is invalid: {parity, valid, tag}.
  function automatic bit line_invalid(int w);
    automatic int s = w >> idscp_icache_pkg::WordSelW;
    return !`SEU_IC(g).u_meta_ram.u_ram.mem_q[s][seu_ic_tag_w()-2];
  endfunction
end

for (genvar g = 0; g < Cfg.DcacheWays; g++) begin : g_seu_dc
  localparam int ATag = int'(SeuKDcTag * SeuInstMax) + g;
  localparam int AData = int'(SeuKDcData * SeuInstMax) + g;
  always @(negedge clk_core) begin
    automatic int w;
    automatic int unsigned b;
    if (seu_arr_due(ATag)) begin
      seu_arr_pick(ATag, seu_array_bit, w, b);
      `SEU_DC(g).u_tag_ram.u_ram.mem_q[w][b] = ~`SEU_DC(g).u_tag_ram.u_ram.mem_q[w][b];
      seu_arr_flipped(ATag, w, b);
    end
    if (seu_arr_due(AData)) begin
      seu_arr_pick(AData, seu_array_bit, w, b);
      `SEU_DC(g).u_data_ram.mem_q[w][b] = ~`SEU_DC(g).u_data_ram.mem_q[w][b];
      seu_arr_flipped(AData, w, b);
    end
  end
  always @(posedge clk_core) begin
    automatic int w = seu_arr_word;
    if (seu_arr_watch(ATag)) begin
      seu_arr_note(`SEU_DC(g).u_tag_ram.rd_req_i && int'(`SEU_DC(g).u_tag_ram.rd_addr_i) == w,
                   `SEU_DC(g).u_tag_ram.wr_req_i && int'(`SEU_DC(g).u_tag_ram.wr_addr_i) == w);
    end
    if (seu_arr_watch(AData)) begin
      seu_arr_note(`SEU_DC(g).u_data_ram.rd_req_i && int'(`SEU_DC(g).u_data_ram.rd_addr_i) == w,
                   `SEU_DC(g).u_data_ram.wr_req_i && int'(`SEU_DC(g).u_data_ram.wr_addr_i) == w &&
                   `SEU_DC(g).u_data_ram.wr_mask_i[seu_arr_bitpos]);
    end
  end
  // The set's line is invalid: the valid bit sits below the tag's parity bit.
  function automatic bit line_invalid(int w);
    automatic int unsigned tw = $bits(`SEU_DC(g).u_tag_ram.u_ram.mem_q[0]) - 2;
    return !`SEU_DC(g).u_tag_ram.u_ram.mem_q[w][tw];
  endfunction
end

// Register r is word r >> 1 of bank r[0]; bit 33 is its first valid copy, bit 34 the second
// (the bank's whole valid vector is written with that one bit changed).
`define SEU_RF_FLIP(P, I, B) \
  case (1'b1) \
    (B) < SeuRfWordW:  P.mem_q[I][B] = ~P.mem_q[I][B]; \
    (B) == SeuRfWordW: P.valid_q = P.valid_q ^ (16'(1) << (I)); \
    default:           P.valid2_q = P.valid2_q ^ (16'(1) << (I)); \
  endcase

for (genvar g = 0; g < NumHarts; g++) begin : g_seu_hart
  localparam int ARf = int'(SeuKRf * SeuInstMax) + g;
  localparam int ARas = int'(SeuKRas * SeuInstMax) + g;
  int unsigned rf_steps = 0;
  always @(negedge clk_core) begin
    automatic int w;
    automatic int unsigned b;
    if (seu_arr_due(ARf)) begin
      seu_arr_pick(ARf, seu_array_bit, w, b);
      if (w % 2 == 1) begin
        `SEU_RF_FLIP(`SEU_RF(g).u_odd, w / 2, b);
      end else begin
        `SEU_RF_FLIP(`SEU_RF(g).u_even, w / 2, b);
      end
      seu_arr_flipped(ARf, w, b);
    end
    if (seu_arr_due(ARas)) begin
      seu_arr_pick(ARas, seu_array_bit, w, b);
      `SEU_RAS(g).spec_stk_q[w][b] = ~`SEU_RAS(g).spec_stk_q[w][b];
      seu_arr_flipped(ARas, w, b);
    end
  end
  always @(posedge clk_core) begin
    automatic int w = seu_arr_word;
    automatic int unsigned p = 32'(`SEU_RAS(g).spec_ptr_q);
    if (ended && `SEU_RF(g).u_scrub.advance) rf_steps++;
    // A write of the register rewrites its word and both valid bits; a hart reset rewrites the
    // valid bits and leaves the word unused until its next write. The background scrubber
    // reads every register, so reads are not watched.
    if (seu_arr_watch(ARf)) begin
      seu_arr_note(1'b0, `SEU_RF(g).clear_i || seu_rf_writes(
                   `SEU_RF(g).wr_en_i, `SEU_RF(g).wr_pair_i, int'(`SEU_RF(g).wr_addr_i), w));
    end
    // A pop of a non-empty stack reads its top entry. A restore copies every entry and a hart
    // reset empties the stack; a push writes the entry above the top (the top itself when it
    // pops in the same cycle).
    if (seu_arr_watch(ARas)) begin
      if (!(`SEU_RAS(g).spec_pop_i && `SEU_RAS(g).spec_cnt_q != '0)) p = (p + 1) % Cfg.RasEntries;
      seu_arr_note(`SEU_RAS(g).spec_pop_i && `SEU_RAS(g).spec_cnt_q != '0 && int'(
                   `SEU_RAS(g).spec_ptr_q) == w, `SEU_RAS(g).restore_res_i ||
                   `SEU_RAS(g).restore_cmt_i || `SEU_RAS(g).clear_i || (`SEU_RAS(g).spec_push_i
                   && int'(p) == w));
    end
  end
  // True when data bit b of register r has both valid copies clear (it reads as zero with no
  // check until its next write rewrites it).
  function automatic bit rf_invalid(int r, int unsigned b);
    if (b >= SeuRfWordW) return 1'b0;
    if (r % 2 == 1) return !`SEU_RF(g).u_odd.valid_q[r/2] && !`SEU_RF(g).u_odd.valid2_q[r/2];
    return !`SEU_RF(g).u_even.valid_q[r/2] && !`SEU_RF(g).u_even.valid2_q[r/2];
  endfunction
end
`undef SEU_RF_FLIP

// The error event names the upset: its array's source and the upset's index (the TCM word's
// byte address, the cache set, word and way, the register file's hart and register, the
// predictor entry); control-core and queue copies need their voter's event.
function automatic bit seu_src_expected(idscp_err_event_t e);
  idscp_err_src_e src = e.src;
  int w = seu_arr_word;
  int unsigned g = seu_inst(seu_array);
  int unsigned code;
  logic [31:0] addr = 32'(e.addr);
  if (seu_target >= 0 && seu_target < int'(SeuCtrlEnd)) return src == ErrSrcCtrlVoter;
  if (seu_target >= int'(SeuCtqEnd)) return src == ErrSrcCtrlVoter;
  if (seu_target >= int'(SeuCmpEnd)) return src == ErrSrcCtqVoter;
  if (seu_array < 0) return 1'b0;
  case (seu_kind(
      seu_array
  ))
    SeuKItcm: begin
      return src inside {ErrSrcItcm, ErrSrcScrub} && (addr & ~TcmRegionMask) == ItcmBase &&
          int'(((addr - ItcmBase) >> 3) % SeuItcmWords) == w;
    end
    SeuKDtcm: begin
      return src inside {ErrSrcDtcm, ErrSrcScrub} && (addr & ~TcmRegionMask) == DtcmBase &&
          int'(addr[2]) == int'(g) && int'(((addr - DtcmBase) >> 3) % SeuDtcmWords) == w;
    end
    SeuKIcTag: begin
      return src == ErrSrcIcacheTag && int'((addr >> 5) % SeuIcSets) == w && e.syndrome[g];
    end
    SeuKIcData: begin
      return src == ErrSrcIcacheData && int'((addr >> 3) % (SeuIcSets * 4)) == w &&
          (Cfg.IcacheWays == 1 || int'(e.syndrome[4]) == int'(g));
    end
    SeuKDcTag: begin
      return src == ErrSrcDcacheTag && int'((addr >> 5) % SeuDcSets) == w && e.syndrome[g];
    end
    SeuKDcData: begin
      // Code k protects 32-bit word k of the line.
      code = seu_arr_bitpos / SeuDcCodeW;
      return src == ErrSrcDcacheData && int'((addr >> 5) % SeuDcSets) == w &&
          int'(addr[4:2]) == int'(code);
    end
    SeuKRf: begin
      return src == ErrSrcRegfile && int'(e.syndrome[4:0]) == w && int'(e.syndrome[6:5]) == g;
    end
    SeuKBtb: return src == ErrSrcBtb && e.syndrome == 8'h01 && int'(addr) == w;
    SeuKPht: return src == ErrSrcBtb && e.syndrome == 8'h02 && int'(addr) == w;
    SeuKRas: begin
      return src == ErrSrcBtb && e.syndrome == 8'h03 && int'(addr) == w &&
          int'(e.requester.hart) == int'(g);
    end
    default: return 1'b0;
  endcase
endfunction

// True when the upset of this run must be logged.
function automatic bit seu_must_log();
  if (seu_target >= 0) return seu_target < int'(SeuCtrlEnd) || seu_target >= int'(SeuCmpEnd);
  return seu_array >= 0;
endfunction

// Logging after the upset: an event that names it.
always @(posedge clk_core) begin
  automatic bit flipped = seu_arr_done || (seu_done && seu_target >= 0);
  if (running && flipped && !seu_logged) begin
    for (int i = 0; i < $size(u_dut.emu_err_in); i++) begin
      if (u_dut.emu_err_in[i].valid && seu_src_expected(u_dut.emu_err_in[i])) begin
        seu_logged    = 1'b1;
        seu_log_cycle = longint'(cycle);
      end
    end
  end
end

// ---------------------------------------------------------------------------------------------
// Scrubber sweeps after the end
// ---------------------------------------------------------------------------------------------
localparam int unsigned SeuIcSweep = 4 * Cfg.IcacheBytes / (Cfg.IcacheWays * Cfg.LineBytes);
localparam int unsigned SeuDcSweep = 4 * Cfg.DcacheBytes / (Cfg.DcacheWays * Cfg.LineBytes);
// A register-file sweep: 16 steps, then the check and event registers behind the last read and
// the error management unit's input, with a cycle to spare.
localparam int unsigned SeuRfSweep = 16 + 4;
// The TCM event follows a read by two cycles; a few more for the error unit's input.
localparam longint unsigned SeuTcmEventCycles = 8;
// Enough for a TCM scrubber sweep of the largest bank at interval 8 with waits, and the rest.
localparam longint unsigned SeuDrainMaxCycles = 100_000 + 64 * longint'(SeuDtcmWords) +
    32 * longint'(SeuItcmWords);

int unsigned seu_ic_steps = 0;
int unsigned seu_dc_steps = 0;

always @(posedge clk_core) begin
  if (ended) begin
    if (u_dut.u_icache.u_scrub.u_seq.advance) seu_ic_steps++;
    if (u_dut.u_lsu.u_mem.u_dcache.u_scrub.u_seq.advance) seu_dc_steps++;
  end
end

function automatic bit seu_rf_sweeps_done();
  bit done = 1'b1;
  for (int h = 0; h < NumHarts; h++) begin
    case (h)
      0:       done &= g_seu_hart[0].rf_steps >= SeuRfSweep;
      1:       done &= g_seu_hart[1].rf_steps >= SeuRfSweep;
      2:       done &= g_seu_hart[NumHarts>2?2 : 0].rf_steps >= SeuRfSweep;
      default: done &= g_seu_hart[NumHarts>3?3 : 0].rf_steps >= SeuRfSweep;
    endcase
  end
  return done;
endfunction

// A TCM upset is done when the word was read (by the scrubber) after the drain started and its
// event had time to arrive.
function automatic bit seu_sweeps_done(longint unsigned start);
  bit tcm_done = 1'b1;
  if (seu_kind(seu_array) inside {SeuKItcm, SeuKDtcm}) begin
    tcm_done = seu_read_cycle >= longint'(start) &&
        longint'(cycle) > seu_read_cycle + longint'(SeuTcmEventCycles);
  end
  return seu_ic_steps >= SeuIcSweep && seu_dc_steps >= SeuDcSweep && seu_rf_sweeps_done() &&
      tcm_done;
endfunction

task automatic seu_drain();
  longint unsigned start = cycle;
  if (!(seu_array >= 0 && seu_arr_done && !seu_logged && !seu_masked)) return;
  seu_ic_steps = 0;
  seu_dc_steps = 0;
  while (!seu_sweeps_done(
      start
  ) && !seu_logged && cycle - start < SeuDrainMaxCycles) begin
    @(posedge clk_core);
  end
  checks++;
  if (!seu_logged && !seu_sweeps_done(start)) begin
    idscp_dv_report::error("top", $sformatf(
                           {
                             "SEU: no full scrubber sweep in %0d cycles after the end ",
                             "(caches %0d/%0d, %0d/%0d, TCM word read at %0d)"
                           },
                           SeuDrainMaxCycles,
                           seu_ic_steps,
                           SeuIcSweep,
                           seu_dc_steps,
                           SeuDcSweep,
                           seu_read_cycle
                           ));
  end else begin
    idscp_dv_report::info(
        "top", $sformatf(
        "SEU: %0d cycles after the end for the scrubbers (logged %0d)", cycle - start, seu_logged));
  end
  if (!seu_logged && !seu_masked) begin
    seu_dead   = seu_word_dead(seu_array, seu_arr_word, seu_arr_bitpos);
    seu_unread = !seu_dead && !seu_arr_scrubbed(seu_array) && seu_read_cycle < 0;
  end
endtask

// True when the upset is data of a cache line whose tag is invalid, or a data bit of a register
// whose valid copies are both clear: such data is used only after a refill or write rewrites
// it, and carries no check.
function automatic bit seu_word_dead(int a, int w, int unsigned b);
  bit dead = 1'b0;
  case (seu_kind(
      a
  ))
    SeuKIcData: begin
      case (seu_inst(
          a
      ))
        0:       dead = g_seu_ic[0].line_invalid(w);
        default: dead = g_seu_ic[Cfg.IcacheWays-1].line_invalid(w);
      endcase
    end
    SeuKDcData: begin
      case (seu_inst(
          a
      ))
        0:       dead = g_seu_dc[0].line_invalid(w);
        default: dead = g_seu_dc[Cfg.DcacheWays-1].line_invalid(w);
      endcase
    end
    SeuKRf: begin
      case (seu_inst(
          a
      ))
        0:       dead = g_seu_hart[0].rf_invalid(w, b);
        1:       dead = g_seu_hart[1].rf_invalid(w, b);
        2:       dead = g_seu_hart[NumHarts>2?2 : 0].rf_invalid(w, b);
        default: dead = g_seu_hart[NumHarts-1].rf_invalid(w, b);
      endcase
    end
    default: dead = 1'b0;
  endcase
  return dead;
endfunction
`undef SEU_ITCM
`undef SEU_DTCM
`undef SEU_IC
`undef SEU_DC
`undef SEU_BP
`undef SEU_RAS

// Supervisory-path events after the upset of a supervisory-path copy: exactly one is expected
// (one per new disagreement).
int unsigned seu_sup_events = 0;

always @(posedge clk_core) begin
  if (running && seu_done && seu_target >= int'(SeuCtqEnd) && u_dut.sup_err.valid) begin
    seu_sup_events++;
  end
end

// ---------------------------------------------------------------------------------------------
// End checks and the result line
// ---------------------------------------------------------------------------------------------

function automatic bit seu_is_cmp_target();
  return seu_target >= int'(SeuCtrlEnd) && seu_target < int'(SeuCmpEnd);
endfunction

// The class of a compute-core upset, as the campaign counts it: failed (a wrong result: the
// control core's exit code, or the compute image's tohost after a trap), recovered (right
// results after at least one hart restart by the firmware) or masked (right results, no
// restart). A right result needs the firmware's restart count to be classified.
function automatic void seu_cmp_classify();
  string cls;
  checks++;
  if (exit_word != 32'h1) begin
    cls = "failed";
  end else if (seu_restarts < 0) begin
    idscp_dv_report::error("top", "SEU: no restart count reported: the run cannot be classified");
    return;
  end else if (seu_restarts > 0) begin
    cls = "recovered";
  end else begin
    cls = "masked";
  end
  idscp_dv_report::info("top", $sformatf(
                        "SEU class: %s (control core exit code %0d, %0d hart restarts)",
                        cls,
                        (exit_word == 32'hFFFF_FFFF) ? -1 : int'(exit_word >> 1),
                        seu_restarts
                        ));
endfunction

function automatic void seu_end_checks();
  logic  [31:0] banks;
  string        core;
  bit           injected;
  // The golden process of a campaign waits for its copies.
  if (seu_run == "" && seu_forked != 0) begin
    idscp_dv_report::info("top", $sformatf("SEU: waiting for %0d runs", seu_forked));
    seu_wait_runs();
  end
  if (seu_target >= 0) begin
    checks++;
    core = (seu_target < int'(SeuCtrlEnd)) ? "ctrl" :
        (seu_target < int'(SeuCmpEnd)) ? "cmp" : (seu_target < int'(SeuCtqEnd)) ? "ctq" : "sup";
    injected = 1'b0;
    if (seu_target >= int'(SeuNumTargets)) begin
      idscp_dv_report::error("top", $sformatf("SEU target %0d is not in the table", seu_target));
    end else if (!seu_done) begin
      idscp_dv_report::error("top", $sformatf(
                             "SEU at cycle %0d not injected: the run ended first", seu_cycle));
    end else if (!seu_held) begin
      idscp_dv_report::error("top", "SEU: the register did not hold the inverted bit for a cycle");
    end else begin
      injected = 1'b1;
      idscp_dv_report::info("top", "SEU: upset held for one cycle");
    end
  end else if (seu_array >= 0) begin
    checks++;
    core = seu_arr_name(seu_array);
    injected = seu_arr_done;
    if (!seu_arr_exists(seu_array)) begin
      idscp_dv_report::error("top", $sformatf("SEU array %0d does not exist", seu_array));
    end else if (!seu_arr_done) begin
      idscp_dv_report::error(
          "top", $sformatf(
          "SEU: %s at cycle %0d not injected: the run ended first", core, seu_array_cycle));
    end
  end
  if (seu_target >= 0 || seu_array >= 0) begin
    if (injected && seu_must_log()) begin
      checks++;
      if (seu_logged) begin
        idscp_dv_report::info("top", $sformatf(
                              "SEU: upset logged (error event at cycle %0d)", seu_log_cycle));
      end else if (seu_masked) begin
        idscp_dv_report::info("top", "SEU: upset rewritten by the design before any error event");
      end else if (seu_dead) begin
        idscp_dv_report::info(
            "top",
            "SEU: upset in the data of a line invalid or a register unwritten at the end (dead)");
      end else if (seu_unread) begin
        idscp_dv_report::info("top", {
                              "SEU: upset word of an array without a scrubber never read from ",
                              "the upset to the end (unread)"
                              });
      end else begin
        idscp_dv_report::error("top", $sformatf("SEU: the upset of %s was not logged", core));
      end
    end
    if (injected && seu_target >= int'(SeuCtqEnd)) begin
      checks++;
      if (seu_sup_events != 1) begin
        idscp_dv_report::error(
            "top", $sformatf(
            "SEU: %0d supervisory voter events after one upset, expected 1", seu_sup_events));
      end
    end
    if (exit_word == 32'h1) begin
      idscp_dv_report::info("top", "SEU outcome: results unchanged");
    end else begin
      idscp_dv_report::info("top", $sformatf(
                            "SEU outcome: failure, control core exit code %0d", exit_word >> 1));
    end
    // The format is built from two literals, so it goes through $sformatf.
    $display(
        "%s",
        $sformatf(
            {"SEU RESULT run=%s core=%s injected=%0d exit=%0d restarts=%0d logged=%0d masked=%0d ",
             "dead=%0d unread=%0d must_log=%0d %s"}, (seu_run == "") ? "-" : seu_run, core,
              injected, (exit_word == 32'hFFFF_FFFF) ? -1 : int'(exit_word >> 1), seu_restarts,
              seu_logged, seu_masked, seu_dead, seu_unread, injected && seu_must_log(),
              $sformatf("seconds=%0.1f cycles=%0d", seu_run_seconds(),
                        (seu_flip_cycle >= 0) ? end_cycle - seu_flip_cycle : 0)));
  end
  if (seu_cmp_upset) begin
    checks++;
    if (!seu_is_cmp_target()) begin
      idscp_dv_report::error("top", {
                             "SEU: +seu_cmp_upset (a run past design assertion ",
                             "messages) is allowed for compute-core upsets only"
                             });
    end
  end
  if (seu_outcome_only && seu_is_cmp_target()) seu_cmp_classify();
  if (seu_tcm_cycle >= 0) begin
    checks++;
    banks = 32'(u_dut.u_emu.u_alloc.bank_valid_q);
    if (!seu_tcm_done) begin
      idscp_dv_report::error("top", "SEU: the ITCM upset was not injected: the run ended first");
    end else if ((banks & ~seu_tcm_banks) == 0) begin
      idscp_dv_report::error("top", $sformatf(
                             "SEU: no new error record after the ITCM upset (banks %0h)", banks));
    end else begin
      idscp_dv_report::info("top", $sformatf(
                            "SEU: ITCM upset logged (banks valid %0h -> %0h)", seu_tcm_banks, banks
                            ));
    end
  end
endfunction

`undef SEU_RF
