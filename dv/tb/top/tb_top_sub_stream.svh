// Top-level testbench, included in module tb_top after tb_top_ld_fair.svh (whose encoders,
// ld_fair_put and LdFair* constants it shares, with top_itcm_fair's Fair* addresses):
// top_itcm_sub_stream, compute hart 0 with its code and its load in the ITCM while the SoC
// reads the ITCM over the AXI4 subordinate in every cycle. The testbench writes the TCM image
// (no program files): hart 0 at FairCode sets s1 to its DTCM counter FairWord, s2 to 0 and t3
// to LdFairItcmWord (holding LdFairItcmValue), then runs `loop: lw t0, 0(t3); addi s2, s2, 1;
// sw s2, 0(s1); j loop` at SubStreamLoop; with +sub_stream_harts harts 1 and up run
// top_itcm_fair's ITCM loop on FairWord + 4 h (else they stay in reset); the control core's
// `j .` is at ITCM address 0, and a pattern fills the stream region. After the boot load the
// control core is released unless +sub_stream_no_ctrl holds ctrl_fetch_en_i low; the requester
// agent writes TCM_STARVE_LIMIT (+sub_stream_limit=<L>, default the reset value), reads it back
// and releases the running harts (HART_BOOT_PC, HART_CTRL = FETCH_EN). The stream then runs
// until the window ends: 16-beat INCR reads of 32-bit beats (ARLEN 15, ARSIZE 2, AxPROT 0, one
// ID) at SubStreamBase + 0x40 k, a new AR whenever fewer than three bursts are outstanding, no
// valid gaps, RREADY high; then the running harts are quiesced and the bursts drain. Each
// running hart's iterations in the LdFairWindow cycles from LdFairSkip cycles after the release
// must reach sub_stream_min_iter(). The retirement comparison is off (+no_retire_cmp).

