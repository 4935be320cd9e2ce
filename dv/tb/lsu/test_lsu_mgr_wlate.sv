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
    cl0_aw(a);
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
    cl0_w_word(a, d);
    cl0_b_check(a, d, k, 300);
  end
  drain_and_compare();
endtask
