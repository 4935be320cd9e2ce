// Top-level testbench, included in module tb_top after tb_top_itcm_fair.svh (whose FairCode,
// FairStride, FairWord and FairHrcBase it shares): top_itcm_ld_fair and top_dtcm_ld_fair, a
// compute hart whose loop loads from a TCM that the control core and the other harts keep
// using, the load presented only once per replay loop while it is refused. The testbench writes
// both images itself (no program files). Hart 0 runs from the memory window: its code goes into
// the memory agent at the SoC address of the testbench's window mapping, which the requester
// agent writes into MEM_WIN_BASE; a prologue at LdFairCode + 0x20 sets s1 to the hart's DTCM
// word (FairWord), s2 to 0 and t3 to the loaded word, then jumps to
// `loop: lw t0, 0(t3); addi s2, s2, 1; sw s2, 0(s1); j loop` at LdFairCode (cached code).
// Harts 1 and up run top_itcm_fair's ITCM code: at FairCode + FairStride * h a prologue for
// their own word FairWord + 4 h, then `loop: addi s2, s2, 1; sw s2, 0(s1); j loop`.
// top_itcm_ld_fair: t3 is an ITCM word (LdFairItcmWord) and the control core runs
// `1: nop; ... nop; j 1b` at ITCM address 0, with +ld_fair_nops=<n> nops (default 0: `j .`).
// top_dtcm_ld_fair: t3 is a word of DTCM bank 0 (LdFairDtcmWord) and the control core streams
// byte stores to that bank: `lui a0, %hi(DtcmBase); 1: sb zero, 64(a0); nop; ... nop; j 1b`,
// one read-modify-write per loop, whose pending write makes the bank busy two cycles after its
// grant; the lines' loop lengths move those busy cycles against hart 0's replay loop.
// After the boot load and the control core's release, the requester agent writes MEM_WIN_BASE,
// writes TCM_STARVE_LIMIT when +ld_fair_limit=<L> is given (else its reset value stays), reads
// both back, writes each hart's HART_BOOT_PC and releases it (HART_CTRL = FETCH_EN). Checks,
// from the retirement records: each store of a hart to its word carries the value of the one
// before plus 1 (the first 1); each of hart 0's loads returns the word the image holds there;
// each hart's stores retired in the LdFairWindow cycles that start LdFairSkip cycles after the
// last release reach ld_fair_min_iter(), the least progress that the specification's bounds
// allow (below). The retirement comparison is off (+no_retire_cmp: the reference model does not
// see the subordinate's register writes).
//
// Least progress. N = NumHarts, L = TCM_STARVE_LIMIT (0 taken as 1). E = 0 in every bound: no
// error is injected and the zero fill leaves every word a code word, so no corrected word is
// written back. The TCM scrubbers are off (SCRUB_CTRL.EN resets to 0); their holdings are
// kept in the bounds anyway.
// * Hart 0's replay loop (load-store unit page, "TCM turn": P), P0 = N + 8: a request refused
//   in MEM in cycle m is answered replay in m + 1, with the redirect to the load itself; a
//   redirect in cycle t puts the instruction at the head of the fetch buffer in t + 4 when the
//   cache hits (compute front end page, "Pipeline", latencies), one cycle more for a cycle in
//   which the cache refuses requests (its scrubber's urgent cycle); the wake, in m + 2, comes
//   before that; the round-robin issue takes the hart within N - 1 cycles of other harts; MEM
//   is three cycles after issue. P0 is below TcmRsvTimeout and TcmTurnTimeout (64).
// * A fetch word of hart 0 (a cache hit), F0 = N + 4: requested within N cycles (round-robin
//   thread select), one cycle in which the cache refuses, answered in the next cycle, aligned in
//   the next and at the head in the one after.
// * top_itcm_ld_fair, ITCM (TCM page, "Arbitration"): only hart 0 loads from the ITCM, so
//   whenever it waits it is the ITCM's turn hart, and its load is granted within
//   DI = (L + 2) P0 + R cycles of its first refusal, R = 8 + 2 E = 8 in the ITCM. cmp_if: the
//   holdings before it are cmp_d's (2 P0 + 2 + E) and the scrubber's (4 + E), so
//   W = L + R' + 4 + E = L + 2 P0 + 10; a hart's refused fetch is woken at the latest
//   2 + N W cycles after its request (instruction cache page, "ITCM bypass"), requested again
//   within N + 1 cycles and answered one cycle later: F = 2 + N W + N + 2. DTCM: the control
//   core makes no data access and the subordinate none in the window, and every store is a
//   full word (no busy bank), so each store is granted at its first presentation.
//   Hart 0's iteration, from its load's first presentation: DI to its grant; the three younger
//   instructions then issue, each within one fetch word and one issue slot (F0 + N); the jump,
//   resolved in EX two cycles after its issue if it was mispredicted, sends fetch back to the
//   loop (F0), whose load reaches MEM N + 3 cycles after it is at the head:
//   I0 = DI + 4 F0 + 4 N + 5. Harts 1 and up, as in top_itcm_fair: two ITCM fetch words and one
//   more after a mispredicted jump, one issue slot in N cycles per instruction: I = 3 F + 3 N.
// * top_dtcm_ld_fair, ITCM: no compute data request and no write, so W = L + 4; F as above.
//   DTCM (TCM page, "Arbitration"; load-store unit page, "TCM turn"): a refused access is
//   granted within D = N ((L + 2) P + R) cycles, R = 4 + E = 4 in a DTCM bank, whatever the
//   phase of the control core's read-modify-writes; P is the longest replay loop of a turn
//   hart, for harts 1 and up P = F + N + 4 (the replay response, the wake, the re-fetch F, the
//   thread select, the two stages to MEM), longer than P0. The bound needs P up to
//   TcmTurnTimeout (the turn is not lost between presentations); a limit for which P is longer
//   fails the test. I0 = 2 D + 4 F0 + 4 N + 5 (a load and a store), I = 3 F + 3 N + D.
// Every hart must make at least LdFairWindow / I (I0 for hart 0) iterations in the window: the
// stores of consecutive iterations are at most I cycles apart.