// Checks. Every beat's data is the image's word (the pattern) and its response OKAY, with RLAST on
// the sixteenth beat only; the stream must drain, so that at least the bursts outstanding at the
// window's end are checked (see the last paragraph below). The subordinate's TCM port requests the
// ITCM in every cycle of the window (AXI4 subordinate page, "Timing": one beat per cycle, the next
// burst loaded as the last beat issues, R credits that do not stall while RREADY is high). From the
// retirement records: each running hart's stores to its counter carry the one before plus 1 (the
// first 1), each load of hart 0 returns LdFairItcmValue, a hart left in reset retires nothing, and
// each running hart's stores in the window reach the least progress below.
//
// Least progress. N = NumHarts, L = TCM_STARVE_LIMIT (0 taken as 1). E = E' = 0 in every bound:
// no error is injected, the zero fill and the boot load leave only code words, so no corrected
// word is written back; nothing writes the ITCM in the window (no busy cycle, nothing for the
// read-modify-write hold). The TCM scrubbers are off (SCRUB_CTRL.EN resets to 0); their
// holdings are kept in the bounds anyway.
// * ITCM requesters (TCM page, "Arbitration"): the fixed group requests in every cycle, since
//   the subordinate presents a beat in every cycle (checked, above), beside the control core's
//   fetches when it runs; cmp_d carries only hart 0's load (no other hart accesses ITCM data, so
//   hart 0 is always the ITCM's turn hart: load-store unit page, "TCM turn", and a lost turn
//   only empties the mask, so its next request is presented anyway); cmp_if carries the running
//   harts' fetches. With a fixed request in every cycle a compute request is granted only as
//   the holder or in the holder's place.
// * cmp_if presented in every cycle waits at most W = L + R' + 4 + E with R' at most two
//   holdings (the scrubber's and cmp_d's), each at most 4 + E as an obstacle: W = L + 12 (the
//   instruction cache page's L + 12 + 3 E). While cmp_d holds and does not request, cmp_if is
//   granted in its place within 2 + E cycles of its presentation, 3 + E for the first of the
//   holding: Wh = 3 for every one.
// * A hart's fetch (instruction cache page, "ITCM bypass"): answered hit = 0, woken at the
//   latest 2 + N W cycles after its request (at most N - 1 other entries before it, each taken
//   within W of being the head), requested again within N + 1 cycles (round-robin thread
//   select, one cycle in which the cache refuses requests) and answered one cycle later:
//   answered within F = 2 + N W + N + 2 cycles of its request, within Fh = 2 + N Wh + N + 2
//   while cmp_d holds. A fetch word is at the head of the hart's fetch buffer within
//   Fw = N + F + 2 cycles of the cycle the hart could first request it (N cycles to the
//   request, aligned in the cycle after the answer, at the head in the next: compute front end
//   page, "Pipeline", latencies; tb_top_ld_fair.svh's F0 with an ITCM fetch for the hit).
// * Hart 0's replay loop (load-store unit page, "TCM turn": P): the load refused in MEM in cycle
//   m is answered replay in m + 1 with the redirect to it and woken in m + 2 (load-store unit
//   page, "Wake reasons"; compute pipeline page, "Load-store interface"); the redirected hart
//   requests the load's word in m + 2 (compute front end page, "Thread select"), answered by
//   m + 1 + F, aligned and at the head by m + F + 3; the round-robin issue takes it within
//   N - 1 cycles and MEM is three cycles after issue: P = F + N + 5 while cmp_d does not hold
//   (the replayed fetch waits as a compute fetch), Ph = Fh + N + 5 while it holds (the fetch is
//   granted in its place; the fixed group does not enter it). The bound needs the loop while
//   cmp_d holds up to TcmRsvTimeout (64; else the holding times out): Ph is checked against it.
// * Hart 0's load (TCM page, "Arbitration"): granted within DI = (L + 2 + E) P + R cycles of its
//   first denied presentation, with P the longest time between two presentations (P, since
//   F >= Fh) and R = 8 + 2 E' = 8 in the ITCM. DTCM: only cmp_d requests it (no control-core data
//   access, no subordinate DTCM access), and every store is a full word (no busy bank), so each
//   store is granted at its first presentation.
// * Hart 0's iteration, from its load's first presentation: DI to its grant; the three younger
//   instructions then issue, each within one fetch word and one issue slot (Fw + N; they are in
//   two fetch words, the third covers the wrong-path word fetched after the jump); the jump,
//   resolved in EX two cycles after its issue if it was mispredicted, sends fetch back to the
//   loop (Fw), whose load reaches MEM N + 3 cycles after it is at the head:
//   I0 = DI + 4 Fw + 4 N + 5. Harts 1 and up: the same three instructions of top_itcm_fair's
//   loop and the jump's resolution, I = 3 (Fw + N) + 2.
// Every running hart must make at least LdFairWindow / I (I0 for hart 0) iterations in the
// window: the stores of consecutive iterations are at most I cycles apart.
// No bound of the specification covers the subordinate's own share of the ITCM while the
// control core fetches from it: the control core's fetch port goes before the subordinate in
// the fixed group, and the fixed group's turns after compute grants go to the highest fixed
// requester. So the stream's throughput is reported, not checked, and the bursts still open at
// the window's end are drained with the harts quiesced, within SubStreamDrainCycles (a limit
// of the run, not a bound of the specification).

