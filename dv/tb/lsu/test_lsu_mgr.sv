// Directed test lsu_mgr, written from the AXI4 manager's page ("Function"): the manager's
// response side never waits for a client.
//   1. Client 0 (the control core's port, whose b_ready and r_ready may be low) has two reads of
//      memory-window words outstanding and holds r_ready low for 600 cycles while every hart runs
//      random traffic through client 2: R and B beats keep reaching client 2 (at least 16 R beats
//      in the window; a response waiting for client 0 would stop them all), and client 0 then gets
//      both words with the AXI4 memory's data.
//   2. Client 0 sends unmapped reads while the harts stream refills through client 2: each is
//      answered by the manager's local DECERR within 16 cycles (one R, RLAST set), and reported.
//   3. Client 0 writes a memory word with W offered 5 cycles after AW while the harts store: the
//      write completes (B OKAY) and the AXI4 memory holds the word.
localparam bit [31:0] MgWord0 = 32'h8090_0000;
localparam bit [31:0] MgWord1 = 32'h8090_0048;

int unsigned mg_cl2_r = 0;  // R beats delivered to client 2

always @(posedge clk) begin
  if (rst_n && client_rsp[2].r_valid === 1'b1) mg_cl2_r++;
end

task automatic cl0_ar(bit [31:0] a);
  @(negedge clk);
  cl0_req.ar       = '0;
  cl0_req.ar.id    = '{class_: IdClassCtrlUncached, index: 3'd0};
  cl0_req.ar.addr  = 40'(a);
  cl0_req.ar.size  = 3'd2;
  cl0_req.ar.burst = BurstIncr;
  cl0_req.ar.cache = 4'b0011;
  cl0_req.ar_valid = 1'b1;
  do @(posedge clk); while (client_rsp[0].ar_ready !== 1'b1);
  @(negedge clk);
  cl0_req.ar_valid = 1'b0;
endtask

// Sends one AW of client 0: a single-beat 32-bit write to a.
task automatic cl0_aw(bit [31:0] a);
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
endtask

// Sends the one W beat of client 0's write of d to a (the word's lane of the 8-byte beat).
task automatic cl0_w_word(bit [31:0] a, bit [31:0] d);
  @(negedge clk);
  cl0_req.w       = '{data: {d, d}, strb: a[2] ? 8'hF0 : 8'h0F, last: 1'b1};
  cl0_req.w_valid = 1'b1;
  do @(posedge clk); while (client_rsp[0].w_ready !== 1'b1);
  @(negedge clk);
  cl0_req.w_valid = 1'b0;
endtask

// Takes the B of client 0's write k within max_wait cycles (from the falling edge it is called
// at), checks OKAY and that the memory holds d at a.
task automatic cl0_b_check(bit [31:0] a, bit [31:0] d, int k, int unsigned max_wait);
  int unsigned n = 0;
  cl0_req.b_ready = 1'b1;
  while (client_rsp[0].b_valid !== 1'b1 && n < max_wait) begin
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
          "client 0 write %0d: memory %08h, written %08h", k, 32'(mem_agent.mem.read(64'(a), 4)), d)
  ));
endtask

// Takes one R beat of client 0 (r_ready high until it comes), within max_wait cycles.
task automatic cl0_r(output axi_mgr_r_t r, output bit ok, input int unsigned max_wait);
  int unsigned n = 0;
  @(negedge clk);
  cl0_req.r_ready = 1'b1;
  ok = 1'b0;
  while (n < max_wait) begin
    @(posedge clk);
    n++;
    if (client_rsp[0].r_valid === 1'b1) begin
      r  = client_rsp[0].r;
      ok = 1'b1;
      break;
    end
  end
  @(negedge clk);
  cl0_req.r_ready = 1'b0;
endtask

task automatic test_lsu_mgr();
  axi_mgr_r_t      r;
  bit              ok;
  int unsigned     ops0;
  int unsigned     r0;
  idscp_err_expect x;
  init_hot();
  mem_agent.cfg.read_latency  = 8;
  mem_agent.cfg.write_latency = 8;
  // 1. Client 0 blocked with two reads outstanding.
  for (int h = 0; h < NumHarts; h++) gen_ops(h, 300, 1'b0, 1'b0);
  cl0_ar(MgWord0);
  cl0_ar(MgWord1);
  ops0 = done_ops;
  r0   = mg_cl2_r;
  repeat (600) @(posedge clk);
  void'(tb_check(
      mg_cl2_r >= r0 + 16,
      $sformatf(
          "client 2 got %0d R beats (harts %0d operations) while client 0 held r_ready low",
          mg_cl2_r - r0,
          done_ops - ops0)
  ));
  cl0_r(r, ok, 50);
  void'(tb_check(
      ok && r.resp == RespOkay && r.last && r.data == mem_agent.mem.read(
          64'({MgWord0[31:3], 3'b000}), 8
      ),
      $sformatf(
          "client 0 read 1: ok %0b resp %0d data %016h", ok, r.resp, r.data)
  ));
  cl0_r(r, ok, 50);
  void'(tb_check(
      ok && r.resp == RespOkay && r.last && r.data == mem_agent.mem.read(
          64'({MgWord1[31:3], 3'b000}), 8
      ),
      $sformatf(
          "client 0 read 2: ok %0b resp %0d data %016h", ok, r.resp, r.data)
  ));
  while (ops_left() != 0 || issued) @(posedge clk);
  // 2. Local DECERR answers under streaming refills of the harts.
  mem_agent.cfg.read_latency = 20;
  for (int h = 0; h < NumHarts; h++) begin
    for (int unsigned i = 0; i < 600; i++) begin
      hart_op[h].push_back(
          mk(h, LsuLoad, 32'h8020_0000 + 32'(h * 32'h8000) + 32'(i * 4), LsuSizeWord, '0));
    end
  end
  repeat (100) @(posedge clk);
  for (int k = 0; k < 8; k++) begin
    x = err_sb.expect_event(ErrSrcBusRead, SevUncorrectable, 40'h0300_0000 + 40'(k * 8), 64,
                            "local DECERR of client 0");
    x.check_requester = 1'b1;
    x.requester = '{kind: SrcCtrl, hart: '0};
    fork
      cl0_ar(32'h0300_0000 + 32'(k * 8));
      cl0_r(r, ok, 16);
    join
    void'(tb_check(
        ok && r.resp == RespDecErr && r.last,
        $sformatf(
            "unmapped read %0d of client 0 under streaming refills: ok %0b resp %0d", k, ok, r.resp)
    ));
    repeat ($urandom_range(30, 5)) @(posedge clk);
  end
  while (ops_left() != 0 || issued) @(posedge clk);
  // 3. A write of client 0 with W late, while the harts store.
  mem_agent.cfg.read_latency = 8;
  for (int h = 0; h < NumHarts; h++) gen_ops(h, 200, 1'b0, 1'b0);
  for (int k = 0; k < 6; k++) begin
    bit [31:0] a = 32'h8091_0000 + 32'(k * 64);
    bit [31:0] d = $urandom;
    cl0_aw(a);
    repeat (5) @(posedge clk);
    cl0_w_word(a, d);
    cl0_b_check(a, d, k, 200);
  end
  drain_and_compare();
endtask
