// Directed test lsu_mgr_wgrant, written from the AXI4 manager's page ("Write buffers"): a
// client's write-channel grants (AWREADY and WREADY) do not depend combinationally on other
// clients. While the harts run random traffic through client 2, client 0 writes 60 memory
// words, offering AW and W together. In every cycle of those writes the testbench samples the
// AW and W ready of clients 0 and 2 shortly after the falling edge, then drives random requests
// (AR, AW and W valid, mapped or unmapped addresses) on the idle clients 1 and 3, samples again,
// withdraws them before the rising edge and samples a third time: all three samples must be
// equal. Each write of client 0 must then complete with B OKAY and reach the AXI4 memory.
function automatic axi_mgr_req_t mwg_random_req(axi_id_class_e cls);
  axi_mgr_req_t q = '0;
  bit [31:0] a = ($urandom_range(
      1
  ) == 0) ? 32'h8098_0000 + 32'($urandom_range(
      255
  ) * 8) : 32'h0300_0000;
  q.aw       = '0;
  q.aw.id    = '{class_: cls, index: 3'd0};
  q.aw.addr  = 40'(a);
  q.aw.size  = 3'd3;
  q.aw.burst = BurstIncr;
  q.ar       = q.aw;
  q.w        = '{data: {$urandom, $urandom}, strb: 8'hFF, last: 1'b1};
  q.aw_valid = 1'($urandom_range(1));
  q.w_valid  = 1'($urandom_range(1));
  q.ar_valid = 1'($urandom_range(1));
  q.b_ready  = 1'b1;
  q.r_ready  = 1'b1;
  return q;
endfunction

function automatic bit [3:0] mwg_sample();
  return {
    client_rsp[0].aw_ready, client_rsp[0].w_ready, client_rsp[2].aw_ready, client_rsp[2].w_ready
  };
endfunction

task automatic test_lsu_mgr_wgrant();
  int unsigned probes = 0;
  init_hot();
  mem_agent.cfg.read_latency  = 8;
  mem_agent.cfg.write_latency = 8;
  mem_agent.cfg.set_backpressure(80);
  for (int h = 0; h < NumHarts; h++) gen_ops(h, 400, 1'b0, 1'b0);
  repeat (40) @(posedge clk);
  for (int k = 0; k < 60; k++) begin
    bit [31:0] a = 32'h8097_0000 + 32'(k * 8);
    bit [31:0] d = $urandom;
    bit aw_done = 1'b0;
    bit w_done = 1'b0;
    int unsigned n = 0;
    @(negedge clk);
    cl0_req.aw       = '0;
    cl0_req.aw.id    = '{class_: IdClassCtrlUncached, index: 3'd0};
    cl0_req.aw.addr  = 40'(a);
    cl0_req.aw.size  = 3'd2;
    cl0_req.aw.burst = BurstIncr;
    cl0_req.aw.cache = 4'b0011;
    cl0_req.aw_valid = 1'b1;
    cl0_req.w        = '{data: {d, d}, strb: 8'h0F, last: 1'b1};
    cl0_req.w_valid  = 1'b1;
    while (!(aw_done && w_done) && n < 200) begin
      bit [3:0] s0;
      bit [3:0] s1;
      bit [3:0] s2;
      #200ps;
      s0 = mwg_sample();
      cl1_req = mwg_random_req(IdClassIcacheRefill);
      cl3_req = mwg_random_req(IdClassDebug);
      #200ps;
      s1 = mwg_sample();
      cl1_req = '0;
      cl3_req = '0;
      #200ps;
      s2 = mwg_sample();
      probes++;
      void'(tb_check(
          s1 == s0 && s2 == s0,
          $sformatf(
              "write %0d: ready of clients 0/2 (aw w aw w) %04b, %04b with clients 1 and 3 requesting, %04b after",
              k,
              s0,
              s1,
              s2)
      ));
      @(posedge clk);
      if (cl0_req.aw_valid && client_rsp[0].aw_ready === 1'b1) aw_done = 1'b1;
      if (cl0_req.w_valid && client_rsp[0].w_ready === 1'b1) w_done = 1'b1;
      n++;
      @(negedge clk);
      if (aw_done) cl0_req.aw_valid = 1'b0;
      if (w_done) cl0_req.w_valid = 1'b0;
    end
    cl0_req.aw_valid = 1'b0;
    cl0_req.w_valid  = 1'b0;
    cl0_b_check(a, d, k, 300);
  end
  idscp_dv_report::info("lsu_mgr_wgrant", $sformatf("%0d cycles probed", probes));
  drain_and_compare();
endtask
