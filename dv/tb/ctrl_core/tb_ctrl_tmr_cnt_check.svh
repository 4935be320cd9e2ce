// Control-core testbench, test ctrl_tmr_cnt (included in tb_ctrl_core): voter self-test
// injections requested by the program through the testbench injection register. By the
// specification each injection is one disagreement event: one err_o event, one
// tmr_mismatch_o pulse and one inj_done_o pulse each. The firmware-first interrupt is
// expected while mtmrthr (from the reference model) is nonzero and the events since the last
// write of mtmrerr (the program writes 0 only) reach it: thr_lines() gives that line to the
// scoreboard's interrupt legality check.

localparam int unsigned TmrExpInjections = 8;

int unsigned inj_base;
int unsigned inj_done_pulses;

always @(posedge clk) begin
  if (rst_n && inj_done) inj_done_pulses++;
end

function automatic idscp_irq_t thr_lines();
  idscp_irq_t lines;
  lines      = '0;
  lines.ferr = (cpx.ctrl.mtmrthr != 16'h0) && ((inj_requests - inj_base) >= cpx.ctrl.mtmrthr);
  return lines;
endfunction

// A CSR instruction that writes mtmrerr restarts the count of expected events.
function automatic void follow_tmr(idscp_trace_t rec);
  bit is_csr_write;
  if (rec.trap || (rec.insn[6:0] != 7'b1110011) || (rec.insn[31:20] != 12'h7C0)) return;
  is_csr_write = (rec.insn[13:12] == 2'b01) || (rec.insn[19:15] != 5'd0);
  if (is_csr_write) inj_base = inj_requests;
endfunction

function automatic string tmr_cnt_verdict();
  if (inj_requests != TmrExpInjections) begin
    return $sformatf("%0d injection requests, expected %0d", inj_requests, TmrExpInjections);
  end
  if (inj_done_pulses != inj_requests) begin
    return $sformatf("%0d inj_done_o pulses for %0d requests", inj_done_pulses, inj_requests);
  end
  if ((err_events != inj_requests) || (mismatch_pulses != inj_requests)) begin
    return $sformatf(
        "%0d err_o events, %0d tmr_mismatch_o pulses for %0d injections",
        err_events,
        mismatch_pulses,
        inj_requests
    );
  end
  return "";
endfunction
