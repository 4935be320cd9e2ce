// Directed test lsu_zilsd, written from doc/units/lsu.rst ("Requests of 8 bytes (Zilsd)"). Hart 0
// makes 8-byte loads (LD) and stores (SD) at 8-byte-aligned addresses: store data is
// {wdata_hi, wdata}, load data {rdata_hi, rdata}. Memory window: an SD that misses (no write
// allocate), an LD that refills and hits both words, an SD hit then an LD of the same block 0 to
// 2 requests later (write pipeline), word and byte stores into the block before an LD, an LD
// after a word store and an SD after an LD (all byte lanes checked). DTCM: SD then LD. Device
// window: SD and LD are one AXI4 beat of 8 bytes each (AxSIZE 3, all strobes for the SD).
// Register bus: LD and SD take an access fault and make no register-bus request. Expected
// values: the lower word through lsu_model (which holds words), the upper word checked here
// against the model's word at addr + 4; the model's upper word is written here after each
// completed SD.
int unsigned zd_checks_hi = 0;
bit          zd_req_v = 1'b0;
lsu_req_t    zd_req;

// The request registered by the unit in this cycle, whose response comes in the next one.
always @(posedge clk) begin
  zd_req_v <= rst_n && (lsu_req_valid === 1'b1);
  zd_req   <= lsu_req;
end

always @(negedge clk) begin
  if (zd_req_v && lsu_rsp_valid === 1'b1 && !lsu_rsp.replay && !lsu_rsp.fault &&
      zd_req.size == LsuSizeDouble && zd_req.op == LsuLoad) begin
    zd_checks_hi++;
    void'(tb_check(
        lsu_rsp.rdata_hi == model.read(
            zd_req.addr + 4, 4
        ),
        $sformatf(
            "LD %08h: rdata_hi %08h, expected %08h",
            zd_req.addr,
            lsu_rsp.rdata_hi,
            model.read(
                zd_req.addr + 4, 4
            ))
    ));
  end
end

function automatic lsu_req_t zd(lsu_op_e op, bit [31:0] a, bit [31:0] lo = '0, bit [31:0] hi = '0);
  lsu_req_t r = mk(0, op, a, LsuSizeDouble, lo);
  r.wdata_hi = hi;
  return r;
endfunction

// Runs the operations of hart 0 one at a time; after each SD the model's upper word is set.
task automatic zd_run(lsu_req_t ops[$]);
  foreach (ops[i]) begin
    hart_op[0].push_back(ops[i]);
    wait_hart_done(0);
    if (ops[i].op == LsuStore && ops[i].size == LsuSizeDouble) begin
      model.write(ops[i].addr + 4, ops[i].wdata_hi, 4);
    end
  end
endtask

task automatic test_lsu_zilsd();
  lsu_req_t ops[$];
  idscp_axi_txn q[$];
  int unsigned n_reg;
  int unsigned n0;
  bit [31:0] dev = 32'h4000_0400;
  bit [31:0] rg = PeriphBase + 32'h80;
  bit [31:0] dt = DtcmBase + Cfg.DtcmBytes / 4 + 32'h300;
  mem_agent.cfg.read_latency = 6;
  mem_agent.cfg.write_latency = 6;
  issue_pct = 100;
  for (int unsigned k = 0; k < 8; k++) begin
    bit [31:0] line = 32'h8012_0FE0 + 32'(k * 32'h1000);
    bit [31:0] blk = line + 32'(8 * (k % 4));
    ops.delete();
    // SD miss, LD miss and refill, LD hit.
    ops.push_back(zd(LsuStore, blk, $urandom, $urandom));
    ops.push_back(mk(0, LsuFence, '0, LsuSizeWord, '0));
    ops.push_back(zd(LsuLoad, blk));
    ops.push_back(zd(LsuLoad, blk));
    // SD hit, then the block read back at once and after other requests.
    ops.push_back(zd(LsuStore, blk, $urandom, $urandom));
    ops.push_back(zd(LsuLoad, blk));
    ops.push_back(zd(LsuStore, blk, $urandom, $urandom));
    ops.push_back(mk(0, LsuLoad, dt, LsuSizeWord, '0));
    ops.push_back(zd(LsuLoad, blk));
    // Narrow stores into the block, then the block.
    ops.push_back(mk(0, LsuStore, blk + 4, LsuSizeWord, $urandom));
    ops.push_back(zd(LsuLoad, blk));
    ops.push_back(mk(0, LsuStore, blk + 32'(k % 8), LsuSizeByte, $urandom));
    ops.push_back(zd(LsuLoad, blk));
    ops.push_back(zd(LsuStore, blk, $urandom, $urandom));
    ops.push_back(mk(0, LsuLoad, blk + 4, LsuSizeWord, '0));
    ops.push_back(mk(0, LsuLoad, blk + 32'(7 - k % 8), LsuSizeByte, '0));
    // DTCM.
    ops.push_back(zd(LsuStore, dt + 32'(8 * k), $urandom, $urandom));
    ops.push_back(zd(LsuLoad, dt + 32'(8 * k)));
    ops.push_back(mk(0, LsuLoad, dt + 32'(8 * k) + 4, LsuSizeWord, '0));
    zd_run(ops);
  end
  // Device window: one 8-byte beat each.
  void'(unc_axi_ops(dev, 0, q));
  n0 = q.size();
  ops.delete();
  ops.push_back(zd(LsuStore, dev, 32'h1122_3344, 32'h5566_7788));
  ops.push_back(zd(LsuLoad, dev));
  ops.push_back(mk(0, LsuLoad, dev + 4, LsuSizeWord, '0));
  zd_run(ops);
  repeat (40) @(posedge clk);
  void'(unc_axi_ops(dev, 0, q));
  void'(tb_check(
      q.size() == n0 + 2,
      $sformatf(
          "device SD and LD: %0d AXI4 transactions at %08h, expected 2", q.size() - n0, dev)
  ));
  for (int i = n0; i < q.size(); i++) begin
    void'(tb_check(
        q[i].size == 3'd3 && q[i].len == 8'd0,
        $sformatf(
            "device %s: AxSIZE %0d AxLEN %0d, expected one 8-byte beat",
            q[i].is_write ? "SD" : "LD",
            q[i].size,
            q[i].len)
    ));
    if (q[i].is_write && q[i].strb.size() > 0) begin
      void'(tb_check(q[i].strb[0] == 8'hFF, $sformatf("device SD: strobes %02h", q[i].strb[0])));
    end
  end
  // Register bus: an access fault, no request.
  n_reg = reg_log.size();
  force_fault[0] = 1'b1;
  hart_op[0].push_back(zd(LsuLoad, rg));
  wait_hart_done(0);
  void'(tb_check(!force_fault[0], "register LD: no fault"));
  force_fault[0] = 1'b1;
  hart_op[0].push_back(zd(LsuStore, rg, $urandom, $urandom));
  wait_hart_done(0);
  void'(tb_check(!force_fault[0], "register SD: no fault"));
  repeat (20) @(posedge clk);
  void'(tb_check(reg_log.size() == n_reg, "register LD/SD: a register-bus request was made"));
  void'(tb_check(zd_checks_hi != 0, "no LD upper word was checked"));
  drain_and_compare();
endtask