localparam logic [31:0] LdFairCode = 32'h8420_0000;
localparam logic [31:0] LdFairBootPc = LdFairCode + 32'h20;
localparam logic [31:0] LdFairItcmWord = 32'(Cfg.ItcmBytes / 2) - 32'h100;
localparam logic [31:0] LdFairDtcmWord = MboxBase + 32'h1C0;
localparam logic [31:0] LdFairItcmValue = 32'h1D5C_17C3;
localparam logic [31:0] LdFairDtcmValue = 32'h1D5C_D7C3;
localparam logic [31:0] LdFairSysctrlBase = 32'h0200_0000;
localparam logic [31:0] LdFairMemWinOff = 32'h0000_000C;
localparam logic [31:0] LdFairStarveOff = 32'h0000_0010;
localparam longint unsigned LdFairSkip = 5000;
localparam longint unsigned LdFairWindow = 8000;
// TcmTurnTimeout of the load-store unit page, "TCM turn".
localparam int unsigned LdFairTurnTimeout = 64;
localparam logic [4:0] RegA0 = 5'd10;
localparam logic [4:0] RegT0 = 5'd5;
localparam logic [4:0] RegT3 = 5'd28;
localparam logic [4:0] RegS1 = 5'd9;
localparam logic [4:0] RegS2 = 5'd18;

bit                     ld_fair_limit_set = 1'b0;
int unsigned            ld_fair_limit = Cfg.StarveLimitReset;
int unsigned            ld_fair_nops = 0;
bit                     ld_fair_released = 1'b0;
longint unsigned        ld_fair_start = 0;
int unsigned            ld_fair_count                        [NumHarts];
logic            [31:0] ld_fair_last                         [NumHarts];
int unsigned            ld_fair_loads = 0;
int unsigned            ld_fair_bad = 0;
int unsigned            ld_fair_sub_bad = 0;

