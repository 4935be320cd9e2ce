// Register-file error tests of the compute-core testbench (included in tb_cmp_core).
//
// Upsets by testbench write, 200 cycles after hart 0 wrote x10 = 5 (inside its program's loop),
// on hart 0 only (the compute pipeline specification, "Register files"):
// * cmp_rf_parity, cmp_rf_parity_one_hart (program cmp_rf_parity): the parity bit of x10 is
//   inverted; the next read must stop hart 0 with one ErrSrcRegfile event naming x10;
// * cmp_rf_parity_both (cmp_rf_parity): x10 and x14, the two sources of one instruction: two
//   events, x14 (rs1) and then x10;
// * cmp_rf_store, cmp_rf_branch, cmp_rf_jalr, cmp_rf_div (programs cmp_rf_<kind>, x10 read as
//   store data, a branch rs2, a JALR base, a divisor): as cmp_rf_parity, one event naming x10;
//   the divider must serve the other harts afterwards (they finish);
// * cmp_rf_fwd (cmp_rf_fwd, a hart alone): x10 is read only through forwarding from the
//   instruction just before; the stored x10 is given a wrong parity bit at every falling edge
//   for 300 cycles, and no event may come (a forwarded value is not checked);
// * cmp_rf_valid, cmp_rf_valid2 (cmp_rf_parity): the register file's valid bit of x10 is
//   inverted in the first (the one that selects the word) or in the second copy: the whole
//   valid vector of that copy of hart 0's register file is written once with that one bit
//   changed, as an upset of one flop would change it. The copies disagree, which must be
//   reported as a parity error of the next read (one event naming x10), as for a data bit;
// For every stopped hart the testbench checks that no load-store request leaves it from its
// marked instruction on and no fetch request from the cycle of the event on (tb_cmp_core).
// Every upset is marked for the scrubber checks (tb_cmp_rf_scrub_check.svh): the background
// scrubber may report the upset register once (requester SrcScrub) before or after the read's
// stop; it may report x10 of cmp_rf_fwd once per corrupted value (the loop rewrites x10 and
// the testbench corrupts it again), and the hart must still finish with no stop event.
//
// +test=cmp_rf_inject (program cmp_rf_parity): register-file error injection through inj_i as
// the error management unit drives it (arm held until inj_done). Hart 0 is armed inside the
// program's loop with bit_a = 5: its next register write must store the word with data bit 5
// inverted (read back through the register file's array), inj_done must pulse once, the cycle
// after that write, and the parity check must stop hart 0 with an ErrSrcRegfile event naming
// that register when it is next read (every register the loop writes is read before it is
// written again), while the other harts finish. Hart 1 is armed with bit_a = 40, past the
// 33-bit word: its write is stored unchanged, inj_done still pulses once, and the hart runs to
// its end with every commit checked by the model.

localparam int unsigned RfFwdCycles = 300;

int unsigned rf_fwd_corrupted;  // cycles in which the stored x10 had a wrong parity bit

// The stored word {parity, data} of register r (1 to 31) of hart 0 or 1: word r / 2 of the
// even bank (r even) or of the odd bank (r odd).
function automatic logic [32:0] rf_word(int unsigned h, int unsigned r);
  if (h == 0) begin
    return r[0] ? u_dut.u_pipeline.u_harts.gen_hart[0].u_regfile.u_odd.mem_q[r>>1] :
                  u_dut.u_pipeline.u_harts.gen_hart[0].u_regfile.u_even.mem_q[r>>1];
  end
  return r[0] ? u_dut.u_pipeline.u_harts.gen_hart[1%NumHarts].u_regfile.u_odd.mem_q[r>>1] :
                u_dut.u_pipeline.u_harts.gen_hart[1%NumHarts].u_regfile.u_even.mem_q[r>>1];
endfunction

// Hart 0's stored x10 ({parity, data}): word 5 of its register file's even bank.
function automatic logic [32:0] rf0_x10();
  return u_dut.u_pipeline.u_harts.gen_hart[0].u_regfile.u_even.mem_q[5];
endfunction

