// Top-level testbench, included in module tb_top: top_itcm_fair (and top_itcm_fair_dtcm,
// below), every compute hart fetching from the ITCM while the control core fetches from it
// too. The testbench writes the TCM image itself (no program files): the control core's `j .`
// at ITCM address 0, and for each hart h at FairCode + FairStride * h the loop
// `addi s2, s2, 1; sw s2, 0(s1); j loop` behind a prologue that sets s1 to the hart's own DTCM
// word (FairWord + 4 h) and s2 to 0. After the boot load and the control core's release, the
// requester agent writes each hart's HART_BOOT_PC and releases it (HART_CTRL = FETCH_EN) over
// the subordinate; TCM_STARVE_LIMIT keeps its reset value. From the retirement records: each
// of the hart's stores to its word must carry the value of the one before plus 1 (the first
// 1); the stores of each hart retired in the FairWindow cycles that start FairSkip cycles
// after the last release are counted, and every hart must reach FairMinIter, the least
// progress that the specification's bounds allow (below). The test ends after the window; the
// retirement comparison is off (+no_retire_cmp: the reference model does not see the
// subordinate's register writes).
//
// FairMinIter: W is the TCM subsystem's bound on a compute port request presented in every
// cycle (TCM page, "Arbitration"): W = L + 4 for cmp_if when no compute data request reads the
// ITCM and nothing writes it, as here (L = StarveLimitReset; E = 0: no error is injected and
// the zero fill leaves only code words, so no corrected word is written back). A fetch that
// the ITCM does not take is answered hit = 0 and woken at the latest 2 + NumHarts * W cycles
// after its request (instruction cache page, "ITCM bypass"); the front end requests it again
// within NumHarts + 1 cycles (round robin over the harts, one scrubber cycle of the cache), and
// it is answered one cycle later. One iteration takes two fetch words, and at most one more
// after a mispredicted jump; its three instructions take at most one issue slot in NumHarts
// cycles each. So an iteration takes at most 3 F + 3 NumHarts cycles,
// F = 2 + NumHarts * W + NumHarts + 2.
//
// top_itcm_fair_dtcm: the same with DTCM traffic. The control core runs
// `lui a0, %hi(DtcmBase); 1: sw zero, 64(a0); j 1b` (a word store to DTCM bank 0 in every
// loop), and each hart's loop loads its word back: `addi s2, s2, 1; sw s2, 0(s1);
// lw s3, 0(s1); j loop`. The ITCM is still neither read by cmp_d nor written: W = L + 4.
// Bound (TCM page, "Arbitration"; load-store unit page, "TCM turn"): a refused DTCM access is
// granted within NumHarts ((L + 2) P + R) cycles, R = 4 + E = 4 in a DTCM bank (the urgent
// scrubber's holding; full-word stores make no bank busy), P the turn hart's replay loop: the
// replay response one cycle after the presentation, the wake one cycle later, the re-fetch of
// the replayed instruction (F), the thread select (NumHarts) and the two stages to the memory
// stage: P = F + NumHarts + 4. The bound needs P up to TcmTurnTimeout (64, so that the turn is
// not lost between presentations): 64 in server-main, 36 in bringup-min. One iteration:
// 3 F + 4 NumHarts cycles of fetch and issue plus two DTCM accesses of at most
// D = NumHarts ((L + 2) P + 4) cycles each.

