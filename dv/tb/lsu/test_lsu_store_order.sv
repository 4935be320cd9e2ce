// Directed test lsu_store_order, written from doc/units/lsu.rst ("Store buffer"): with AWREADY
// held low for a while, hart 0 stores to blocks A, B, C and again to A (variants: an AMO swap
// or an LR/SC pair in between, and the other harts storing to their own blocks meanwhile).
// The AXI4 monitor's write transactions at each of hart 0's blocks, in AW order, must carry
// hart 0's stores to that block in program order (a younger store of a block never reaches
// memory before an older one): see ord_check.
localparam bit [31:0] OrdBase = 32'h8009_0000;

typedef struct {
  bit [31:0] addr;
  bit [31:0] data;
} ord_store_t;

// Checks the writes (AW order) at hart 0's area against its stores in program order, block by
// block. A store merges only into the youngest entry of its block, so the writes of one block
// carry runs of consecutive stores of that block (other blocks' stores may lie between them):
// the writes of each block must split that block's store sequence into such runs, in order, each
// write with exactly the strobes of its run and, per byte, the data of the run's youngest store.
int unsigned ord_writes = 0;
int unsigned ord_stores = 0;

// Whether the writes wr (AW order, one block) carry the stores st (program order, same block).
function automatic bit ord_runs_match(ord_store_t st[$], idscp_axi_txn wr[$]);
  bit reach[$][$];
  for (int j = 0; j <= wr.size(); j++) begin
    bit row[$];
    for (int i = 0; i <= st.size(); i++) row.push_back(1'b0);
    reach.push_back(row);
  end
  // reach[j][i]: the first j writes carry exactly the first i stores.
  reach[0][0] = 1'b1;
  for (int j = 0; j < wr.size(); j++) begin
    for (int i = 0; i < st.size(); i++) begin
      bit [63:0] data = '0;
      bit [ 7:0] strb = '0;
      if (!reach[j][i]) continue;
      for (int k = i; k < st.size(); k++) begin
        int unsigned lane = 32'(st[k].addr[2:0]);
        strb |= 8'hF << lane;
        data[8*lane+:32] = st[k].data;
        if (wr[j].data.size() == 1 && wr[j].strb[0] == strb && (wr[j].data[0] & strb_mask(
                strb
            )) == (data & strb_mask(
                strb
            ))) begin
          reach[j+1][k+1] = 1'b1;
        end
      end
    end
  end
  return reach[wr.size()][st.size()];
endfunction

// Returns the number of writes.
function automatic int unsigned ord_check(string what, ord_store_t st[$], int unsigned axi_from);
  idscp_axi_txn wr        [$];
  bit           blocks    [bit [28:0]];
  string        dump = "";
  bit           ok = 1'b1;
  for (int unsigned i = axi_from; i < axi_log.size(); i++) begin
    if (axi_log[i].is_write && axi_log[i].addr >= 64'(OrdBase) &&
        axi_log[i].addr < 64'(OrdBase) + 64'h1000) begin
      wr.push_back(axi_log[i]);
    end
  end
  wr.sort(x) with (x.accept_cycle);
  foreach (st[i]) blocks[st[i].addr[31:3]] = 1'b1;
  foreach (wr[j]) blocks[wr[j].addr[31:3]] = 1'b1;
  foreach (blocks[b]) begin
    ord_store_t   sb[$];
    idscp_axi_txn wb[$];
    foreach (st[i]) if (st[i].addr[31:3] == b) sb.push_back(st[i]);
    foreach (wr[j]) if (wr[j].addr[31:3] == b) wb.push_back(wr[j]);
    if (!ord_runs_match(sb, wb)) ok = 1'b0;
  end
  if (ok) begin
    void'(tb_check(1'b1, ""));
    idscp_dv_report::info("tb_lsu", $sformatf(
                          "lsu_store_order %s: %0d stores in %0d writes", what, st.size(), wr.size()
                          ));
    return wr.size();
  end
  foreach (st[i]) dump = {dump, $sformatf(" S%0d %08h=%08h", i, st[i].addr, st[i].data)};
  foreach (wr[j]) begin
    dump = {
      dump,
      $sformatf(
          " W%0d %010h strb %02h %016h @%0d",
          j,
          wr[j].addr,
          wr[j].strb.size() > 0 ? wr[j].strb[0] : 8'h0,
          wr[j].data.size() > 0 ? wr[j].data[0] : 64'h0,
          wr[j].accept_cycle
      )
    };
  end
  void'(tb_check(
      1'b0,
      $sformatf(
          "%s: the writes of a block (AW order) do not carry its stores in program order:%s",
          what,
          dump)
  ));
  return wr.size();