localparam logic [31:0] SubStreamLoop = FairCode + 32'd20;
localparam logic [31:0] SubStreamBase = (Cfg.ItcmBytes >= 32'h4000) ? 32'h6000 : Cfg.ItcmBytes / 2;
localparam logic [31:0] SubStreamBytes = (Cfg.ItcmBytes >= 32'h4000) ? 32'h1000 : Cfg.ItcmBytes / 4;
localparam int unsigned SubStreamBeats = 16;
localparam int unsigned SubStreamBurstBytes = 4 * SubStreamBeats;
localparam int unsigned SubStreamOutstanding = 3;
localparam logic [7:0] SubStreamId = 8'h5;
localparam logic [31:0] SubStreamPattern = 32'h5A00_0000;
// The longest wait for the last bursts after the window (no bound of the specification: a
// limit of the testbench's run).
localparam int unsigned SubStreamDrainCycles = 20000;
// cmp_if's wait in the holder's place (TCM page, "Arbitration": 3 + E, E = 0).
localparam int unsigned SubStreamPlaceWait = 3;
// R in the ITCM (TCM page, "Arbitration": 8 + 2 E', E' = 0).
localparam int unsigned SubStreamRsvWait = 8;
// TcmRsvTimeout of the TCM page, "Arbitration".
localparam int unsigned SubStreamRsvTimeout = 64;

bit                     sub_stream_harts = 1'b0;
bit                     sub_stream_no_ctrl = 1'b0;
int unsigned            sub_stream_limit = Cfg.StarveLimitReset;
bit                     sub_stream_released = 1'b0;
bit                     sub_stream_on = 1'b0;
bit                     sub_stream_drained = 1'b0;
// The requester agent's outstanding limit outside the stream.
int unsigned            sub_stream_max_open = 0;
longint unsigned        sub_stream_start = 0;
int unsigned            sub_stream_count                        [NumHarts];
logic            [31:0] sub_stream_last                         [NumHarts];
int unsigned            sub_stream_idle_records                 [NumHarts];
int unsigned            sub_stream_loads = 0;
int unsigned            sub_stream_bad = 0;
int unsigned            sub_stream_sub_bad = 0;
int unsigned            sub_stream_bursts = 0;
int unsigned            sub_stream_window_beats = 0;
int unsigned            sub_stream_beat_bad = 0;
longint unsigned        sub_stream_req_cycles = 0;

function automatic bit sub_stream_test();
  return test_name == "top_itcm_sub_stream";
endfunction

// The control core is not released (read by the test sequence after the images are made).
function automatic bit sub_stream_ctrl_held();
  return sub_stream_test() && sub_stream_no_ctrl;
endfunction

function automatic bit sub_stream_runs(int unsigned h);
  return (h == 0) || sub_stream_harts;
endfunction

// The line's variant, for the log.
function automatic string sub_stream_variant();
  string ctrl;
  string harts;
  ctrl  = sub_stream_no_ctrl ? "held" : "at `j .`";
  harts = sub_stream_harts ? "all harts" : "hart 0 alone";
  return $sformatf("limit %0d, control core %s, %s", sub_stream_limit, ctrl, harts);
endfunction

function automatic logic [31:0] sub_stream_word(logic [31:0] addr);
  return SubStreamPattern | addr;
endfunction

// The TCM image: the control core's `j .`, hart 0's prologue and loop, the other harts'
// loops, the loaded word and the stream region's pattern.
function automatic void sub_stream_image(idscp_hex_image img);
  logic [31:0] pc;
  logic [31:0] word;
  logic [31:0] ld_word;
  void'($value$plusargs("sub_stream_limit=%d", sub_stream_limit));
  sub_stream_harts   = $test$plusargs("sub_stream_harts") != 0;
  sub_stream_no_ctrl = $test$plusargs("sub_stream_no_ctrl") != 0;
  ld_fair_put(img, 32'h0, rv_j(32'h0));  // j .
  // Hart 0.
  pc      = FairCode;
  word    = FairWord;
  ld_word = LdFairItcmWord;
  ld_fair_put(img, pc, rv_lui(RegS1, rv_hi(word)));
  ld_fair_put(img, pc + 4, rv_addi(RegS1, RegS1, word[11:0]));
  ld_fair_put(img, pc + 8, rv_addi(RegS2, 5'd0, 12'h0));  // li s2, 0
  ld_fair_put(img, pc + 12, rv_lui(RegT3, rv_hi(ld_word)));
  ld_fair_put(img, pc + 16, rv_addi(RegT3, RegT3, ld_word[11:0]));
  ld_fair_put(img, SubStreamLoop, rv_lw(RegT0, RegT3, 12'h0));  // loop: lw t0, 0(t3)
  ld_fair_put(img, SubStreamLoop + 4, rv_addi(RegS2, RegS2, 12'h1));  // addi s2, s2, 1
  ld_fair_put(img, SubStreamLoop + 8, rv_store(3'b010, RegS2, RegS1, 12'h0));  // sw s2, 0(s1)
  ld_fair_put(img, SubStreamLoop + 12, rv_j(32'hFFFF_FFF4));  // j loop
  // Harts 1 and up: top_itcm_fair's ITCM loop.
  for (int unsigned h = 1; h < NumHarts; h++) begin
    pc   = FairCode + FairStride * h;
    word = FairWord + 32'(4 * h);
    ld_fair_put(img, pc, rv_lui(RegS1, rv_hi(word)));
    ld_fair_put(img, pc + 4, rv_addi(RegS1, RegS1, word[11:0]));
    ld_fair_put(img, pc + 8, rv_addi(RegS2, 5'd0, 12'h0));  // li s2, 0
    ld_fair_put(img, pc + 12, rv_addi(RegS2, RegS2, 12'h1));  // loop: addi s2, s2, 1
    ld_fair_put(img, pc + 16, rv_store(3'b010, RegS2, RegS1, 12'h0));  // sw s2, 0(s1)
    ld_fair_put(img, pc + 20, rv_j(32'hFFFF_FFF8));  // j loop
  end
  ld_fair_put(img, ld_word, LdFairItcmValue);
  // The stream region holds nothing else of the image.
  for (longint unsigned a = 64'(SubStreamBase); a < 64'(SubStreamBase + SubStreamBytes); a++) begin
    if (img.bytes.exists(a) != 0) begin
      idscp_dv_report::error("top", $sformatf("sub_stream: image byte %08h in the stream region", a
                             ));
      break;
    end
  end
  for (logic [31:0] a = SubStreamBase; a < SubStreamBase + SubStreamBytes; a += 4) begin
    ld_fair_put(img, a, sub_stream_word(a));
  end
endfunction

// The bounds of the header, for the limit in use.
function automatic int unsigned sub_stream_l();
  return (sub_stream_limit == 0) ? 1 : sub_stream_limit;
endfunction

function automatic int unsigned sub_stream_w();
  return sub_stream_l() + 12;
endfunction

function automatic int unsigned sub_stream_f();
  return 2 + NumHarts * sub_stream_w() + NumHarts + 2;
endfunction

function automatic int unsigned sub_stream_fh();
  return 2 + NumHarts * SubStreamPlaceWait + NumHarts + 2;
endfunction

function automatic int unsigned sub_stream_fw();
  return NumHarts + sub_stream_f() + 2;
endfunction

function automatic int unsigned sub_stream_p();
  return sub_stream_f() + NumHarts + 5;
endfunction

function automatic int unsigned sub_stream_ph();
  return sub_stream_fh() + NumHarts + 5;
endfunction

function automatic int unsigned sub_stream_di();
  int unsigned p;
  p = (sub_stream_p() > sub_stream_ph()) ? sub_stream_p() : sub_stream_ph();
  return (sub_stream_l() + 2) * p + SubStreamRsvWait;
endfunction

function automatic int unsigned sub_stream_iter_max(int unsigned h);
  if (h == 0) return sub_stream_di() + 4 * sub_stream_fw() + 4 * NumHarts + 5;
  return 3 * (sub_stream_fw() + NumHarts) + 2;
endfunction

function automatic int unsigned sub_stream_min_iter(int unsigned h);
  return int'(LdFairWindow) / sub_stream_iter_max(h);
endfunction

task automatic sub_stream_sub_write(logic [31:0] addr, logic [31:0] data);
  bit [1:0] resp;
  sub_agent.write_word(64'(addr), 64'(data), 8'h0F, resp);
  checks++;
  if (resp != 2'b00) begin
    sub_stream_sub_bad++;
    idscp_dv_report::error("top", $sformatf(
                           "sub_stream: subordinate write %08h answered %0d", addr, resp));
  end
endtask

task automatic sub_stream_sub_check(logic [31:0] addr, logic [31:0] expected);
  bit [63:0] data;
  bit [ 1:0] resp;
  sub_agent.read_word(64'(addr), data, resp);
  checks++;
  if (resp != 2'b00 || data[31:0] != expected) begin
    sub_stream_sub_bad++;
    idscp_dv_report::error("top", $sformatf(
                           {
                             "sub_stream: subordinate read %08h gave %08h (response %0d), ",
                             "expected %08h"
                           },
                           addr,
                           data[31:0],
                           resp,
                           expected
                           ));
  end
endtask

// The word the image holds at a TCM address (zero where it holds nothing).
function automatic logic [31:0] sub_stream_expected(logic [31:0] addr);
  logic [31:0] w;
  for (int unsigned b = 0; b < 4; b++) begin
    longint unsigned a;
    a = 64'(addr) + 64'(b);
    w[8*b+:8] = (tcm_image_g.bytes.exists(a) != 0) ? tcm_image_g.bytes[a] : 8'h00;
  end
  return w;
endfunction

// One finished burst: every beat against the image, every response OKAY, RLAST on the last.
function automatic void sub_stream_check_burst(idscp_axi_txn t);
  int unsigned bad;
  bad = 0;
  checks++;
  if (t.aborted || t.data.size() != SubStreamBeats || t.resp.size() != SubStreamBeats) begin
    bad++;
    idscp_dv_report::error("top", $sformatf(
                           "sub_stream: burst at %08h ended with %0d beats (aborted %0d)",
                           t.addr,
                           t.data.size(),
                           t.aborted
                           ));
  end else begin
    for (int unsigned i = 0; i < SubStreamBeats; i++) begin
      logic [31:0] addr;
      logic [31:0] expected;
      addr     = 32'(t.addr) + 32'(4 * i);
      expected = sub_stream_expected(addr);
      if (t.data[i][31:0] != expected || t.resp[i] != 2'b00 ||
          t.last[i] != (i == SubStreamBeats - 1)) begin
        bad++;
        idscp_dv_report::error("top", $sformatf(
                               {
                                 "sub_stream: beat %0d of %08h: %08h, response %0d, last %0d; ",
                                 "expected %08h"
                               },
                               i,
                               addr,
                               t.data[i][31:0],
                               t.resp[i],
                               t.last[i],
                               expected
                               ));
      end
    end
  end
  if (bad != 0) sub_stream_beat_bad++;
  sub_stream_bursts++;
endfunction

// The stream: the next burst waits in the driver's mailbox while the stream is on, so the
// driver issues a new AR in the cycle after fewer than SubStreamOutstanding are outstanding.
task automatic sub_stream_run();
  idscp_axi_txn open_q[$];
  int unsigned  k;
  k                             = 0;
  sub_stream_max_open           = sub_agent.cfg.max_outstanding;
  sub_agent.cfg.max_outstanding = SubStreamOutstanding;
  sub_agent.cfg.ar_valid_pct    = 100;
  sub_agent.cfg.r_ready_pct     = 100;
  while (sub_stream_on || open_q.size() != 0) begin
    if (sub_stream_on && sub_agent.driver.seq_mbx.num() == 0) begin
      idscp_axi_txn t;
      t          = new();
      t.is_write = 1'b0;
      t.id       = SubStreamId;
      t.addr     = 64'(SubStreamBase + 32'(SubStreamBurstBytes * k));
      t.len      = 8'(SubStreamBeats - 1);
      t.size     = 3'd2;
      t.burst    = 2'b01;
      t.prot     = 3'b000;
      t.done     = 1'b0;
      void'(sub_agent.driver.seq_mbx.try_put(t));
      open_q.push_back(t);
      k = (k + 1) % (SubStreamBytes / SubStreamBurstBytes);
    end
    while (open_q.size() != 0 && open_q[0].done) begin
      sub_stream_check_burst(open_q.pop_front());
    end
    @(posedge clk_core);
  end
  sub_stream_drained = 1'b1;
endtask

// Configuration and release of the harts after the boot load, the stream, the window.
initial begin
  for (int unsigned h = 0; h < NumHarts; h++) begin
    sub_stream_count[h]        = 0;
    sub_stream_last[h]         = '0;
    sub_stream_idle_records[h] = 0;
  end
  // The test name is read after time 0: it is known once the sequence is running.
  wait (running);
  wait (boot_loaded);
  if (sub_stream_test()) begin
    sub_stream_sub_write(LdFairSysctrlBase + LdFairStarveOff, 32'(sub_stream_limit));
    sub_stream_sub_check(LdFairSysctrlBase + LdFairStarveOff, 32'(sub_stream_limit));
    for (int unsigned h = 0; h < NumHarts; h++) begin
      if (sub_stream_runs(h)) begin
        sub_stream_sub_write(FairHrcBase + 32'(16 * h) + 32'h4, FairCode + FairStride * h);
      end
    end
    for (int unsigned h = 0; h < NumHarts; h++) begin
      if (sub_stream_runs(h)) sub_stream_sub_write(FairHrcBase + 32'(16 * h), 32'h0000_0002);
    end
    sub_stream_start    = cycle;
    sub_stream_released = 1'b1;
    sub_stream_on       = 1'b1;
    fork
      sub_stream_run();
    join_none
    idscp_dv_report::info("top", $sformatf(
                          "sub_stream: %s; harts released at cycle %0d; window %0d to %0d",
                          sub_stream_variant(),
                          cycle,
                          cycle + LdFairSkip,
                          cycle + LdFairSkip + LdFairWindow
                          ));
    while (cycle < sub_stream_start + LdFairSkip + LdFairWindow) @(posedge clk_core);
    // The end of the stream: no new burst; the agent's limit goes back to its own (the two
    // bursts queued behind the three open ones and the writes below fit in it), the running
    // harts are quiesced (HART_CTRL = FETCH_EN | QUIESCE, register writes that the write engine
    // makes while reads wait), so that the last bursts meet at most the control core's fetches,
    // then they drain.
    sub_stream_on                 = 1'b0;
    sub_agent.cfg.max_outstanding = sub_stream_max_open;
    for (int unsigned h = 0; h < NumHarts; h++) begin
      if (sub_stream_runs(h)) sub_stream_sub_write(FairHrcBase + 32'(16 * h), 32'h0000_0006);
    end
    for (int i = 0; i < SubStreamDrainCycles && !sub_stream_drained; i++) @(posedge clk_core);
    idscp_dv_report::info("top", $sformatf(
                          "sub_stream: window over at cycle %0d, stream drained %0d at cycle %0d",
                          sub_stream_start + LdFairSkip + LdFairWindow,
                          sub_stream_drained,
                          cycle
                          ));
    end_cycle = cycle;
    exit_word = 32'h1;
    ended     = 1'b1;
  end
end

function automatic bit sub_stream_in_window();
  return sub_stream_released && cycle >= sub_stream_start + LdFairSkip &&
      cycle < sub_stream_start + LdFairSkip + LdFairWindow;
endfunction

// The subordinate's requests to the ITCM (its TCM port, a read-only probe) in the window, and
// the beats it returns there.
always @(posedge clk_core) begin
  if (running && sub_stream_test() && sub_stream_in_window()) begin
    if (u_dut.tcm_sub_req_valid && u_dut.tcm_sub_req.addr < ItcmBase + Cfg.ItcmBytes) begin
      sub_stream_req_cycles++;
    end
    if (s_if.r_valid && s_if.r_ready) sub_stream_window_beats++;
  end
end

// Each running hart's stores to its own word (consecutive values, counted in the window), hart
// 0's loads (the image's word), and no record of a hart left in reset.
always @(posedge clk_core) begin
  if (running && sub_stream_test() && cmp_tr.valid) begin
    int unsigned h;
    h = int'(cmp_hart);
    if (h < NumHarts && !sub_stream_runs(h)) sub_stream_idle_records[h]++;
    if (h < NumHarts && is_store(cmp_tr) && cmp_tr.mem_addr == FairWord + 32'(4 * h)) begin
      if (cmp_tr.mem_wdata != sub_stream_last[h] + 32'd1) begin
        sub_stream_bad++;
        idscp_dv_report::error(
            "top", $sformatf(
            "sub_stream: hart %0d stored %08h after %08h", h, cmp_tr.mem_wdata, sub_stream_last[h]
            ));
      end
      sub_stream_last[h] = cmp_tr.mem_wdata;
      if (sub_stream_in_window()) sub_stream_count[h]++;
    end
    if (h == 0 && cmp_tr.pc == SubStreamLoop) begin
      sub_stream_loads++;
      if (cmp_tr.trap || !cmp_tr.mem_valid || cmp_tr.mem_we ||
          cmp_tr.mem_addr != LdFairItcmWord || !cmp_tr.rd_we || cmp_tr.rd != RegT0 ||
          cmp_tr.rd_wdata != LdFairItcmValue) begin
        sub_stream_bad++;
        idscp_dv_report::error("top", $sformatf(
                               {
                                 "sub_stream: hart 0 load at %08h: trap %0d, ",
                                 "address %08h, x%0d = %08h"
                               },
                               cmp_tr.pc,
                               cmp_tr.trap,
                               cmp_tr.mem_addr,
                               cmp_tr.rd,
                               cmp_tr.rd_wdata
                               ));
      end
    end
  end
end

function automatic void sub_stream_end_checks();
  string what;
  if (!sub_stream_test()) return;
  what = sub_stream_variant();
  // The holding's bound needs the replay loop within TcmRsvTimeout.
  checks++;
  if (sub_stream_ph() > SubStreamRsvTimeout) begin
    idscp_dv_report::error(
        "top", $sformatf(
        "sub_stream: replay loop bound %0d while holding over TcmRsvTimeout", sub_stream_ph()));
  end
  for (int unsigned h = 0; h < NumHarts; h++) begin
    int unsigned min_iter;
    checks++;
    if (!sub_stream_runs(h)) begin
      if (sub_stream_idle_records[h] != 0) begin
        idscp_dv_report::error("top", $sformatf(
                               "sub_stream: hart %0d, held in reset, retired %0d records",
                               h,
                               sub_stream_idle_records[h]
                               ));
      end
      continue;
    end
    min_iter = sub_stream_min_iter(h);
    // A minimum of 0 would check nothing: it fails too.
    if (sub_stream_count[h] < min_iter || min_iter == 0) begin
      idscp_dv_report::error("top", $sformatf(
                             {
                               "sub_stream: hart %0d made %0d iterations in %0d cycles, ",
                               "at least %0d expected (%s)"
                             },
                             h,
                             sub_stream_count[h],
                             LdFairWindow,
                             min_iter,
                             what
                             ));
    end else begin
      idscp_dv_report::info("top", $sformatf(
                            {
                              "sub_stream: hart %0d made %0d iterations in %0d cycles ",
                              "(at least %0d; %s)"
                            },
                            h,
                            sub_stream_count[h],
                            LdFairWindow,
                            min_iter,
                            what
                            ));
    end
  end
  // The stream: it ran and drained, every burst as the image, the fixed group requesting in
  // every cycle of the window.
  checks++;
  if (!sub_stream_drained || sub_stream_bursts == 0 || sub_stream_beat_bad != 0 ||
      sub_stream_req_cycles != LdFairWindow) begin
    idscp_dv_report::error("top", $sformatf(
                           {
                             "sub_stream: stream drained %0d, %0d bursts (%0d wrong), ITCM ",
                             "requested by the subordinate in %0d of %0d window cycles"
                           },
                           sub_stream_drained,
                           sub_stream_bursts,
                           sub_stream_beat_bad,
                           sub_stream_req_cycles,
                           LdFairWindow
                           ));
  end else begin
    idscp_dv_report::info("top", $sformatf(
                          {
                            "sub_stream: %0d bursts checked, %0d beats in the window, ITCM ",
                            "requested by the subordinate in all %0d window cycles"
                          },
                          sub_stream_bursts,
                          sub_stream_window_beats,
                          LdFairWindow
                          ));
  end
  checks++;
  if (sub_stream_bad != 0 || sub_stream_sub_bad != 0 || !sub_stream_released ||
      sub_stream_loads == 0) begin
    idscp_dv_report::error("top", $sformatf(
                           {
                             "sub_stream: %0d wrong stores or loads, %0d failed subordinate ",
                             "accesses, %0d loads, released %0d"
                           },
                           sub_stream_bad,
                           sub_stream_sub_bad,
                           sub_stream_loads,
                           sub_stream_released
                           ));
  end
endfunction