function automatic bit ld_fair_test();
  return (test_name == "top_itcm_ld_fair") || (test_name == "top_dtcm_ld_fair");
endfunction

function automatic bit ld_fair_dtcm();
  return test_name == "top_dtcm_ld_fair";
endfunction

function automatic logic [31:0] ld_fair_word();
  return ld_fair_dtcm() ? LdFairDtcmWord : LdFairItcmWord;
endfunction

function automatic logic [31:0] ld_fair_value();
  return ld_fair_dtcm() ? LdFairDtcmValue : LdFairItcmValue;
endfunction

// RV32I encodings of the few instructions the images use.
function automatic logic [31:0] rv_lui(logic [4:0] rd, logic [19:0] imm);
  return {imm, rd, 7'b0110111};
endfunction

function automatic logic [31:0] rv_addi(logic [4:0] rd, logic [4:0] rs1, logic [11:0] imm);
  return {imm, rs1, 3'b000, rd, 7'b0010011};
endfunction

function automatic logic [31:0] rv_lw(logic [4:0] rd, logic [4:0] rs1, logic [11:0] imm);
  return {imm, rs1, 3'b010, rd, 7'b0000011};
endfunction

function automatic logic [31:0] rv_store(logic [2:0] funct3, logic [4:0] rs2, logic [4:0] rs1,
                                         logic [11:0] imm);
  return {imm[11:5], rs2, rs1, funct3, imm[4:0], 7'b0100011};
endfunction

// jal x0, offset (offset a multiple of 2 within +-1 MB).
function automatic logic [31:0] rv_j(logic [31:0] offset);
  return {offset[20], offset[10:1], offset[11], offset[19:12], 5'd0, 7'b1101111};
endfunction

// Loads a 32-bit register with a constant: lui rd, %hi(value); addi rd, rd, %lo(value).
function automatic logic [19:0] rv_hi(logic [31:0] value);
  return 20'((value + 32'h800) >> 12);
endfunction