endfunction

function automatic bit [63:0] strb_mask(bit [7:0] s);
  bit [63:0] m;
  for (int b = 0; b < 8; b++) m[8*b+:8] = {8{s[b]}};
  return m;
endfunction

// One variant: 0 plain, 1 AMO swap, 2 LR/SC, 3 plain with the other harts storing.
task automatic ord_variant(int unsigned v, bit [31:0] area);
  bit          [31:0] a = area + 32'h300;
  bit          [31:0] b = area + 32'h340;
  bit          [31:0] c = area + 32'h100;
  ord_store_t         st                        [$];
  lsu_req_t           ops                       [$];
  int unsigned        axi_from = axi_log.size();
  int unsigned        sc_ok0 = sc_ok;
  // LR before the back-pressure so that its refill is not held behind the stores.
  if (v == 2) begin
    hart_op[0].push_back(mk(0, LsuLr, c, LsuSizeWord, '0));
    wait_hart_done(0);
  end
  if (v == 1) begin
    hart_op[0].push_back(mk(0, LsuLoad, c, LsuSizeWord, '0));  // the AMO then hits
    wait_hart_done(0);
  end
  mem_agent.cfg.aw_ready_pct = 0;
  ops.push_back(mk(0, LsuStore, a, LsuSizeWord, $urandom));
  ops.push_back(mk(0, LsuStore, b, LsuSizeWord, $urandom));
  case (v)
    1:       ops.push_back(mk(0, LsuAmo, c + 4, LsuSizeWord, $urandom, AmoSwap));
    2:       ops.push_back(mk(0, LsuSc, c, LsuSizeWord, $urandom));
    default: ops.push_back(mk(0, LsuStore, c, LsuSizeWord, $urandom));
  endcase
  ops.push_back(mk(0, LsuStore, a + 4, LsuSizeWord, $urandom));
  ops.push_back(mk(0, LsuStore, a, LsuSizeWord, $urandom));
  ops.push_back(mk(0, LsuStore, b + 4, LsuSizeWord, $urandom));
  ops.push_back(mk(0, LsuStore, c, LsuSizeWord, $urandom));
  ops.push_back(mk(0, LsuStore, area + 32'h200, LsuSizeWord, $urandom));
  // The youngest entry, not yet issued while AW is held: this store merges into it.
  ops.push_back(mk(0, LsuStore, area + 32'h204, LsuSizeWord, $urandom));
  ops.push_back(mk(0, LsuStore, a + 4, LsuSizeWord, $urandom));
  foreach (ops[i]) begin
    hart_op[0].push_back(ops[i]);
    st.push_back('{addr: ops[i].addr, data: ops[i].wdata});
  end
  if (v == 3) begin
    for (int h = 1; h < NumHarts; h++) begin
      for (int i = 0; i < 12; i++) begin
        hart_op[h].push_back(mk(
                             h,
                             LsuStore,
                             32'h800A_0000 + 32'(h * 32'h400) + 32'($urandom_range(
                                 31
                             ) * 8),
                             LsuSizeWord,
                             $urandom
                             ));
      end
    end
  end
  // AW held for a while: the stores collect in the buffer (and replay once it is full).
  repeat (150) @(posedge clk);
  mem_agent.cfg.aw_ready_pct = 100;
  while (ops_left() != 0 || issued) @(posedge clk);
  hart_op[0].push_back(mk(0, LsuFence, '0, LsuSizeWord, '0));
  wait_hart_done(0);
  repeat (40) @(posedge clk);
  if (v == 2) begin
    void'(tb_check(sc_ok == sc_ok0 + 1, "SC after LR with no other access failed"));
  end
  ord_writes += ord_check($sformatf("variant %0d", v), st, axi_from);
  ord_stores += st.size();
endtask

task automatic test_store_order();
  mem_agent.cfg.read_latency  = 10;
  mem_agent.cfg.write_latency = 10;
  mem_agent.cfg.set_backpressure(100);
  issue_pct = 100;
  for (int unsigned r = 0; r < 2; r++) begin
    for (int unsigned v = 0; v < 4; v++) ord_variant(v, OrdBase + 32'(r * 32'h800) + 32'(v * 8));
  end
  // The store right after the one to the same block, behind six or more entries held by the
  // AW back-pressure, merges; so fewer writes than stores leave.
  void'(tb_check(
      ord_writes < ord_stores,
      $sformatf(
          "no store merged: %0d stores in %0d writes", ord_stores, ord_writes)
  ));
  drain_and_compare();
endtask
