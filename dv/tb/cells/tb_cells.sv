// Testbench of the common cells (FIFO, arbiters, pulse synchronizer, CDC handshake, reset
// synchronizers, plain and triplicated) against models written from the common cells' specification.
// Tests: fifo, parity, arb, cdc (+period_b_ps=<n>, +period_a_ps=<n>), rst_sync, rst_sync_tmr.
module tb_cells #(
    parameter int unsigned Config = 0
);

  import idscp_dv_pkg::*;

  logic        clk;
  logic        clk_b;
  logic        rst_n;
  logic        rst_b_n;
  int unsigned checks = 0;
  int unsigned period_a_ps;
  int unsigned period_b_ps;
  realtime     ps_sent_time[$];

  initial begin
    if (!$value$plusargs("period_a_ps=%d", period_a_ps)) period_a_ps = 2500;
    if (!$value$plusargs("period_b_ps=%d", period_b_ps)) period_b_ps = 10000;
    clk = 1'b0;
    forever #(real'(period_a_ps) / 2.0 * 1ps) clk = ~clk;
  end

  initial begin
    clk_b = 1'b0;
    #(real'($urandom_range(999)) * 1ps + 377ps);
    forever #(real'(period_b_ps) / 2.0 * 1ps) clk_b = ~clk_b;
  end

  idscp_dv_watchdog #(.DefaultMaxCycles(500_000)) u_watchdog (.clk_i(clk));

  function automatic bit tb_check(bit cond, string msg);
    checks++;
    return idscp_dv_report::check(cond, "tb_cells", msg);
  endfunction

  // FIFOs: 0 = 16 x 4 registered, 1 = 8 x 3 fall-through, 2 = 8 x 1 registered.
  logic               ff_flush     [3];
  logic               ff_push_valid[3];
  logic               ff_push_ready[3];
  logic        [15:0] ff_push_data [3];
  logic               ff_pop_valid [3];
  logic               ff_pop_ready [3];
  logic        [15:0] ff_pop_data  [3];
  int unsigned        ff_count     [3];
  logic        [ 2:0] cnt0;
  logic        [ 1:0] cnt1;
  logic        [ 0:0] cnt2;

  idscp_fifo_sync #(
      .Width(16),
      .Depth(4),
      .FallThrough(1'b0)
  ) u_fifo0 (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .flush_i     (ff_flush[0]),
      .push_valid_i(ff_push_valid[0]),
      .push_ready_o(ff_push_ready[0]),
      .push_data_i (ff_push_data[0]),
      .pop_valid_o (ff_pop_valid[0]),
      .pop_ready_i (ff_pop_ready[0]),
      .pop_data_o  (ff_pop_data[0]),
      .count_o     (cnt0)
  );
  idscp_fifo_sync #(
      .Width(8),
      .Depth(3),
      .FallThrough(1'b1)
  ) u_fifo1 (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .flush_i     (ff_flush[1]),
      .push_valid_i(ff_push_valid[1]),
      .push_ready_o(ff_push_ready[1]),
      .push_data_i (ff_push_data[1][7:0]),
      .pop_valid_o (ff_pop_valid[1]),
      .pop_ready_i (ff_pop_ready[1]),
      .pop_data_o  (ff_pop_data[1][7:0]),
      .count_o     (cnt1)
  );
  idscp_fifo_sync #(
      .Width(8),
      .Depth(1),
      .FallThrough(1'b0)
  ) u_fifo2 (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .flush_i     (ff_flush[2]),
      .push_valid_i(ff_push_valid[2]),
      .push_ready_o(ff_push_ready[2]),
      .push_data_i (ff_push_data[2][7:0]),
      .pop_valid_o (ff_pop_valid[2]),
      .pop_ready_i (ff_pop_ready[2]),
      .pop_data_o  (ff_pop_data[2][7:0]),
      .count_o     (cnt2)
  );
  assign ff_pop_data[1][15:8] = '0;
  assign ff_pop_data[2][15:8] = '0;
  assign ff_count[0] = 32'(cnt0);
  assign ff_count[1] = 32'(cnt1);
  assign ff_count[2] = 32'(cnt2);

  // Arbiters.
  logic [4:0] rr_req;
  logic       rr_advance;
  logic [4:0] rr_gnt;
  logic [2:0] rr_gnt_idx;
  logic [5:0] fx_req;
  logic [5:0] fx_gnt;
  logic [2:0] fx_gnt_idx;

  idscp_arb_rr #(
      .N(5)
  ) u_rr (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .req_i    (rr_req),
      .advance_i(rr_advance),
      .gnt_o    (rr_gnt),
      .gnt_idx_o(rr_gnt_idx)
  );
  idscp_arb_fixed #(
      .N(6)
  ) u_fixed (
      .req_i    (fx_req),
      .gnt_o    (fx_gnt),
      .gnt_idx_o(fx_gnt_idx)
  );

  // The fixed-priority arbiter has no clock: its checker samples on the testbench clock.
  idscp_arb_fixed_chk #(
      .N(6)
  ) u_fixed_chk (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .req_i    (fx_req),
      .gnt_o    (fx_gnt),
      .gnt_idx_o(fx_gnt_idx)
  );

  // Crossings from clk to clk_b.
  logic        ps_src_pulse;
  logic        ps_dst_pulse;
  logic        hs_src_valid;
  logic        hs_src_ready;
  logic [31:0] hs_src_data;
  logic        hs_dst_valid;
  logic        hs_dst_ready;
  logic [31:0] hs_dst_data;

  idscp_pulse_sync u_pulse (
      .src_clk_i  (clk),
      .src_rst_ni (rst_n),
      .src_pulse_i(ps_src_pulse),
      .dst_clk_i  (clk_b),
      .dst_rst_ni (rst_b_n),
      .dst_pulse_o(ps_dst_pulse)
  );
  idscp_cdc_handshake #(
      .Width(32)
  ) u_hs (
      .src_clk_i      (clk),
      .src_rst_ni     (rst_n),
      .src_user_rst_ni(rst_n),
      .src_valid_i    (hs_src_valid),
      .src_ready_o    (hs_src_ready),
      .src_data_i     (hs_src_data),
      .dst_clk_i      (clk_b),
      .dst_rst_ni     (rst_b_n),
      .dst_valid_o    (hs_dst_valid),
      .dst_ready_i    (hs_dst_ready),
      .dst_data_o     (hs_dst_data)
  );

  // Reset synchronizer.
  logic rs_rst_n;
  logic rs_test_mode;
  logic rs_rst_no;

  idscp_rst_sync u_rst_sync (
      .clk_i      (clk),
      .rst_ni     (rs_rst_n),
      .test_mode_i(rs_test_mode),
      .rst_no     (rs_rst_no)
  );

  // Triplicated reset synchronizer.
  logic rt_rst_n;
  logic rt_test_mode;
  logic [2:0] rt_rst_tmr_no;

  idscp_rst_sync_tmr u_rst_sync_tmr (
      .clk_i      (clk),
      .rst_ni     (rt_rst_n),
      .test_mode_i(rt_test_mode),
      .rst_tmr_no (rt_rst_tmr_no)
  );

  // Parity cells: 0 = 32 bits in four even-parity bytes, 1 = 39 bits in three odd 13-bit groups.
  logic [31:0] pa_data0;
  logic [ 3:0] pa_parity_in0;
  logic [ 3:0] pa_parity0;
  logic [ 3:0] pa_err0;
  logic [38:0] pa_data1;
  logic [ 2:0] pa_parity_in1;
  logic [ 2:0] pa_parity1;
  logic [ 2:0] pa_err1;

  idscp_parity #(
      .Width (32),
      .GroupW(8),
      .Odd   (1'b0)
  ) u_parity0 (
      .data_i  (pa_data0),
      .parity_i(pa_parity_in0),
      .parity_o(pa_parity0),
      .err_o   (pa_err0)
  );

  idscp_parity #(
      .Width (39),
      .GroupW(13),
      .Odd   (1'b1)
  ) u_parity1 (
      .data_i  (pa_data1),
      .parity_i(pa_parity_in1),
      .parity_o(pa_parity1),
      .err_o   (pa_err1)
  );

  `include "test_fifo.sv"
  `include "test_parity.sv"
  `include "test_arb.sv"
  `include "test_cdc.sv"
  `include "test_rst_sync.sv"
  `include "test_rst_sync_tmr.sv"

  initial begin
    string test_name;
    int unsigned count;
    if (!$value$plusargs("test=%s", test_name)) test_name = "fifo";
    if (!$value$plusargs("count=%d", count)) count = 20000;
    for (int f = 0; f < 3; f++) begin
      ff_flush[f] = 1'b0;
      ff_push_valid[f] = 1'b0;
      ff_push_data[f] = '0;
      ff_pop_ready[f] = 1'b0;
    end
    pa_data0 = '0;
    pa_parity_in0 = '0;
    pa_data1 = '0;
    pa_parity_in1 = '0;
    rr_req = '0;
    rr_advance = 1'b0;
    fx_req = '0;
    ps_src_pulse = 1'b0;
    hs_src_valid = 1'b0;
    hs_src_data = '0;
    hs_dst_ready = 1'b0;
    rs_rst_n = 1'b0;
    rs_test_mode = 1'b0;
    rt_rst_n = 1'b0;
    rt_test_mode = 1'b0;
    rst_n = 1'b0;
    rst_b_n = 1'b0;
    repeat (3) @(posedge clk_b);
    @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk_b);
    rst_b_n = 1'b1;
    repeat (2) @(posedge clk);
    case (test_name)
      "fifo": test_fifo(count);
      "arb": test_arb(count);
      "parity": test_parity(count);
      "cdc", "cdc_fast_dst": test_cdc(count);
      "rst_sync": test_rst_sync(count);
      "rst_sync_tmr": test_rst_sync_tmr(count);
      default: idscp_dv_report::error("tb_cells", {"unknown test ", test_name});
    endcase
    idscp_dv_report::finish_test(checks);
  end

endmodule
