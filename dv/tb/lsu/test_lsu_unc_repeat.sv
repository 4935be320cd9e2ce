// Directed test lsu_unc_repeat, written from doc/units/lsu.rst ("Uncached accesses", "Hart
// control"): an uncached access is performed once per issue, its result is held for the replay
// of the same operation, address, size and store data, and a cancel drops the held result.
//   phase A  hart 0 alone: two stores of different data to one register-bus register, a load of
//            it, then the same to one device-window word;
//   phase B  the same while the other harts run uncached and memory-window traffic of their own;
//   phase C  a replayed uncached load of hart 0 (register bus, then device window), hart 0 held
//            past its replay, cancelled either while the access is in flight or once the result
//            is held; another hart then stores a new value; after the cancel the load is issued
//            again and must be performed again on the bus and return the new value.
// Checks: hart 0's accesses to the register (register-bus requests of its source) and to the
// device word (AXI4 transactions at that address) appear exactly once each, in program order,
// with their own data and byte enables; every response is checked against lsu_model.
localparam bit [31:0] UncReg = PeriphBase + 32'h80;
localparam bit [31:0] UncDev = 32'h4000_0044;

// Bus operations of hart h to the word at a since the given log positions.
function automatic int unsigned unc_reg_ops(int h, bit [31:0] a, int unsigned from,
                                            ref idscp_reg_req_t q[$]);
  q.delete();
  for (int unsigned i = from; i < reg_log.size(); i++) begin
    if (reg_log[i].addr == a && reg_log[i].src.kind == SrcHart &&
        32'(reg_log[i].src.hart) == 32'(h)) begin
      q.push_back(reg_log[i]);
    end
  end
  return q.size();
endfunction

