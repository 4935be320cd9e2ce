// Testbench of the watchdog (idscp_wdt) against the reference model wdt_model, written from
// the watchdog page. clk_core runs at 400 MHz with a random phase; clk_aon at a nominal
// 100 MHz whose half-period varies by up to 3 % on every edge (wdt_aon_clock, seeded from the
// test's fixed seed). The environment wdt_env drives the register target as each requester
// kind and checks every answer, the synchronized status, ferr, the events and the system reset
// request. Tests (+test=<name>): wdt_random (+accesses=<n>), wdt_alive, wdt_hart_timeout,
// wdt_stages, wdt_window, wdt_lock, wdt_bad_access, wdt_kick_race,
// wdt_core_reset, wdt_aon_reset, wdt_aon_stop, wdt_rst_window.
// Timing model of the reset-domain crossings (every test): an input of the register interface
// that comes from the crossings (the request handshake's ready, the response handshake's valid,
// the always-on side's level) must change only on a clk_core edge, since a change at any other
// time, as an asynchronous reset assertion makes, can fall inside the setup window of the next
// edge; and wdt_rst_window models a core reset that asserts inside the setup window of an edge
// (each flop outside the core reset that the edge loads keeps its new or its old value).
module tb_wdt #(
    parameter int unsigned Config = 0
);

  import idscp_pkg::*;
  import idscp_dv_pkg::*;

  localparam idscp_cfg_pkg::idscp_cfg_t Cfg = idscp_cfg_pkg::get_cfg(Config);
  localparam int unsigned NumHarts = Cfg.NumHarts;
  localparam longint unsigned CorePeriodPs = 2500;

  `include "wdt_aon_clock.sv"
  `include "wdt_cross_txn.sv"
  `include "wdt_model.sv"
  `include "wdt_cross_driver.sv"
  `include "wdt_env.sv"
  `include "wdt_test_base.sv"
  `include "test_wdt_random.sv"
  `include "test_wdt_alive.sv"
  `include "test_wdt_hart_timeout.sv"
  `include "test_wdt_stages.sv"
  `include "test_wdt_window.sv"
  `include "test_wdt_lock.sv"
  `include "test_wdt_bad_access.sv"
  `include "test_wdt_kick_race.sv"
  `include "test_wdt_core_reset.sv"
  `include "test_wdt_aon_reset.sv"
  `include "test_wdt_aon_stop.sv"
  `include "test_wdt_rst_window.sv"

  logic            clk_core;
  logic            clk_aon_free;  // the scheduled clock
  logic            clk_aon;  // as the watchdog sees it: stopped while vif.aon_stop
  longint unsigned core_phase_ps;
  wdt_aon_clock    aon_clk;

  initial begin
    core_phase_ps = 1000 + longint'($urandom_range(2499));
    aon_clk = new($urandom, core_phase_ps, CorePeriodPs, 3000 + longint'($urandom_range(9999)));
  end

  initial begin
    clk_core = 1'b0;
    #1;
    #(core_phase_ps - 1);
    forever begin
      clk_core = 1'b1;
      #(CorePeriodPs / 2);
      clk_core = 1'b0;
      #(CorePeriodPs / 2);
    end
  end

  initial begin
    clk_aon_free = 1'b0;
    #1;
    for (int unsigned n = 1;; n++) begin
      #(aon_clk.rise(n) - longint'($time));
      clk_aon_free = 1'b1;
      #(aon_clk.fall(n) - longint'($time));
      clk_aon_free = 1'b0;
    end
  end

  // A stopped always-on clock (wdt_aon_stop): the gate changes only while the clock is low.
  assign clk_aon = clk_aon_free && !vif.aon_stop;
  assign vif.aon_free = clk_aon_free;

  tb_wdt_if vif (
      .clk_core_i(clk_core),
      .clk_aon_i (clk_aon)
  );

  idscp_reg_if reg_if (
      .clk_i (clk_core),
      .rst_ni(vif.rst_core_n)
  );

  idscp_dv_watchdog #(.DefaultMaxCycles(2_000_000)) u_watchdog (.clk_i(clk_core));

  logic             [NumHarts-1:0] hart_timeout;
  idscp_err_event_t [NumHarts-1:0] err;

  for (genvar h = 0; h < 4; h++) begin : gen_hart
    if (h < NumHarts) begin : gen_on
      assign vif.hart_timeout[h] = hart_timeout[h];
      assign vif.err[h]          = err[h];
    end else begin : gen_off
      assign vif.hart_timeout[h] = 1'b0;
      assign vif.err[h]          = '0;
    end
  end

  idscp_wdt #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_core_i     (clk_core),
      .rst_core_ni    (vif.rst_core_n),
      .clk_aon_i      (clk_aon),
      .rst_aon_ni     (vif.rst_aon_n),
      .test_mode_i    (1'b0),
      .req_valid_i    (reg_if.req_valid),
      .req_ready_o    (reg_if.req_ready),
      .req_i          (reg_if.req),
      .rsp_valid_o    (reg_if.rsp_valid),
      .rsp_o          (reg_if.rsp),
      .hart_timeout_o (hart_timeout),
      .stage1_o       (vif.stage1),
      .irq_o          (vif.irq),
      .err_o          (err),
      .err_stage1_o   (vif.err_stage1),
      .err_access_o   (vif.err_access),
      .sys_reset_req_o(vif.sys_reset_req)
  );

  // Probes of the access crossing, and the timing model's force of the request handshake's
  // source flops (released 1 ps later: the flops keep the forced value until their next load).
  assign vif.aon_ack  = u_dut.u_req_hs.dst_ack_q;
  assign vif.aon_word = u_dut.u_req_hs.dst_data_o;
  assign vif.src_req  = u_dut.u_req_hs.src_req_q;
  assign vif.src_data = u_dut.u_req_hs.src_data_q;

  always @(vif.tear_go) begin
    if (vif.tear_go === 1'b1) begin
      force u_dut.u_req_hs.src_req_q = vif.tear_req;
      force u_dut.u_req_hs.src_data_q = vif.tear_data;
    end else begin
      release u_dut.u_req_hs.src_req_q;
      release u_dut.u_req_hs.src_data_q;
    end
  end

  // Register-interface inputs from the crossings change only on clk_core rising edges (the
  // clock has a fixed period from core_phase_ps). Checked while the core domain is out of
  // reset; a change at another time is reported with its distance from the last edge.
  int unsigned n_async_changes = 0;

  function automatic void check_launch(string what);
    longint unsigned t = longint'($time);
    longint unsigned off;
    if (vif.rst_core_n !== 1'b1 || t < core_phase_ps) return;
    off = (t - core_phase_ps) % CorePeriodPs;
    if (off != 0) begin
      n_async_changes++;
      idscp_dv_report::error("tb_wdt", $sformatf(
                             {
                               "%s changed at %0d ps, %0d ps after a clk_core edge: not launched ",
                               "by an edge, it can fall inside the setup window of the next one"
                             },
                             what,
                             t,
                             off
                             ));
    end
  endfunction

  always @(u_dut.u_regif.aon_req_ready_i) check_launch("aon_req_ready_i");
  always @(u_dut.u_regif.aon_rsp_valid_i) check_launch("aon_rsp_valid_i");
  always @(u_dut.u_regif.if_up_i) check_launch("if_up_i");

  initial begin
    string        test_name;
    int unsigned  n;
    wdt_env       env;
    idscp_dv_test test;
    if (!$value$plusargs("test=%s", test_name)) test_name = "wdt_random";
    if (!$value$plusargs("accesses=%d", n)) n = 400;
    if ($test$plusargs("verbose")) idscp_dv_report::verbose = 1'b1;
    vif.rst_core_n = 1'b0;
    vif.rst_aon_n = 1'b0;
    vif.aon_stop = 1'b0;
    vif.tear_go = 1'b0;
    vif.tear_req = 1'b0;
    vif.tear_data = '0;
    reg_if.req_valid = 1'b0;
    reg_if.req = '0;
    #2;
    env = new("env", vif, reg_if, NumHarts, aon_clk);
    fork
      env.run();
    join_none
    // Each reset is released just after a falling edge of its own clock.
    repeat (3) @(posedge clk_aon);
    @(negedge clk_aon);
    vif.rst_aon_n = 1'b1;
    repeat (2) @(posedge clk_core);
    @(negedge clk_core);
    vif.rst_core_n = 1'b1;
    repeat (4) @(posedge clk_core);
    idscp_dv_report::info("tb", $sformatf(
                          "%s: clk_core phase %0d ps, %0d harts", test_name, core_phase_ps, NumHarts
                          ));
    case (test_name)
      "wdt_random": begin
        automatic test_wdt_random t = new(env, n);
        test = t;
      end
      "wdt_alive": begin
        automatic test_wdt_alive t = new(env);
        test = t;
      end
      "wdt_hart_timeout": begin
        automatic test_wdt_hart_timeout t = new(env);
        test = t;
      end
      "wdt_stages": begin
        automatic test_wdt_stages t = new(env);
        test = t;
      end
      "wdt_window": begin
        automatic test_wdt_window t = new(env);
        test = t;
      end
      "wdt_lock": begin
        automatic test_wdt_lock t = new(env);
        test = t;
      end
      "wdt_bad_access": begin
        automatic test_wdt_bad_access t = new(env);
        test = t;
      end
      "wdt_kick_race": begin
        automatic test_wdt_kick_race t = new(env);
        test = t;
      end
      "wdt_core_reset": begin
        automatic test_wdt_core_reset t = new(env);
        test = t;
      end
      "wdt_aon_reset": begin
        automatic test_wdt_aon_reset t = new(env, n);
        test = t;
      end
      "wdt_aon_stop": begin
        automatic test_wdt_aon_stop t = new(env, n);
        test = t;
      end
      "wdt_rst_window": begin
        automatic test_wdt_rst_window t = new(env, n);
        test = t;
      end
      default: begin
        $display("TEST FAILED: unknown test %s", test_name);
        $finish;
      end
    endcase
    test.run();
    repeat (40) @(posedge clk_core);
    void'(env.model.check(
        n_async_changes == 0,
        $sformatf(
            "%0d register-interface inputs changed between clk_core edges", n_async_changes)
    ));
    test.finish();
  end

endmodule
