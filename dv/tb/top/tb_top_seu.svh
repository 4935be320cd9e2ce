// Top-level testbench, included in module tb_top: single-event-upset injection for the SEU
// campaign (dv/scripts/seu_campaign.py, time-frame method) and its make-test sample.
// Plusargs: +seu_target=<index> +seu_bit=<bit> +seu_cycle=<cycle>: at that testbench cycle the
// target register of tb_top_seu_targets.svh (generated; index as in seu_targets.tsv) is
// captured, bit <bit> inverted and forced, and released at the next falling edge, so the flop
// holds the upset for one whole cycle and reloads on the next rising edge as usual.
// +seu_tcm_cycle=<cycle>: at that cycle one stored bit (bit 0 of the codeword) of the ITCM word
// holding the control core's last retired instruction is inverted in the RAM model, which the
// control core's next fetch of that word reads and the SECDED check logs.
// +seu_outcome_only: a control-core exit code other than 0 does not fail the test; the
// outcome of the upset is printed instead (a hang still fails through the watchdog).
// Probe (read-only): the error management unit's bank valid bits.
// End checks: an armed upset was injected and held its inverted bit for the whole cycle; an
// ITCM upset was followed by a new error record. Each injection prints one "SEU" line.

`include "tb_top_seu_targets.svh"

int                 seu_target = -1;
int unsigned        seu_bit = 0;
longint             seu_cycle = -1;
longint             seu_tcm_cycle = -1;
bit                 seu_outcome_only = 1'b0;
bit                 seu_done = 1'b0;
bit                 seu_held = 1'b0;
bit                 seu_tcm_done = 1'b0;
logic        [31:0] seu_tcm_banks = '0;
logic        [31:0] seu_ctrl_pc = '0;

initial begin
  void'($value$plusargs("seu_target=%d", seu_target));
  void'($value$plusargs("seu_bit=%d", seu_bit));
  void'($value$plusargs("seu_cycle=%d", seu_cycle));
  void'($value$plusargs("seu_tcm_cycle=%d", seu_tcm_cycle));
  seu_outcome_only = $test$plusargs("seu_outcome_only") != 0;
end

always @(posedge clk_core) begin
  if (running && ctrl_tr.valid && !ctrl_tr.trap) seu_ctrl_pc = ctrl_tr.pc;
end

// One upset of a flop: the value is captured after the rising edge has updated the register,
// forced with one bit inverted, and released at the falling edge; the register keeps the
// forced value until its next rising edge, which is checked just before that edge.
task automatic seu_inject();
  logic [SeuMaxWidth-1:0] orig_value;
  logic [SeuMaxWidth-1:0] upset;
  #100ps;
  orig_value = seu_read_target(int'(seu_target));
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

always @(posedge clk_core) begin
  if (running && !seu_done && seu_target >= 0 && longint'(cycle) >= seu_cycle) begin
    seu_done = 1'b1;
    fork
      seu_inject();
    join_none
  end
  if (running && !seu_tcm_done && seu_tcm_cycle >= 0 && longint'(cycle) >= seu_tcm_cycle) begin
    seu_tcm_done = 1'b1;
    fork
      seu_inject_tcm();
    join_none
  end
end

function automatic void seu_end_checks();
  logic [31:0] banks;
  if (seu_target >= 0) begin
    checks++;
    if (seu_target >= int'(SeuNumTargets)) begin
      idscp_dv_report::error("top", $sformatf("SEU target %0d is not in the table", seu_target));
    end else if (!seu_done) begin
      idscp_dv_report::error("top", $sformatf(
                             "SEU at cycle %0d not injected: the run ended first", seu_cycle));
    end else if (!seu_held) begin
      idscp_dv_report::error("top", "SEU: the register did not hold the inverted bit for a cycle");
    end else begin
      idscp_dv_report::info("top", "SEU: upset held for one cycle");
    end
    if (exit_word == 32'h1) begin
      idscp_dv_report::info("top", "SEU outcome: results unchanged");
    end else begin
      idscp_dv_report::info("top", $sformatf(
                            "SEU outcome: failure, control core exit code %0d", exit_word >> 1));
    end
  end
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
