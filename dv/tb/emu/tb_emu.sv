// Testbench of the error management unit (idscp_emu) against the reference model emu_model,
// written from doc/units/emu.rst. The environment emu_env drives every event input, the
// register target and the injection owners, and checks every response, ferr, the SoC outputs
// and the injection outputs in every cycle. server-main runs with 30 event inputs, bringup-min
// with 22 (the page's count).
// Tests (+test=<name>): emu_random (+cycles=<n>), emu_all_at_once, emu_storm (+cycles=<n>),
// emu_bank_full, emu_rec_clear, emu_counter_race, emu_latency, emu_access, emu_inj.
module tb_emu #(
    parameter int unsigned Config   = 0,
    parameter int unsigned NumErrIn = (Config == 0) ? 30 : 22
);

  import idscp_pkg::*;
  import idscp_dv_pkg::*;

  localparam idscp_cfg_pkg::idscp_cfg_t Cfg = idscp_cfg_pkg::get_cfg(Config);

  `include "emu_model.sv"
  `include "emu_event_driver.sv"
  `include "emu_inj_responder.sv"
  `include "emu_env.sv"
  `include "emu_test_base.sv"
  `include "test_emu_random.sv"
  `include "test_emu_all_at_once.sv"
  `include "test_emu_storm.sv"
  `include "test_emu_bank_full.sv"
  `include "test_emu_rec_clear.sv"
  `include "test_emu_counter_race.sv"
  `include "test_emu_latency.sv"
  `include "test_emu_access.sv"
  `include "test_emu_inj.sv"

  logic clk;

  initial begin
    clk = 1'b0;
    forever #1250ps clk = ~clk;
  end

  tb_emu_if vif (.clk_i(clk));

  idscp_reg_if reg_if (
      .clk_i (clk),
      .rst_ni(vif.rst_n)
  );

  idscp_dv_watchdog #(.DefaultMaxCycles(600_000)) u_watchdog (.clk_i(clk));

  idscp_err_event_t [NumErrIn-1:0] err;
  idscp_err_inj_t   [  NumInj-1:0] inj;
  logic             [  NumInj-1:0] inj_done;

  for (genvar i = 0; i < NumErrIn; i++) begin : gen_in
    assign err[i] = vif.err[i];
  end
  for (genvar k = 0; k < NumInj; k++) begin : gen_inj
    assign vif.inj[k]  = inj[k];
    assign inj_done[k] = vif.inj_done[k];
  end

  idscp_emu #(
      .Cfg     (Cfg),
      .NumErrIn(NumErrIn)
  ) u_dut (
      .clk_i              (clk),
      .rst_ni             (vif.rst_n),
      .req_valid_i        (reg_if.req_valid),
      .req_ready_o        (reg_if.req_ready),
      .req_i              (reg_if.req),
      .rsp_valid_o        (reg_if.rsp_valid),
      .rsp_o              (reg_if.rsp),
      .err_i              (err),
      .irq_o              (vif.irq),
      .err_uncorrectable_o(vif.err_unc),
      .err_fatal_o        (vif.err_fatal),
      .inj_o              (inj),
      .inj_done_i         (inj_done)
  );

  initial begin
    string        test_name;
    int unsigned  n;
    emu_env       env;
    idscp_dv_test test;
    if (!$value$plusargs("test=%s", test_name)) test_name = "emu_random";
    if (!$value$plusargs("cycles=%d", n)) n = 20000;
    if ($test$plusargs("verbose")) idscp_dv_report::verbose = 1'b1;
    vif.rst_n = 1'b0;
    reg_if.req_valid = 1'b0;
    reg_if.req = '0;
    for (int i = 0; i < vif.MaxErrIn; i++) vif.err[i] = '0;
    for (int k = 0; k < NumInj; k++) vif.inj_done[k] = 1'b0;
    env = new("env", vif, reg_if, NumErrIn, Cfg.ErrBanks, Cfg.NumHarts);
    repeat (4) @(posedge clk);
    @(negedge clk);
    vif.rst_n = 1'b1;
    fork
      env.run();
    join_none
    repeat (2) @(posedge clk);
    case (test_name)
      "emu_random": begin
        automatic test_emu_random t = new(env, n);
        test = t;
      end
      "emu_all_at_once": begin
        automatic test_emu_all_at_once t = new(env);
        test = t;
      end
      "emu_storm": begin
        automatic test_emu_storm t = new(env, n);
        test = t;
      end
      "emu_bank_full": begin
        automatic test_emu_bank_full t = new(env);
        test = t;
      end
      "emu_rec_clear": begin
        automatic test_emu_rec_clear t = new(env);
        test = t;
      end
      "emu_counter_race": begin
        automatic test_emu_counter_race t = new(env);
        test = t;
      end
      "emu_latency": begin
        automatic test_emu_latency t = new(env);
        test = t;
      end
      "emu_access": begin
        automatic test_emu_access t = new(env);
        test = t;
      end
      "emu_inj": begin
        automatic test_emu_inj t = new(env);
        test = t;
      end
      default: begin
        $display("TEST FAILED: unknown test %s", test_name);
        $finish;
      end
    endcase
    test.run();
    repeat (8) @(posedge clk);
    test.finish();
  end

endmodule
