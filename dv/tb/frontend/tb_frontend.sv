// Testbench of the compute front end (idscp_cmp_frontend), written from the architecture
// specification ("Instruction cache port", "Fetch buffer heads", "Redirects") and the front
// end's unit page.
//
// tb_fe_icache.sv models the instruction cache at its port: random ready stalls, a response
// exactly one cycle after acceptance with the fetch word of tb_fe_prog (or err for marked
// words), random hit = 0 answers with a later ic_wake pulse (sometimes also a stale wake in the
// cycle of a newer hit = 0, which the front end must ignore). tb_fe_pipe.sv models the pipeline:
// it pops heads in program order per hart, checks every fe_insn_t (pc, insn_raw, is_rvc, insn
// against tb_rvc_ref_pkg, fetch_err and fetch_tval, pred_target), follows the program's real
// control flow, raises redirect_i[0] with bp_update_i on every mispredict and redirect_i[1] at
// random and on fetch errors. Hart reset, fetch enable and sleep change at random.
// tb_fe_parity_mon.sv models the predictor's parity events and injection completions.
// Tests: fe_random, fe_redirect, fe_harts (+pops=<n>), the bound tests fe_rate and
// fe_accuracy, fe_straddle, fe_parity and fe_ras_parity, one file each (test_fe_*.sv).
module tb_frontend #(
    parameter int unsigned Config = 0
);

  import idscp_pkg::*;
  import idscp_cmp_pkg::*;
  import idscp_dv_pkg::*;

  localparam idscp_cfg_pkg::idscp_cfg_t Cfg = idscp_cfg_pkg::get_cfg(Config);
  localparam int unsigned NumHarts = Cfg.NumHarts;

  `include "tb_fe_prog.sv"

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1250ps clk = ~clk;
  end

  idscp_dv_watchdog #(.DefaultMaxCycles(3_000_000)) u_watchdog (.clk_i(clk));

  logic             [NumHarts-1:0]       hart_rst;
  logic             [NumHarts-1:0][31:0] hart_boot_pc;
  logic             [NumHarts-1:0]       hart_fetch_en;
  logic             [NumHarts-1:0]       hart_sleep;
  logic             [NumHarts-1:0]       hart_fencei;
  logic                                  ic_req_valid;
  logic                                  ic_req_ready;
  ic_req_t                               ic_req;
  logic                                  ic_rsp_valid;
  ic_rsp_t                               ic_rsp;
  logic             [NumHarts-1:0]       ic_wake;
  logic             [NumHarts-1:0]       fe_valid;
  fe_insn_t         [NumHarts-1:0]       fe_insn;
  logic             [NumHarts-1:0]       fe_pop;
  redirect_t        [         1:0]       redirect;
  bp_update_t                            bp_update;
  idscp_err_event_t [FeNumErr-1:0]       fe_err;
  idscp_err_inj_t                        fe_inj;
  logic                                  fe_inj_done;

  idscp_cmp_frontend #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .hart_rst_i     (hart_rst),
      .hart_boot_pc_i (hart_boot_pc),
      .hart_fetch_en_i(hart_fetch_en),
      .hart_sleep_i   (hart_sleep),
      .hart_fencei_i  (hart_fencei),
      .ic_req_valid_o (ic_req_valid),
      .ic_req_ready_i (ic_req_ready),
      .ic_req_o       (ic_req),
      .ic_rsp_valid_i (ic_rsp_valid),
      .ic_rsp_i       (ic_rsp),
      .ic_wake_i      (ic_wake),
      .fe_valid_o     (fe_valid),
      .fe_insn_o      (fe_insn),
      .fe_pop_i       (fe_pop),
      .redirect_i     (redirect),
      .bp_update_i    (bp_update),
      .err_o          (fe_err),
      .inj_i          (fe_inj),
      .inj_done_o     (fe_inj_done)
  );

  tb_fe_prog       prog       [4];
  int unsigned     checks = 0;
  longint unsigned cyc = 0;

  function automatic bit tb_check(bit cond, string msg);
    checks++;
    return idscp_dv_report::check(cond, "tb_frontend", $sformatf("cycle %0d: %s", cyc, msg));
  endfunction

  `include "tb_fe_icache.sv"
  `include "tb_fe_pipe.sv"
  `include "test_fe_random.sv"
  `include "test_fe_redirect.sv"
  `include "test_fe_harts.sv"
  `include "tb_fe_bound_util.sv"
  `include "test_fe_rate.sv"
  `include "test_fe_accuracy.sv"
  `include "test_fe_straddle.sv"
  `include "tb_fe_parity_mon.sv"
  `include "test_fe_parity.sv"
  `include "test_fe_ras_parity.sv"

  initial begin
    string test_name;
    if (!$value$plusargs("test=%s", test_name)) test_name = "fe_random";
    rst_n         = 1'b0;
    hart_rst      = '1;
    hart_fetch_en = '0;
    hart_sleep    = '0;
    hart_fencei   = '0;
    fe_pop        = '0;
    redirect      = '0;
    bp_update     = '0;
    fe_inj        = ErrInjNone;
    ic_req_ready  = 1'b0;
    case (test_name)
      "fe_random": test_fe_random();
      "fe_redirect": test_fe_redirect();
      "fe_harts": test_fe_harts();
      "fe_rate": test_fe_rate();
      "fe_accuracy", "fe_accuracy_long": test_fe_accuracy();
      "fe_straddle": test_fe_straddle();
      "fe_parity": test_fe_parity();
      "fe_ras_parity": test_fe_ras_parity();
      default: idscp_dv_report::error("tb_frontend", {"unknown test ", test_name});
    endcase
    print_stats();
    idscp_dv_report::finish_test(checks);
  end

endmodule
