// Top-level testbench, included in module tb_top: checks of the multi-hart directed tests
// (programs dv/tests/cases/top_one_irq_*, top_hart_ctl_*), from the retirement records and the
// hart run controller's outputs to the compute core (read-only probes). mh_end_checks() runs
// at the end of every test and checks only the tests this file names.
// - top_one_irq: exactly one interrupt record, cause 0x8000_0003 (machine software), on the
//   last compute hart and none on the others; every other hart that had not yet reported
//   retired instructions between the rise of the target's msip line at the compute core and
//   MhRunWindow cycles after the interrupt record. The retirement comparison checks that the
//   interrupt was enabled and pending when taken and that no other hart's stream changed.
// - top_hart_ctl: fetch_en of compute hart 0 falls exactly three times; from 100 cycles after
//   each fall until it rises, hart 0 retires nothing while another hart retires; the last
//   hart is released from reset exactly twice (the start and the reset by HART_CTRL.RST), and
//   its first record after each release is at the compute image's entry 0x8000_0000.

localparam logic [31:0] MhEntry = 32'h8000_0000;
localparam longint unsigned MhDrainCycles = 100;
localparam longint unsigned MhRunWindow = 100;

int unsigned            mh_irq_records                [NumHarts];
logic            [31:0] mh_irq_cause                  [NumHarts];
bit                     mh_msip_q = 1'b0;
bit                     mh_irq_raised = 1'b0;
bit                     mh_irq_taken = 1'b0;
longint unsigned        mh_irq_cycle = 0;
bit                     mh_window_done = 1'b0;
longint unsigned        mh_base                       [NumHarts];
longint unsigned        mh_retired                    [NumHarts];
int unsigned            mh_others_min = 32'hFFFF_FFFF;
int unsigned            mh_fetch_falls = 0;
bit                     mh_fetch_q = 1'b0;
longint unsigned        mh_fetch_fall_cycle = 0;
bit                     mh_paused_bad = 1'b0;
longint unsigned        mh_pause_base                 [NumHarts];
int unsigned            mh_pause_others_bad = 0;
int unsigned            mh_releases = 0;
bit                     mh_rst_q = 1'b1;
bit                     mh_first_due = 1'b0;
int unsigned            mh_first_bad = 0;

function automatic bit mh_test(string n);
  return test_name == n;
endfunction

always @(posedge clk_core) begin
  if (running && (mh_test("top_one_irq") || mh_test("top_hart_ctl"))) begin
    int unsigned t;
    t = NumHarts - 1;
    if (cmp_tr.valid) begin
      int unsigned h;
      h = int'(cmp_hart);
      mh_retired[h]++;
      if (cmp_tr.trap && cmp_tr.cause[31]) begin
        mh_irq_records[h]++;
        mh_irq_cause[h] = cmp_tr.cause;
        if (h == t && mh_irq_raised && !mh_irq_taken) begin
          mh_irq_taken = 1'b1;
          mh_irq_cycle = cycle;
        end
      end
      if (h == t && mh_first_due) begin
        mh_first_due = 1'b0;
        if (cmp_tr.pc != MhEntry) mh_first_bad++;
      end
    end
    // top_one_irq: the other harts' retirements from the raise to MhRunWindow cycles after
    // the interrupt record.
    if (mh_irq_taken && !mh_window_done && cycle == mh_irq_cycle + MhRunWindow) begin
      mh_window_done = 1'b1;
      for (int unsigned o = 0; o < NumHarts; o++) begin
        if (o != t && !hart_reported[o] && 32'(mh_retired[o] - mh_base[o]) < mh_others_min)
          mh_others_min = 32'(mh_retired[o] - mh_base[o]);
      end
    end
    // top_one_irq: the target's software-interrupt line at the compute core.
    if (u_dut.cmp_irq[t].msip && !mh_msip_q && !mh_irq_raised) begin
      mh_irq_raised = 1'b1;
      for (int unsigned o = 0; o < NumHarts; o++) mh_base[o] = mh_retired[o];
    end
    mh_msip_q = u_dut.cmp_irq[t].msip;
    // top_hart_ctl: fetch pauses of hart 0 and releases of the last hart.
    if (!u_dut.hart_ctrl[0].fetch_en && mh_fetch_q) begin
      mh_fetch_falls++;
      mh_fetch_fall_cycle = cycle;
    end
    if (!u_dut.hart_ctrl[0].fetch_en && mh_fetch_falls != 0) begin
      if (cycle == mh_fetch_fall_cycle + MhDrainCycles) begin
        for (int unsigned o = 0; o < NumHarts; o++) mh_pause_base[o] = mh_retired[o];
      end
      if (cycle > mh_fetch_fall_cycle + MhDrainCycles && cmp_tr.valid && cmp_hart == '0) begin
        mh_paused_bad = 1'b1;
      end
    end
    if (u_dut.hart_ctrl[0].fetch_en && !mh_fetch_q && mh_fetch_falls != 0 && NumHarts > 1) begin
      bit any;
      any = 1'b0;
      for (int unsigned o = 1; o < NumHarts; o++) begin
        if (hart_reported[o] || mh_retired[o] != mh_pause_base[o]) any = 1'b1;
      end
      if (!any) mh_pause_others_bad++;
    end
    mh_fetch_q = u_dut.hart_ctrl[0].fetch_en;
    if (!u_dut.hart_ctrl[t].rst_req && mh_rst_q) begin
      mh_releases++;
      mh_first_due = 1'b1;
    end
    mh_rst_q = u_dut.hart_ctrl[t].rst_req;
  end
end

function automatic void mh_end_checks();
  int unsigned t = NumHarts - 1;
  if (mh_test("top_one_irq")) begin
    for (int unsigned h = 0; h < NumHarts; h++) begin
      checks++;
      if (mh_irq_records[h] != ((h == t) ? 1 : 0)) begin
        idscp_dv_report::error("top", $sformatf(
                               "one_irq: hart %0d took %0d interrupts, expected %0d",
                               h,
                               mh_irq_records[h],
                               (h == t) ? 1 : 0
                               ));
      end
    end
    checks++;
    if (!mh_irq_raised || mh_irq_cause[t] != 32'h8000_0003) begin
      idscp_dv_report::error("top", $sformatf(
                             "one_irq: raised %0d, cause %08h", mh_irq_raised, mh_irq_cause[t]));
    end
    checks++;
    if (NumHarts > 1 && mh_others_min == 0) begin
      idscp_dv_report::error(
          "top", "one_irq: another hart retired nothing from the raise to after the interrupt");
    end
    idscp_dv_report::info("top", $sformatf(
                          "one_irq: fewest retirements of another hart %0d", mh_others_min));
  end
  if (mh_test("top_hart_ctl")) begin
    checks++;
    if (mh_fetch_falls != 3) begin
      idscp_dv_report::error("top", $sformatf(
                             "hart_ctl: %0d fetch_en falls of hart 0, expected 3", mh_fetch_falls));
    end
    checks++;
    if (mh_paused_bad) idscp_dv_report::error("top", "hart_ctl: hart 0 retired while paused");
    checks++;
    if (mh_pause_others_bad != 0) begin
      idscp_dv_report::error("top", $sformatf(
                             "hart_ctl: no other hart retired in %0d pauses", mh_pause_others_bad));
    end
    checks++;
    if (mh_releases != 2 || mh_first_bad != 0) begin
      idscp_dv_report::error("top", $sformatf(
                             "hart_ctl: hart %0d released %0d times (expected 2), %0d %s",
                             t,
                             mh_releases,
                             mh_first_bad,
                             "first records not at the entry"
                             ));
    end
  end
endfunction
