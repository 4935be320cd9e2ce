// Control-core testbench, included in module tb_ctrl_core: the fault injection of
// +test=ctrl_tmr_inject into the triplicated registers (control-core page, "Triplication and
// fault injection"). The targets are the control-core rows of the SEU campaign's table
// (tb_ctrl_tmr_targets.svh, generated): the three copies of every idscp_tmr_reg instance of the
// core, control state, CSRs, pipeline registers and register file alike.
// From cycle TmrStart after fetch enable, TmrRounds rounds each visit every instance once in a
// random order (the testbench's seed): one copy and one bit of it, both random, are inverted
// at a falling edge (force and release at once, so the copy holds the upset until the next
// rising edge and then loads its next state as usual), TmrGapMin to TmrGapMax cycles apart.
// Expected per upset, from the page: exactly one voter disagreement event (err_o with
// ErrSrcCtrlVoter and one tmr_mismatch_o pulse, two cycles after the disagreement) before the
// next upset, and the three copies of the instance equal again (scrubbed) when the next upset
// is made; at the end every instance's copies agree, the program's read of mtmrerr (made after
// the last upset) equals the number of upsets, and every retirement matched the model.

`include "tb_ctrl_tmr_targets.svh"

localparam int unsigned TmrRegs = TmrNumTargets / 3;
localparam int unsigned TmrRounds = 2;
localparam int unsigned TmrStart = 200;
localparam int unsigned TmrGapMin = 6;
localparam int unsigned TmrGapMax = 14;

int unsigned     tmr_upsets = 0;
string           tmr_error = "";
longint unsigned tmr_last_cycle = 0;
longint unsigned tmr_read_cycle = 0;

// Cycle of the program's mtmrerr read (csrr of 0x7C0), to check that it came after the upsets.
always @(posedge clk) begin
  if (rst_n && trace.valid && !trace.trap && trace.rd_we && (trace.insn[6:0] == 7'b1110011) &&
      (trace.insn[31:20] == 12'h7C0)) begin
    tmr_read_cycle = cycle;
  end
end

// True when the three copies of instance i hold the same value.
function automatic bit tmr_copies_agree(int unsigned i);
  return (tmr_read_target(3 * i) == tmr_read_target(3 * i + 1)) &&
      (tmr_read_target(3 * i) == tmr_read_target(3 * i + 2));
endfunction

function automatic void tmr_fail(string msg);
  if (tmr_error == "") tmr_error = msg;
endfunction

function automatic string tmr_verdict();
  if (tmr_error != "") return tmr_error;
  if (tmr_upsets != TmrRounds * TmrRegs) begin
    return $sformatf("%0d upsets made of %0d", tmr_upsets, TmrRounds * TmrRegs);
  end
  for (int unsigned i = 0; i < TmrRegs; i++) begin
    if (!tmr_copies_agree(i)) return $sformatf("copies of target %0d disagree at the end", 3 * i);
  end
  if (err_events != tmr_upsets) begin
    return $sformatf("%0d voter error events for %0d upsets", err_events, tmr_upsets);
  end
  if (mismatch_pulses != tmr_upsets) begin
    return $sformatf("%0d tmr_mismatch_o pulses for %0d upsets", mismatch_pulses, tmr_upsets);
  end
  if (!mtmrerr_seen) return "the program did not read mtmrerr";
  if (tmr_read_cycle <= tmr_last_cycle + 64'(TmrGapMin)) begin
    return $sformatf(
        "mtmrerr read at cycle %0d, before the last upset's event (cycle %0d)",
        tmr_read_cycle,
        tmr_last_cycle
    );
  end
  if (mtmrerr_read != tmr_upsets) begin
    return $sformatf("mtmrerr = %0d after %0d upsets", mtmrerr_read, tmr_upsets);
  end
  $display("ctrl_tmr_inject: %0d upsets over %0d registers, one event each, copies scrubbed",
           tmr_upsets, TmrRegs);
  return "";
endfunction

`ifndef TB_NO_TMR_INJECT
initial begin : inject
  automatic int unsigned order[$];
  wait (fetch_en);
  if (args.test == "ctrl_tmr_inject") begin
    repeat (TmrStart) @(posedge clk);
    for (int unsigned round = 0; round < TmrRounds; round++) begin
      order.delete();
      for (int unsigned i = 0; i < TmrRegs; i++) order.push_back(i);
      order.shuffle();
      foreach (order[k]) begin
        automatic int unsigned inst = order[k];
        automatic int unsigned idx = 3 * inst + $urandom_range(2);
        automatic int unsigned bit_idx = $urandom_range(tmr_width(idx) - 1);
        automatic int unsigned events0 = err_events;
        automatic int unsigned pulses0 = mismatch_pulses;
        automatic int unsigned gap = $urandom_range(TmrGapMax, TmrGapMin);
        automatic logic [TmrMaxWidth-1:0] prev_value;
        @(negedge clk);
        prev_value = tmr_read_target(idx);
        tmr_force_target(idx, bit_idx);
        tmr_release_target(idx);
        if (tmr_read_target(idx) != (prev_value ^ (TmrMaxWidth'(1) << bit_idx))) begin
          tmr_fail($sformatf("target %0d bit %0d: the upset did not take", idx, bit_idx));
        end
        tmr_upsets++;
        tmr_last_cycle = cycle;
        repeat (gap) @(posedge clk);
        if (err_events != events0 + 1 || mismatch_pulses != pulses0 + 1) begin
          tmr_fail($sformatf(
                   {
                     "target %0d bit %0d at cycle %0d: %0d voter events, %0d mismatch pulses ",
                     "(1 each expected)"
                   },
                   idx,
                   bit_idx,
                   tmr_last_cycle,
                   err_events - events0,
                   mismatch_pulses - pulses0
                   ));
        end
        if (!tmr_copies_agree(inst)) begin
          tmr_fail($sformatf(
                   "target %0d bit %0d at cycle %0d: copies still disagree %0d cycles later",
                   idx,
                   bit_idx,
                   tmr_last_cycle,
                   gap
                   ));
        end
      end
    end
  end
end
`endif
