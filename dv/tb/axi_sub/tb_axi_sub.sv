// Testbench of the AXI4 subordinate (idscp_axi_sub) with the TCM subsystem (idscp_tcm) on its
// TCM port and a simple register block (tb_reg_responder) on its register port, driven by the
// AXI4 requester agent. The memory scoreboard checks every response against
// tb_axi_sub_resp_model and every read byte against its reference memory; the error-event
// scoreboard checks the subordinate's own error events and that the TCM reports none; responses
// must come back in request order per direction. The control core's data port of the TCM can
// load it with random reads (TCM port conflicts). The subordinate's lock input is sub_lock
// (driven by the tests) ORed with the SUB_LOCK.LOCK output of a system-control block, which the
// tests reach through its own register port (sysctrl_access).
// Tests: sub_bursts, sub_backpressure, sub_errors, sub_regs, sub_reset, sub_firewall,
// sub_lock_reg (+txns=<n>).
module tb_axi_sub #(
    parameter int unsigned Config = 0
);

  import idscp_pkg::*;
  import idscp_axi_pkg::*;
  import idscp_dv_pkg::*;

  localparam idscp_cfg_pkg::idscp_cfg_t Cfg = idscp_cfg_pkg::get_cfg(Config);

  `include "tb_axi_sub_resp_model.sv"

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1250ps clk = ~clk;
  end

  idscp_dv_watchdog #(.DefaultMaxCycles(600_000)) u_watchdog (.clk_i(clk));

  idscp_axi_if axi (
      .clk_i (clk),
      .rst_ni(rst_n)
  );

  axi_sub_req_t                                    axi_req;
  axi_sub_rsp_t                                    axi_rsp;
  logic                                            tcm_req_valid;
  logic                                            tcm_req_ready;
  idscp_tcm_req_t                                  tcm_req;
  logic                                            tcm_rsp_valid;
  idscp_tcm_rsp_t                                  tcm_rsp;
  logic                                            reg_req_valid;
  logic                                            reg_req_ready;
  idscp_reg_req_t                                  reg_req;
  logic                                            reg_rsp_valid;
  idscp_reg_rsp_t                                  reg_rsp;
  idscp_err_event_t                                rd_err;
  idscp_err_event_t                                wr_err;
  idscp_tcm_cfg_t                                  tcm_cfg;
  idscp_err_event_t [idscp_tcm_pkg::TcmNumErr-1:0] tcm_err;
  logic                                            cd_valid;
  logic                                            cd_ready;
  idscp_tcm_req_t                                  cd_req;
  logic                                            cd_rsp_valid;
  idscp_tcm_rsp_t                                  cd_rsp;
  idscp_tcm_rsp_t                                  unused_rsp            [3];
  logic                                            unused_ready          [3];
  logic                                            unused_rsp_valid      [3];
  logic                                            tcm_init_done;
  logic                                            sub_lock;
  logic                                            sc_lock;
  logic                                            sc_req_valid;
  logic                                            sc_req_ready;
  idscp_reg_req_t                                  sc_req;
  logic                                            sc_rsp_valid;
  idscp_reg_rsp_t                                  sc_rsp;
  idscp_win_cfg_t                                  unused_win_cfg;
  idscp_tcm_cfg_t                                  unused_tcm_cfg;
  logic             [                         1:0] unused_inv;
  logic             [                         1:0] unused_scrub;
  logic             [                        15:0] unused_scrub_interval;
  logic             [                         2:0] unused_inj_done;
  idscp_tcm_snoop_t [                         1:0] unused_snoop;
  int unsigned                                     reg_ready_pct;
  int unsigned                                     cd_load_pct;

  idscp_axi_sub_conn u_conn (
      .axi  (axi),
      .req_o(axi_req),
      .rsp_i(axi_rsp)
  );

  idscp_axi_sub #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .tgt_rst_i      (1'b0),
      .sub_lock_i     (sub_lock || sc_lock),
      .axi_req_i      (axi_req),
      .axi_rsp_o      (axi_rsp),
      .tcm_req_valid_o(tcm_req_valid),
      .tcm_req_ready_i(tcm_req_ready),
      .tcm_req_o      (tcm_req),
      .tcm_rsp_valid_i(tcm_rsp_valid),
      .tcm_rsp_i      (tcm_rsp),
      .reg_req_valid_o(reg_req_valid),
      .reg_req_ready_i(reg_req_ready),
      .reg_req_o      (reg_req),
      .reg_rsp_valid_i(reg_rsp_valid),
      .reg_rsp_i      (reg_rsp),
      .rd_err_o       (rd_err),
      .wr_err_o       (wr_err)
  );

  logic unused_sup_mm;
  logic unused_sc_mm;

  idscp_tcm #(
      .Cfg(Cfg)
  ) u_tcm (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .rst_tmr_ni         ({3{rst_n}}),
      .cfg_i              (tcm_cfg),
      .ctrl_d_req_valid_i (cd_valid),
      .ctrl_d_req_ready_o (cd_ready),
      .ctrl_d_req_i       (cd_req),
      .ctrl_d_rsp_valid_o (cd_rsp_valid),
      .ctrl_d_rsp_o       (cd_rsp),
      .ctrl_if_req_valid_i(1'b0),
      .ctrl_if_req_ready_o(unused_ready[0]),
      .ctrl_if_req_i      ('0),
      .ctrl_if_rsp_valid_o(unused_rsp_valid[0]),
      .ctrl_if_rsp_o      (unused_rsp[0]),
      .sub_req_valid_i    (tcm_req_valid),
      .sub_req_ready_o    (tcm_req_ready),
      .sub_req_i          (tcm_req),
      .sub_rsp_valid_o    (tcm_rsp_valid),
      .sub_rsp_o          (tcm_rsp),
      .cmp_d_req_valid_i  (1'b0),
      .cmp_d_req_ready_o  (unused_ready[1]),
      .cmp_d_req_i        ('0),
      .cmp_d_rsp_valid_o  (unused_rsp_valid[1]),
      .cmp_d_rsp_o        (unused_rsp[1]),
      .cmp_if_req_valid_i (1'b0),
      .cmp_if_req_ready_o (unused_ready[2]),
      .cmp_if_req_i       ('0),
      .cmp_if_rsp_valid_o (unused_rsp_valid[2]),
      .cmp_if_rsp_o       (unused_rsp[2]),
      .err_o              (tcm_err),
      .init_done_o        (tcm_init_done),
      .inj_i              ('0),
      .inj_done_o         (unused_inj_done),
      .wr_snoop_o         (unused_snoop),
      .sup_mismatch_o     (unused_sup_mm)
  );

  logic [1:0] unused_soc;

  idscp_sysctrl #(
      .Cfg(Cfg)
  ) u_sysctrl (
      .clk_i                 (clk),
      .rst_ni                (rst_n),
      .req_valid_i           (sc_req_valid),
      .req_ready_o           (sc_req_ready),
      .req_i                 (sc_req),
      .rsp_valid_o           (sc_rsp_valid),
      .rsp_o                 (sc_rsp),
      .win_cfg_o             (unused_win_cfg),
      .tcm_cfg_o             (unused_tcm_cfg),
      .ic_inv_req_o          (unused_inv[0]),
      .ic_inv_busy_i         (1'b0),
      .dc_inv_req_o          (unused_inv[1]),
      .dc_inv_busy_i         (1'b0),
      .sub_lock_o            (sc_lock),
      .ic_scrub_en_o         (unused_scrub[0]),
      .dc_scrub_en_o         (unused_scrub[1]),
      .cache_scrub_interval_o(unused_scrub_interval),
      .tcm_init_done_i       (tcm_init_done),
      .doorbell_o            (unused_soc[0]),
      .timebase_sel_o        (unused_soc[1]),
      .tmr_mismatch_o        (unused_sc_mm)
  );

  // One access to the system-control block, driven at the falling edge; returns the response.
  // Register requests the register block has accepted so far.
  function automatic int unsigned reg_accepted();
    return u_regs.accepted;
  endfunction

  task automatic sysctrl_access(input bit we, input bit [11:0] offset, input bit [31:0] wdata,
                                input bit [3:0] be, input idscp_src_kind_e kind,
                                output bit [31:0] rdata, output bit err);
    @(negedge clk);
    sc_req_valid = 1'b1;
    sc_req.addr = PeriphBase | 32'(offset);
    sc_req.we = we;
    sc_req.be = be;
    sc_req.wdata = wdata;
    sc_req.src.kind = kind;
    sc_req.src.hart = '0;
    @(negedge clk);
    sc_req_valid = 1'b0;
    void'(idscp_dv_report::check(
        sc_rsp_valid === 1'b1, "tb_axi_sub", "system control: no response one cycle after"
    ));
    rdata = sc_rsp.rdata;
    err   = sc_rsp.err;
  endtask

  tb_reg_responder u_regs (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .req_valid_i(reg_req_valid),
      .req_ready_o(reg_req_ready),
      .req_i      (reg_req),
      .rsp_valid_o(reg_rsp_valid),
      .rsp_o      (reg_rsp),
      .ready_pct  (reg_ready_pct)
  );

  // Random reads on the control core's data port: the subordinate's TCM requests lose the
  // arbitration in those cycles.
  always @(negedge clk) begin
    cd_valid <= ($urandom_range(99) < cd_load_pct);
    cd_req <= '{
        addr: ($urandom_range(1) == 1) ? 32'h0000_0100 : 32'h0010_0100,
        we: 1'b0,
        be: 8'hFF,
        wdata: '0,
        amo: AmoNone,
        src: '{kind: SrcCtrl, hart: '0}
    };
  end

  idscp_dv_test         test;
  idscp_axi_req_agent   req_agent;
  idscp_mem_scoreboard  mem_sb;
  idscp_err_scoreboard  err_sb;
  tb_axi_sub_resp_model resp_model;
  int unsigned          order_checks = 0;
  longint unsigned      last_rd_accept = 0;
  longint unsigned      last_wr_accept = 0;

  // Error events: the subordinate's own, and none from the TCM.
  always @(posedge clk) begin
    if (err_sb != null && rst_n) begin
      err_sb.observe(rd_err);
      err_sb.observe(wr_err);
      foreach (tcm_err[i]) err_sb.observe(tcm_err[i]);
      err_sb.tick();
    end
  end

  // Responses in request order per direction (the engines serve bursts in acceptance order).
  mailbox #(idscp_axi_txn) order_mbx = new();
  initial begin
    idscp_axi_txn t;
    forever begin
      order_mbx.get(t);
      if (t.is_write) begin
        void'(idscp_dv_report::check(
            t.accept_cycle >= last_wr_accept,
            "tb_axi_sub",
            $sformatf(
                "B out of request order: %s", t.convert2string())
        ));
        last_wr_accept = t.accept_cycle;
      end else begin
        void'(idscp_dv_report::check(
            t.accept_cycle >= last_rd_accept,
            "tb_axi_sub",
            $sformatf(
                "R out of request order: %s", t.convert2string())
        ));
        last_rd_accept = t.accept_cycle;
      end
      order_checks++;
    end
  end

  `include "test_axi_sub.sv"

  initial begin
    string test_name;
    int unsigned txns;
    test_axi_sub t;
    if (!$value$plusargs("test=%s", test_name)) test_name = "sub_bursts";
    if (!$value$plusargs("txns=%d", txns)) txns = 300;
    tcm_cfg.starve_limit                                                = 8'(Cfg.StarveLimitReset);
    tcm_cfg.scrub_en                                                    = 1'b0;
    tcm_cfg.scrub_interval                                              = '0;
    reg_ready_pct                                                       = 100;
    sub_lock                                                            = 1'b0;
    sc_req_valid                                                        = 1'b0;
    sc_req                                                              = '0;
    cd_load_pct                                                         = 0;
    cd_valid                                                            = 1'b0;
    cd_req                                                              = '0;
    {axi.aw_valid, axi.w_valid, axi.ar_valid, axi.b_ready, axi.r_ready} = '0;
    rst_n                                                               = 1'b0;
    repeat (4) @(posedge clk);
    t = new(test_name, axi, txns);
    test = t;
    @(negedge clk);
    rst_n = 1'b1;
    t.run();
    t.finish();
  end

endmodule