initial begin : rf_upset
  logic [32:0] v;
  string t;
  rf_fwd_corrupted = 0;
  void'($value$plusargs("test=%s", t));
  wait (rst_n);
  if (t inside {"cmp_rf_parity", "cmp_rf_parity_one_hart", "cmp_rf_parity_both", "cmp_rf_store",
                "cmp_rf_branch", "cmp_rf_jalr", "cmp_rf_div", "cmp_rf_valid", "cmp_rf_valid2",
                "cmp_rf_fwd"}) begin
    wait (x10_written);
    repeat (200) @(posedge clk);
    @(negedge clk);
    v = rf0_x10();
    unique case (t)
      "cmp_rf_fwd": begin
        // Every read of x10 in this window is forwarded; a wrong parity bit must stay unseen.
        repeat (RfFwdCycles) begin
          v = u_dut.u_pipeline.u_harts.gen_hart[0].u_regfile.u_even.mem_q[5];
          u_dut.u_pipeline.u_harts.gen_hart[0].u_regfile.u_even.mem_q[5] = {~^v[31:0], v[31:0]};
          rf_mark_upset(0, 10);
          rf_fwd_corrupted++;
          @(negedge clk);
        end
        $display("tb_cmp_core: cycle %0d: x10 of hart 0 held with a wrong parity bit for %0d %s",
                 cycle, rf_fwd_corrupted, "cycles");
      end
      "cmp_rf_valid", "cmp_rf_valid2": begin
        // x10 is word 5 of the even bank (registers 0, 2, ..., 30).
        logic [15:0] vv;
        logic [15:0] flip;
        flip = 16'(1) << 5;
        // An upset of one flop of the copy: the whole vector is written with one bit changed,
        // once, and then left to the design (the next cycle's copies are printed).
        if (t == "cmp_rf_valid") begin
          vv = u_dut.u_pipeline.u_harts.gen_hart[0].u_regfile.u_even.valid_q;
          u_dut.u_pipeline.u_harts.gen_hart[0].u_regfile.u_even.valid_q = vv ^ flip;
        end else begin
          vv = u_dut.u_pipeline.u_harts.gen_hart[0].u_regfile.u_even.valid2_q;
          u_dut.u_pipeline.u_harts.gen_hart[0].u_regfile.u_even.valid2_q = vv ^ flip;
        end
        parity_injected = 1'b1;
        rf_mark_upset(0, 10);
        $display("tb_cmp_core: cycle %0d: valid bit of hart 0 x10 inverted in copy %0d (%08h)",
                 cycle, (t == "cmp_rf_valid") ? 1 : 2, vv);
        @(negedge clk);
        $display("tb_cmp_core: cycle %0d: valid copies hart 0 %08h %08h, hart 1 %08h %08h", cycle,
                 u_dut.u_pipeline.u_harts.gen_hart[0].u_regfile.u_even.valid_q,
                 u_dut.u_pipeline.u_harts.gen_hart[0].u_regfile.u_even.valid2_q,
                 u_dut.u_pipeline.u_harts.gen_hart[1%NumHarts].u_regfile.u_even.valid_q,
                 u_dut.u_pipeline.u_harts.gen_hart[1%NumHarts].u_regfile.u_even.valid2_q);
      end
      default: begin
        u_dut.u_pipeline.u_harts.gen_hart[0].u_regfile.u_even.mem_q[5] = v ^ 33'h1_0000_0000;
        if (t == "cmp_rf_parity_both") begin
          // x14 is the other source of the only reader of x10; it names rs1, so it comes first.
          u_dut.u_pipeline.u_harts.gen_hart[0].u_regfile.u_even.mem_q[7] =
              u_dut.u_pipeline.u_harts.gen_hart[0].u_regfile.u_even.mem_q[7] ^ 33'h1_0000_0000;
          rf_expect_reg = 14;
          rf_expect_reg2 = 10;
          rf_mark_upset(0, 14);
        end
        rf_mark_upset(0, 10);
        parity_injected = 1'b1;
        $display("tb_cmp_core: cycle %0d: parity of hart 0 x10 inverted (%09h -> %09h)", cycle, v,
                 rf0_x10());
      end
    endcase
  end
end

// Checks of the upset tests beyond the event count (called at the end of the test).
function automatic string rf_verdict(string test_kind);
  if ((test_kind == "cmp_rf_fwd") && (rf_fwd_corrupted != RfFwdCycles)) begin
    return $sformatf("x10 corrupted in %0d cycles, expected %0d", rf_fwd_corrupted, RfFwdCycles);
  end
  return "";
endfunction

int unsigned inj_done_cnt[NumHarts];

task automatic test_rf_inject();
  int unsigned r;
  logic [32:0] word;
  logic [32:0] exp;
  // Inside the loop: 200 cycles after the program's write of x10.
  wait (x10_written);
  repeat (200) @(negedge clk);
  inj_drv[0] = '{arm: 1'b1, double_err: 1'b0, bit_a: 7'd5, bit_b: 7'd0};
  if (run_harts > 1) inj_drv[1] = '{arm: 1'b1, double_err: 1'b0, bit_a: 7'd40, bit_b: 7'd0};
  parity_injected = 1'b1;
  repeat (400) begin
    @(negedge clk);
    for (int h = 0; h < 2; h++) begin
      if ((h < run_harts) && inj_done[h]) begin
        inj_done_cnt[h]++;
        inj_drv[h].arm = 1'b0;
        r = last_wr_rd[h];
        if (last_wr_cycle[h] != cycle) begin
          sb.error($sformatf("hart %0d: inj_done without a register write in the cycle before", h));
        end
        exp = {^last_wr_val[h], last_wr_val[h]};
        if (h == 0) begin
          exp[5] = !exp[5];
          word = rf_word(0, r);
          rf_expect_reg = r;
          rf_mark_upset(0, r);
        end else begin
          word = rf_word(1, r);
        end
        if (word !== exp) begin
          sb.error($sformatf("hart %0d: x%0d stored %09h, expected %09h", h, r, word, exp));
        end
        $display("tb_cmp_core: cycle %0d: hart %0d injection done on x%0d", cycle, h, r);
      end
    end
  end
  for (int h = 0; h < 2; h++) begin
    if ((h < run_harts) && (inj_done_cnt[h] != 1)) begin
      sb.error($sformatf("hart %0d: %0d injection-done pulses, expected 1", h, inj_done_cnt[h]));
    end
  end
  dbg_checks_done = 1'b1;
endtask