localparam logic [31:0] FairCode = (Cfg.ItcmBytes >= 32'h4000) ? 32'h2000 : Cfg.ItcmBytes / 4;
localparam logic [31:0] FairStride = (Cfg.ItcmBytes >= 32'h4000) ? 32'h800 : Cfg.ItcmBytes / 8;
localparam logic [31:0] FairWord = MboxBase + 32'h1A0;
localparam logic [31:0] FairHrcBase = 32'h0200_1000;
localparam longint unsigned FairSkip = 5000;
localparam longint unsigned FairWindow = 10000;
localparam int unsigned FairW = Cfg.StarveLimitReset + 4;
localparam int unsigned FairF = 2 + NumHarts * FairW + NumHarts + 2;
localparam int unsigned FairIterMax = 3 * FairF + 3 * NumHarts;
localparam int unsigned FairMinIter = int'(FairWindow) / FairIterMax;
localparam int unsigned FairP = FairF + NumHarts + 4;
localparam int unsigned FairD = NumHarts * ((Cfg.StarveLimitReset + 2) * FairP + 4);
localparam int unsigned FairIterMaxDtcm = 3 * FairF + 4 * NumHarts + 2 * FairD;
localparam int unsigned FairMinIterDtcm = int'(FairWindow) / FairIterMaxDtcm;

bit                     fair_released = 1'b0;
longint unsigned        fair_start = 0;
int unsigned            fair_count           [NumHarts];
logic            [31:0] fair_last            [NumHarts];
int unsigned            fair_bad = 0;
int unsigned            fair_sub_bad = 0;

function automatic bit fair_test();
  return (test_name == "top_itcm_fair") || (test_name == "top_itcm_fair_dtcm");
endfunction

function automatic bit fair_dtcm();
  return test_name == "top_itcm_fair_dtcm";
endfunction

function automatic void fair_put_word(idscp_hex_image img, logic [31:0] addr, logic [31:0] w);
  for (int unsigned b = 0; b < 4; b++) begin
    logic [31:0] a;
    a = addr + 32'(b);
    img.bytes[64'(a)] = w[8*b+:8];
  end
endfunction

// The TCM image: the control core's loop and every hart's prologue and loop.
function automatic void itcm_fair_image(idscp_hex_image img);
  if (fair_dtcm()) begin
    fair_put_word(img, 32'h0, {DtcmBase[31:12], 5'd10, 7'b0110111});  // lui a0, %hi(DtcmBase)
    fair_put_word(img, 32'h4, 32'h0400_2023 | (32'd10 << 15));  // 1: sw zero, 64(a0)
    fair_put_word(img, 32'h8, 32'hFFDF_F06F);  // j 1b
  end else begin
    fair_put_word(img, 32'h0, 32'h0000_006F);  // j .
  end
  for (int unsigned h = 0; h < NumHarts; h++) begin
    logic [31:0] pc;
    logic [31:0] word;
    logic [19:0] hi;
    logic [11:0] lo;
    pc   = FairCode + FairStride * h;
    word = FairWord + 32'(4 * h);
    hi   = 20'((word + 32'h800) >> 12);
    lo   = word[11:0];
    fair_put_word(img, pc, {hi, 5'd9, 7'b0110111});  // lui s1, %hi(word)
    fair_put_word(img, pc + 4, {lo, 5'd9, 3'b000, 5'd9, 7'b0010011});  // addi s1, s1, %lo(word)
    fair_put_word(img, pc + 8, 32'h0000_0913);  // li s2, 0
    fair_put_word(img, pc + 12, 32'h0019_0913);  // loop: addi s2, s2, 1
    fair_put_word(img, pc + 16, 32'h0124_A023);  // sw s2, 0(s1)
    if (fair_dtcm()) begin
      fair_put_word(img, pc + 20, 32'h0004_A983);  // lw s3, 0(s1)
      fair_put_word(img, pc + 24, 32'hFF5F_F06F);  // j loop
    end else begin
      fair_put_word(img, pc + 20, 32'hFF9F_F06F);  // j loop
    end
  end
endfunction

task automatic fair_sub_write(logic [31:0] addr, logic [31:0] data);
  bit [1:0] resp;
  sub_agent.write_word(64'(addr), 64'(data), 8'h0F, resp);
  checks++;
  if (resp != 2'b00) begin
    fair_sub_bad++;
    idscp_dv_report::error("top", $sformatf(
                           "top_itcm_fair: subordinate write %08h answered %0d", addr, resp));
  end
endtask

// Release of the harts once the control core fetches, then the window, then the end.
initial begin
  for (int unsigned h = 0; h < NumHarts; h++) begin
    fair_count[h] = 0;
    fair_last[h]  = '0;
  end
  // ctrl_fetch_en starts from a random value before the test sequence clears it at time 0, and
  // the test name is read after time 0: both are known once the sequence is running.
  wait (running);
  wait (ctrl_fetch_en === 1'b1);
  if (fair_test()) begin
    for (int unsigned h = 0; h < NumHarts; h++) begin
      fair_sub_write(FairHrcBase + 32'(16 * h) + 32'h4, FairCode + FairStride * h);
      fair_sub_write(FairHrcBase + 32'(16 * h), 32'h0000_0002);
    end
    fair_start    = cycle;
    fair_released = 1'b1;
    idscp_dv_report::info("top", $sformatf(
                          "top_itcm_fair: harts released at cycle %0d; window %0d to %0d",
                          cycle,
                          cycle + FairSkip,
                          cycle + FairSkip + FairWindow
                          ));
    while (cycle < fair_start + FairSkip + FairWindow) @(posedge clk_core);
    end_cycle = cycle;
    exit_word = 32'h1;
    ended     = 1'b1;
  end
end

// Each hart's stores to its own word: consecutive values, counted in the window.
always @(posedge clk_core) begin
  if (running && fair_test() && cmp_tr.valid && is_store(cmp_tr)) begin
    int unsigned h;
    h = int'(cmp_hart);
    if (h < NumHarts && cmp_tr.mem_addr == FairWord + 32'(4 * h)) begin
      if (cmp_tr.mem_wdata != fair_last[h] + 32'd1) begin
        fair_bad++;
        idscp_dv_report::error(
            "top", $sformatf(
            "top_itcm_fair: hart %0d stored %08h after %08h", h, cmp_tr.mem_wdata, fair_last[h]));
      end
      fair_last[h] = cmp_tr.mem_wdata;
      if (fair_released && cycle >= fair_start + FairSkip &&
          cycle < fair_start + FairSkip + FairWindow) begin
        fair_count[h]++;
      end
    end
  end
end

function automatic void itcm_fair_end_checks();
  int unsigned min_iter;
  if (!fair_test()) return;
  min_iter = fair_dtcm() ? FairMinIterDtcm : FairMinIter;
  // The DTCM bound holds only for a replay loop up to TcmTurnTimeout (64); a minimum of 0 would
  // check nothing.
  checks++;
  if ((fair_dtcm() && FairP > 64) || min_iter == 0) begin
    idscp_dv_report::error(
        "top", $sformatf(
        "top_itcm_fair: no bound to check (replay loop %0d, minimum %0d)", FairP, min_iter));
  end
  for (int unsigned h = 0; h < NumHarts; h++) begin
    checks++;
    if (fair_count[h] < min_iter) begin
      idscp_dv_report::error("top", $sformatf(
                             {
                               "top_itcm_fair: hart %0d made %0d iterations in %0d cycles, ",
                               "at least %0d expected"
                             },
                             h,
                             fair_count[h],
                             FairWindow,
                             min_iter
                             ));
    end else begin
      idscp_dv_report::info("top", $sformatf(
                            {
                              "top_itcm_fair: hart %0d made %0d iterations in %0d cycles ",
                              "(at least %0d)"
                            },
                            h,
                            fair_count[h],
                            FairWindow,
                            min_iter
                            ));
    end
  end
  checks++;
  if (fair_bad != 0 || fair_sub_bad != 0 || !fair_released) begin
    idscp_dv_report::error("top", $sformatf(
                           "top_itcm_fair: %0d wrong stores, %0d failed writes, released %0d",
                           fair_bad,
                           fair_sub_bad,
                           fair_released
                           ));
  end
endfunction
