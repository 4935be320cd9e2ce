// Directed test lsu_mgr_wlate, written from the AXI4 manager's page ("Write buffers"): a
// client that sends AW early and W late holds up no other client's writes. While every hart
// stores to words of its own region through client 2, client 0 (the control core's port) sends
// the AW of a memory-window write and withholds its W for 400 cycles, three times: in each
// window at least 20 B responses reach client 2 (its writes pass client 0's pending one), then
// client 0 sends W and gets B OKAY, and the AXI4 memory holds the word. Every load is checked
// against lsu_model and every byte written against the AXI4 memory at the end.
bit          mw_count = 1'b0;
int unsigned mw_cl2_b = 0;  // B responses to client 2 while counting

always @(posedge clk) begin
  if (rst_n && mw_count && client_rsp[2].b_valid === 1'b1) mw_cl2_b++;
end

task automatic test_lsu_mgr_wlate();
  init_hot();
  mem_agent.cfg.read_latency  = 8;
  mem_agent.cfg.write_latency = 8;
  for (int h = 0; h < NumHarts; h++) begin
    for (int unsigned i = 0; i < 900; i++) begin
      hart_op[h].push_back(
          mk(h, LsuStore, 32'h8095_0000 + 32'(h * 32'h2000) + 32'(i * 8), LsuSizeWord, $urandom));
      if (i % 8 == 7)
        hart_op[h].push_back(
            mk(h, LsuLoad, 32'h8095_0000 + 32'(h * 32'h2000) + 32'(i * 8), LsuSizeWord, '0));
    end
  end
  repeat (60) @(posedge clk);
  for (int k = 0; k < 3; k++) begin
    bit [31:0] a = 32'h8096_0000 + 32'(k * 64);
    bit [31:0] d = $urandom;
    int unsigned n = 0;
    @(negedge clk);
    cl0_req.aw       = '0;
    cl0_req.aw.id    = '{class_: IdClassCtrlUncached, index: 3'd0};
    cl0_req.aw.addr  = 40'(a);
    cl0_req.aw.size  = 3'd2;
    cl0_req.aw.burst = BurstIncr;
    cl0_req.aw.cache = 4'b0011;
    cl0_req.aw_valid = 1'b1;
    do @(posedge clk); while (client_rsp[0].aw_ready !== 1'b1);
    @(negedge clk);
    cl0_req.aw_valid = 1'b0;
    mw_cl2_b = 0;
    mw_count = 1'b1;
    repeat (400) @(posedge clk);
    mw_count = 1'b0;
    void'(tb_check(
        mw_cl2_b >= 20,
        $sformatf(
            "write %0d: %0d B responses reached client 2 while client 0 withheld its W",
            k,
            mw_cl2_b)
    ));
    @(negedge clk);
    cl0_req.w       = '{data: {d, d}, strb: a[2] ? 8'hF0 : 8'h0F, last: 1'b1};
    cl0_req.w_valid = 1'b1;
    do @(posedge clk); while (client_rsp[0].w_ready !== 1'b1);
    @(negedge clk);
    cl0_req.w_valid = 1'b0;
    cl0_req.b_ready = 1'b1;
    while (client_rsp[0].b_valid !== 1'b1 && n < 300) begin
      @(posedge clk);
      n++;
    end
    void'(tb_check(
        client_rsp[0].b_valid === 1'b1 && client_rsp[0].b.resp == RespOkay,
        $sformatf(
            "client 0 write %0d: no B OKAY", k)
    ));
    @(negedge clk);
    cl0_req.b_ready = 1'b0;
    void'(tb_check(
        32'(mem_agent.mem.read(
            64'(a), 4
        )) == d,
        $sformatf(
            "client 0 write %0d: memory %08h, written %08h",
            k,
            32'(mem_agent.mem.read(
                64'(a), 4
            )),
            d)
    ));
  end
  drain_and_compare();
endtask