function automatic int unsigned unc_axi_ops(bit [31:0] a, int unsigned from,
                                            ref idscp_axi_txn q[$]);
  q.delete();
  for (int unsigned i = from; i < axi_log.size(); i++) begin
    if (axi_log[i].addr == 64'(a)) q.push_back(axi_log[i]);
  end
  return q.size();
endfunction

function automatic int unsigned unc_reads(int h, bit [31:0] a, bit on_axi);
  idscp_reg_req_t rq[$];
  idscp_axi_txn   aq[$];
  int unsigned    n = 0;
  if (on_axi) begin
    void'(unc_axi_ops(a, 0, aq));
    foreach (aq[i]) if (!aq[i].is_write) n++;
  end else begin
    void'(unc_reg_ops(h, a, 0, rq));
    foreach (rq[i]) if (!rq[i].we) n++;
  end
  return n;
endfunction

// Compares the bus operations of hart h at a since the log positions with the expected
// accesses (program order).
function automatic void unc_check_bus(string what, int h, bit [31:0] a, bit on_axi,
                                      lsu_req_t exp[$], int unsigned reg_from,
                                      int unsigned axi_from);
  idscp_reg_req_t rq[$];
  idscp_axi_txn   aq[$];
  int unsigned    n = on_axi ? unc_axi_ops(a, axi_from, aq) : unc_reg_ops(h, a, reg_from, rq);
  int unsigned    lane = 32'(a[2:0]);
  if (!tb_check(
          n == exp.size(),
          $sformatf(
              "%s: %0d bus accesses at %08h, expected %0d (each access exactly once)",
              what,
              n,
              a,
              exp.size())
      )) begin
    return;
  end
  foreach (exp[i]) begin
    bit we = (exp[i].op == LsuStore);
    if (on_axi) begin
      void'(tb_check(
          aq[i].is_write == we && (!we || (aq[i].data.size() == 1 &&
                     aq[i].strb[0] == (8'hF << lane) && aq[i].data[0][8*lane+:32] == exp[i].wdata)),
          $sformatf(
              "%s: AXI4 access %0d at %08h: %s, expected %s data %08h",
              what,
              i,
              a,
              aq[i].convert2string(),
              we ? "write" : "read",
              exp[i].wdata)
      ));
    end else begin
      void'(tb_check(
          rq[i].we == we && (!we || (rq[i].be == 4'hF && rq[i].wdata == exp[i].wdata)),
          $sformatf(
              {
                "%s: register-bus access %0d at %08h: we %0b be %h data %08h, ",
                "expected we %0b data %08h"
              },
              what,
              i,
              a,
              rq[i].we,
              rq[i].be,
              rq[i].wdata,
              we,
              exp[i].wdata)
      ));
    end
  end
endfunction

// Other harts' traffic: their own register slot, device words and memory-window words.
task automatic unc_other_traffic(int unsigned n);
  for (int h = 1; h < NumHarts; h++) begin
    for (int unsigned i = 0; i < n; i++) begin
      bit [31:0] a;
      case ($urandom_range(
          2
      ))
        0:       a = PeriphBase + 32'hC0 + 32'(h * 16) + 32'($urandom_range(3) * 4);
        1:       a = 32'h4000_0100 + 32'(h * 64) + 32'($urandom_range(7) * 4);
        default: a = 32'h8000_4000 + 32'(h * 256) + 32'($urandom_range(15) * 4);
      endcase
      hart_op[h].push_back(
          mk(h, ($urandom_range(1) == 0) ? LsuLoad : LsuStore, a, LsuSizeWord, $urandom));
    end
  end
endtask

// Phases A and B: rounds of store, store, load to the register and to the device word.
task automatic unc_store_rounds(string what, int unsigned rounds, bit traffic);
  lsu_req_t    exp_reg[$];
  lsu_req_t    exp_dev[$];
  int unsigned reg_from = reg_log.size();
  int unsigned axi_from = axi_log.size();
  if (traffic) unc_other_traffic(12 * rounds);
  for (int unsigned r = 0; r < rounds; r++) begin
    bit [31:0] d1 = $urandom;
    bit [31:0] d2 = d1 ^ (32'h1 << $urandom_range(31));  // differs from d1
    bit [31:0] d3 = $urandom;
    bit [31:0] d4 = ~d3;
    exp_reg.push_back(mk(0, LsuStore, UncReg, LsuSizeWord, d1));
    exp_reg.push_back(mk(0, LsuStore, UncReg, LsuSizeWord, d2));
    exp_reg.push_back(mk(0, LsuLoad, UncReg, LsuSizeWord, '0));
    exp_dev.push_back(mk(0, LsuStore, UncDev, LsuSizeWord, d3));
    exp_dev.push_back(mk(0, LsuStore, UncDev, LsuSizeWord, d4));
    exp_dev.push_back(mk(0, LsuLoad, UncDev, LsuSizeWord, '0));
    for (int i = exp_reg.size() - 3; i < exp_reg.size(); i++) hart_op[0].push_back(exp_reg[i]);
    for (int i = exp_dev.size() - 3; i < exp_dev.size(); i++) hart_op[0].push_back(exp_dev[i]);
  end
  while (ops_left() != 0 || issued) @(posedge clk);
  repeat (30) @(posedge clk);  // the last AXI4 transactions are published
  unc_check_bus({what, ", register"}, 0, UncReg, 1'b0, exp_reg, reg_from, axi_from);
  unc_check_bus({what, ", device"}, 0, UncDev, 1'b1, exp_dev, reg_from, axi_from);
endtask

// Phase C: cancel between a replayed uncached load and its re-issue.
task automatic unc_cancel(bit on_axi, bit held);
  bit [31:0] a = on_axi ? UncDev : UncReg;
  string what = $sformatf(
      "cancel %s, %s", on_axi ? "device" : "register", held ? "result held" : "access in flight"
  );
  int unsigned n0 = unc_reads(0, a, on_axi);
  int unsigned n1;
  int unsigned n2;
  bit [31:0] nv;
  int unsigned guard = 0;
  hold_on_replay[0] = 1'b1;
  hart_op[0].push_back(mk(0, LsuLoad, a, LsuSizeWord, '0));
  while (!hart_hold[0]) @(posedge clk);
  if (held) begin
    while (hart_wait[0] && guard < 2000) begin
      @(posedge clk);
      guard++;
    end
    void'(tb_check(!hart_wait[0], {what, ": no wake after the first issue"}));
    repeat (2) @(posedge clk);
    void'(tb_check(unc_reads(0, a, on_axi) == n0 + 1, {what, ": access not performed once"}));
  end
  cancel_set[0] = 1'b1;
  // Another hart writes a new value while hart 0 is cancelled.
  nv = model.read(a, 4) ^ 32'hA5C3_0F96;
  hart_op[1].push_back(mk(1, LsuStore, a, LsuSizeWord, nv));
  wait_hart_done(1);
  // Let an access in flight complete (its response is dropped).
  guard = 0;
  while (unc_reads(
      0, a, on_axi
  ) == n0 && guard < 300) begin
    @(posedge clk);
    guard++;
  end
  repeat (40) @(posedge clk);
  cancel_set[0]     = 1'b0;
  hold_on_replay[0] = 1'b0;
  hart_wait[0]      = 1'b0;  // the restarted hart issues the load again
  n1                = unc_reads(0, a, on_axi);
  @(negedge clk);
  hart_hold[0] = 1'b0;
  wait_hart_done(0);
  repeat (30) @(posedge clk);
  n2 = unc_reads(0, a, on_axi);
  void'(tb_check(
      n2 == n1 + 1,
      $sformatf(
          "%s: the load after the cancel made %0d bus reads, expected 1 (not a held result)",
          what,
          n2 - n1)
  ));
  void'(tb_check(
      done_rdata[0] == nv,
      $sformatf(
          "%s: load after the cancel returned %08h, the register holds %08h",
          what,
          done_rdata[0],
          nv)
  ));
endtask

task automatic test_unc_repeat();
  mem_agent.cfg.read_latency  = 8;
  mem_agent.cfg.write_latency = 8;
  mem_agent.cfg.set_backpressure(80);
  issue_pct = 100;
  unc_store_rounds("alone", 3, 1'b0);
  unc_store_rounds("with other harts", 4, 1'b1);
  for (int v = 0; v < 4; v++) begin
    unc_cancel(v[1], v[0]);
    unc_cancel(v[1], v[0]);
  end
  unc_store_rounds("after the cancels", 2, 1'b1);
  drain_and_compare();
  idscp_dv_report::info("tb_lsu", $sformatf(
                        "lsu_unc_repeat: %0d operations, %0d replays, %0d register-bus requests",
                        done_ops,
                        replays,
                        reg_log.size()
                        ));
endtask
