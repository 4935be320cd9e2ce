// +test=cmp_restart (included in tb_cmp_core): the last hart is quiesced and restarted three
// times (the third time from a debug halt) while the other harts run, as the hart run
// controller's restart sequence does it (its page, "Restart sequence"): quiesce_req until
// HART_STATUS.QUIESCED (issue stopped, nothing of the hart in the pipeline, the front end or
// the load-store unit), then rst_req for three cycles, in which the load-store model drops the
// hart's held results and reservation as hart_cancel would, then release with quiesce_req low
// at the boot pc. Expected from the specification: QUIESCED within 64 cycles (no stage after
// issue stalls, a fetch is answered in one cycle, the load-store model wakes a parked hart
// within 8), no retirement and no fetch of the hart while it is quiesced, the other harts
// retiring throughout, the hart no longer halted after its restart, and the restarted hart's
// commit stream equal to the reference model's from a reset at the boot pc (the scoreboard).

int unsigned restarts_done;

task automatic test_restart();
  int unsigned r;
  int unsigned n;
  int unsigned base[NumHarts];
  r = run_harts - 1;
  for (int k = 0; k < 3; k++) begin
    wait (retired_cnt[r] >= 200 * (k + 1));
    // The third restart is of a hart in debug halt: it is drained, so it quiesces at once,
    // and the reset ends the halt.
    if (k == 2) dbg_halt(r, 50);
    @(negedge clk);
    for (int h = 0; h < NumHarts; h++) base[h] = retired_cnt[h];
    hart_ctrl[r].quiesce_req = 1'b1;
    n = 0;
    while (!hart_status[r].quiesced && (n < 64)) begin
      @(negedge clk);
      n++;
    end
    if (!hart_status[r].quiesced) begin
      sb.error($sformatf("hart %0d: not quiesced 64 cycles after quiesce_req", r));
    end
    // Quiesced: nothing of the hart retires or is fetched any more.
    n = retired_cnt[r];
    fetch_seen[r] = 1'b0;
    repeat (100) @(negedge clk);
    if ((retired_cnt[r] != n) || fetch_seen[r]) begin
      sb.error($sformatf("hart %0d: retired or fetched while quiesced", r));
    end
    if (!hart_status[r].quiesced) sb.error($sformatf("hart %0d: QUIESCED fell", r));
    // Reset with the memory-side state of the hart dropped.
    hart_ctrl[r].rst_req = 1'b1;
    held_valid[r] = 1'b0;
    resv_valid[r] = 1'b0;
    cpx.cmp[r].reset(BootPc);
    repeat (3) @(negedge clk);
    hart_ctrl[r].rst_req     = 1'b0;
    hart_ctrl[r].quiesce_req = 1'b0;
    cpx.cmp[r].counters_from(cycle);
    @(negedge clk);
    if (dbg_rsp[r].halted) sb.error($sformatf("hart %0d still halted after its restart", r));
    restarts_done++;
    $display("tb_cmp_core: cycle %0d: hart %0d restarted (%0d)", cycle, r, restarts_done);
    for (int h = 0; h < run_harts; h++) begin
      if ((h != r) && !hart_done[h] && (retired_cnt[h] == base[h])) begin
        sb.error($sformatf("hart %0d retired nothing during the restart of hart %0d", h, r));
      end
    end
  end
endtask