// A word into an image; a TCM word's 8-byte block is completed with zero bytes, so that every
// boot-load beat writes a whole 64-bit word (as tb_top_image::split pads program images).
function automatic void ld_fair_put(idscp_hex_image img, logic [31:0] addr, logic [31:0] w);
  longint unsigned base;
  base = 64'(addr) & ~64'h7;
  if (addr < 32'h8000_0000) begin
    for (int unsigned k = 0; k < 8; k++) begin
      if (img.bytes.exists(base + 64'(k)) == 0) img.bytes[base+64'(k)] = 8'h00;
    end
  end
  for (int unsigned b = 0; b < 4; b++) img.bytes[64'(addr)+64'(b)] = w[8*b+:8];
endfunction

// The images: the control core's loop, harts 1 and up in the ITCM, the loaded word (TCM part);
// hart 0's prologue and loop (memory-window part).
function automatic void ld_fair_image(idscp_hex_image tcm_img, idscp_hex_image mem_img);
  logic [31:0] pc;
  logic [31:0] loop_pc;
  logic [31:0] word;
  logic [31:0] ld_word;
  if ($value$plusargs("ld_fair_limit=%d", ld_fair_limit) != 0) ld_fair_limit_set = 1'b1;
  void'($value$plusargs("ld_fair_nops=%d", ld_fair_nops));
  // Control core at ITCM address 0: the loop from loop_pc, its nops, the jump back.
  if (ld_fair_dtcm()) begin
    ld_fair_put(tcm_img, 32'h0, rv_lui(RegA0, DtcmBase[31:12]));  // lui a0, %hi(DtcmBase)
    ld_fair_put(tcm_img, 32'h4, rv_store(3'b000, 5'd0, RegA0, 12'h040));  // 1: sb zero, 64(a0)
    loop_pc = 32'h4;
    pc      = 32'h8;
  end else begin
    loop_pc = 32'h0;
    pc      = 32'h0;
  end
  for (int unsigned k = 0; k < ld_fair_nops; k++) begin
    ld_fair_put(tcm_img, pc, 32'h0000_0013);  // nop
    pc += 4;
  end
  ld_fair_put(tcm_img, pc, rv_j(loop_pc - pc));  // j 1b
  // Harts 1 and up: top_itcm_fair's ITCM loop.
  for (int unsigned h = 1; h < NumHarts; h++) begin
    pc   = FairCode + FairStride * h;
    word = FairWord + 32'(4 * h);
    ld_fair_put(tcm_img, pc, rv_lui(RegS1, rv_hi(word)));
    ld_fair_put(tcm_img, pc + 4, rv_addi(RegS1, RegS1, word[11:0]));
    ld_fair_put(tcm_img, pc + 8, rv_addi(RegS2, 5'd0, 12'h0));  // li s2, 0
    ld_fair_put(tcm_img, pc + 12, rv_addi(RegS2, RegS2, 12'h1));  // loop: addi s2, s2, 1
    ld_fair_put(tcm_img, pc + 16, rv_store(3'b010, RegS2, RegS1, 12'h0));  // sw s2, 0(s1)
    ld_fair_put(tcm_img, pc + 20, rv_j(32'hFFFF_FFF8));  // j loop
  end
  // The loaded word (a TCM address: boot-loaded with the rest).
  ld_fair_put(tcm_img, ld_fair_word(), ld_fair_value());
  // Hart 0: the loop at LdFairCode, its prologue at LdFairBootPc.
  word = FairWord;
  ld_fair_put(mem_img, LdFairCode, rv_lw(RegT0, RegT3, 12'h0));  // loop: lw t0, 0(t3)
  ld_fair_put(mem_img, LdFairCode + 4, rv_addi(RegS2, RegS2, 12'h1));  // addi s2, s2, 1
  ld_fair_put(mem_img, LdFairCode + 8, rv_store(3'b010, RegS2, RegS1, 12'h0));  // sw s2, 0(s1)
  ld_fair_put(mem_img, LdFairCode + 12, rv_j(32'hFFFF_FFF4));  // j loop
  pc = LdFairBootPc;
  ld_fair_put(mem_img, pc, rv_lui(RegS1, rv_hi(word)));
  ld_fair_put(mem_img, pc + 4, rv_addi(RegS1, RegS1, word[11:0]));
  ld_fair_put(mem_img, pc + 8, rv_addi(RegS2, 5'd0, 12'h0));  // li s2, 0
  ld_word = ld_fair_word();
  ld_fair_put(mem_img, pc + 12, rv_lui(RegT3, rv_hi(ld_word)));
  ld_fair_put(mem_img, pc + 16, rv_addi(RegT3, RegT3, ld_word[11:0]));
  ld_fair_put(mem_img, pc + 20, rv_j(LdFairCode - (pc + 20)));  // j loop
endfunction

// The bounds of the header, for the limit in use.
function automatic int unsigned ld_fair_p0();
  return NumHarts + 8;
endfunction

function automatic int unsigned ld_fair_f0();
  return NumHarts + 4;
endfunction

function automatic int unsigned ld_fair_l();
  return (ld_fair_limit == 0) ? 1 : ld_fair_limit;
endfunction

function automatic int unsigned ld_fair_w();
  return ld_fair_dtcm() ? ld_fair_l() + 4 : ld_fair_l() + 2 * ld_fair_p0() + 10;
endfunction

function automatic int unsigned ld_fair_f();
  return 2 + NumHarts * ld_fair_w() + NumHarts + 2;
endfunction

function automatic int unsigned ld_fair_p();
  return ld_fair_f() + NumHarts + 4;
endfunction

// DI (ITCM load of hart 0) or D (any DTCM access of top_dtcm_ld_fair).
function automatic int unsigned ld_fair_d();
  if (ld_fair_dtcm()) return NumHarts * ((ld_fair_l() + 2) * ld_fair_p() + 4);
  return (ld_fair_l() + 2) * ld_fair_p0() + 8;
endfunction

function automatic int unsigned ld_fair_iter_max(int unsigned h);
  if (h == 0) begin
    return (ld_fair_dtcm() ? 2 : 1) * ld_fair_d() + 4 * ld_fair_f0() + 4 * NumHarts + 5;
  end
  return 3 * ld_fair_f() + 3 * NumHarts + (ld_fair_dtcm() ? ld_fair_d() : 0);
endfunction

function automatic int unsigned ld_fair_min_iter(int unsigned h);
  return int'(LdFairWindow) / ld_fair_iter_max(h);
endfunction

task automatic ld_fair_sub_write(logic [31:0] addr, logic [31:0] data);
  bit [1:0] resp;
  sub_agent.write_word(64'(addr), 64'(data), 8'h0F, resp);
  checks++;
  if (resp != 2'b00) begin
    ld_fair_sub_bad++;
    idscp_dv_report::error("top", $sformatf(
                           "ld_fair: subordinate write %08h answered %0d", addr, resp));
  end
endtask

task automatic ld_fair_sub_check(logic [31:0] addr, logic [31:0] expected);
  bit [63:0] data;
  bit [ 1:0] resp;
  sub_agent.read_word(64'(addr), data, resp);
  checks++;
  if (resp != 2'b00 || data[31:0] != expected) begin
    ld_fair_sub_bad++;
    idscp_dv_report::error("top", $sformatf(
                           "ld_fair: subordinate read %08h gave %08h (response %0d), expected %08h",
                           addr,
                           data[31:0],
                           resp,
                           expected
                           ));
  end
endtask

// Configuration and release of the harts once the control core fetches, then the window.
initial begin
  for (int unsigned h = 0; h < NumHarts; h++) begin
    ld_fair_count[h] = 0;
    ld_fair_last[h]  = '0;
  end
  // ctrl_fetch_en starts from a random value before the test sequence clears it at time 0, and
  // the test name is read after time 0: both are known once the sequence is running.
  wait (running);
  wait (ctrl_fetch_en === 1'b1);
  if (ld_fair_test()) begin
    logic [31:0] mem_win_field;
    mem_win_field = 32'(mem_win_base >> 31);
    ld_fair_sub_write(LdFairSysctrlBase + LdFairMemWinOff, mem_win_field);
    ld_fair_sub_check(LdFairSysctrlBase + LdFairMemWinOff, mem_win_field);
    if (ld_fair_limit_set) begin
      ld_fair_sub_write(LdFairSysctrlBase + LdFairStarveOff, 32'(ld_fair_limit));
    end
    ld_fair_sub_check(LdFairSysctrlBase + LdFairStarveOff, 32'(ld_fair_limit));
    checks++;
    if (ld_fair_dtcm() && ld_fair_p() > LdFairTurnTimeout) begin
      idscp_dv_report::error("top", $sformatf(
                             "ld_fair: replay loop bound %0d over TcmTurnTimeout at limit %0d",
                             ld_fair_p(),
                             ld_fair_limit
                             ));
    end
    ld_fair_sub_write(FairHrcBase + 32'h4, LdFairBootPc);
    for (int unsigned h = 1; h < NumHarts; h++) begin
      ld_fair_sub_write(FairHrcBase + 32'(16 * h) + 32'h4, FairCode + FairStride * h);
    end
    for (int unsigned h = 0; h < NumHarts; h++) begin
      ld_fair_sub_write(FairHrcBase + 32'(16 * h), 32'h0000_0002);
    end
    ld_fair_start    = cycle;
    ld_fair_released = 1'b1;
    idscp_dv_report::info("top", $sformatf(
                          {
                            "ld_fair: %s, limit %0d, %0d nops, harts released at cycle %0d; ",
                            "window %0d to %0d"
                          },
                          ld_fair_dtcm() ? "DTCM" : "ITCM",
                          ld_fair_limit,
                          ld_fair_nops,
                          cycle,
                          cycle + LdFairSkip,
                          cycle + LdFairSkip + LdFairWindow
                          ));
    while (cycle < ld_fair_start + LdFairSkip + LdFairWindow) @(posedge clk_core);
    end_cycle = cycle;
    exit_word = 32'h1;
    ended     = 1'b1;
  end
end

// Each hart's stores to its own word (consecutive values, counted in the window) and hart 0's
// loads (the image's word).
always @(posedge clk_core) begin
  if (running && ld_fair_test() && cmp_tr.valid && !cmp_tr.trap) begin
    int unsigned h;
    h = int'(cmp_hart);
    if (h < NumHarts && is_store(cmp_tr) && cmp_tr.mem_addr == FairWord + 32'(4 * h)) begin
      if (cmp_tr.mem_wdata != ld_fair_last[h] + 32'd1) begin
        ld_fair_bad++;
        idscp_dv_report::error(
            "top", $sformatf(
            "ld_fair: hart %0d stored %08h after %08h", h, cmp_tr.mem_wdata, ld_fair_last[h]));
      end
      ld_fair_last[h] = cmp_tr.mem_wdata;
      if (ld_fair_released && cycle >= ld_fair_start + LdFairSkip &&
          cycle < ld_fair_start + LdFairSkip + LdFairWindow) begin
        ld_fair_count[h]++;
      end
    end
    if (h == 0 && cmp_tr.pc == LdFairCode) begin
      ld_fair_loads++;
      if (!cmp_tr.mem_valid || cmp_tr.mem_we || cmp_tr.mem_addr != ld_fair_word() ||
          !cmp_tr.rd_we || cmp_tr.rd != RegT0 || cmp_tr.rd_wdata != ld_fair_value()) begin
        ld_fair_bad++;
        idscp_dv_report::error("top", $sformatf(
                               "ld_fair: hart 0 load at %08h: address %08h, x%0d = %08h",
                               cmp_tr.pc,
                               cmp_tr.mem_addr,
                               cmp_tr.rd,
                               cmp_tr.rd_wdata
                               ));
      end
    end
  end
end

function automatic void ld_fair_end_checks();
  if (!ld_fair_test()) return;
  for (int unsigned h = 0; h < NumHarts; h++) begin
    int unsigned min_iter;
    min_iter = ld_fair_min_iter(h);
    checks++;
    // A minimum of 0 would check nothing: it fails too.
    if (ld_fair_count[h] < min_iter || min_iter == 0) begin
      idscp_dv_report::error("top", $sformatf(
                             {
                               "ld_fair: hart %0d made %0d iterations in %0d cycles, ",
                               "at least %0d expected (limit %0d, %0d nops)"
                             },
                             h,
                             ld_fair_count[h],
                             LdFairWindow,
                             min_iter,
                             ld_fair_limit,
                             ld_fair_nops
                             ));
    end else begin
      idscp_dv_report::info("top", $sformatf(
                            {
                              "ld_fair: hart %0d made %0d iterations in %0d cycles ",
                              "(at least %0d; limit %0d, %0d nops)"
                            },
                            h,
                            ld_fair_count[h],
                            LdFairWindow,
                            min_iter,
                            ld_fair_limit,
                            ld_fair_nops
                            ));
    end
  end
  checks++;
  if (ld_fair_bad != 0 || ld_fair_sub_bad != 0 || !ld_fair_released || ld_fair_loads == 0) begin
    idscp_dv_report::error("top", $sformatf(
                           {
                             "ld_fair: %0d wrong stores or loads, %0d failed subordinate ",
                             "accesses, %0d loads, released %0d"
                           },
                           ld_fair_bad,
                           ld_fair_sub_bad,
                           ld_fair_loads,
                           ld_fair_released
                           ));
  end
endfunction
