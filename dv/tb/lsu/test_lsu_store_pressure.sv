// Directed test lsu_store_pressure, written from doc/units/lsu.rst ("Miss handling", "Store
// buffer"): hart 0 polls one word of a memory-window line while hart 1 stores to that line
// every N cycles (6, 16, 24), at 20 cycles of AXI4 latency without back-pressure. Each round
// takes a line of its own 4 KB page (so no prefetch stream has brought it in); hart 1's stores
// (misses, no write-allocate) keep store-buffer entries of the line present when the first
// poll misses.
//
// Bound. The miss allocates its MSHR at once; its AR waits only for the store-buffer entries
// of the line present at the allocation (at most StoreBufEntries, retired in order, each within
// one write round trip: AW through the unit's and the manager's registers, write_latency, B
// back, taken here as write_latency + 10 cycles); stores issued later wait for the MSHR. Then
// one refill (about 29 cycles at 20 cycles of latency), the line write, the wake and the
// re-issue. A poll must therefore complete within
//   PollBound = StoreBufEntries * (write_latency + 10) + 3 * 29 cycles
// of being queued (one store-buffer drain time plus three refill times, 327 cycles here), and
// return a value that the reference memory held at some cycle between its queueing and its
// completion (the reference memory is updated as each store completes).
localparam int unsigned PressLatency = 20;
localparam int unsigned PollBound = Cfg.StoreBufEntries * (PressLatency + 10) + 3 * 29;

task automatic press_round(int unsigned store_n, int unsigned round_idx);
  bit [31:0] line = 32'h8020_0000 + 32'(store_n * 32'h1_0000) + 32'(round_idx * 32'h1040);
  bit [31:0] poll_addr = line + 32'h8;
  longint unsigned poll_start = 0;
  bit [31:0] held[$];
  int unsigned polls = 0;
  int unsigned stores = 0;
  int unsigned k = 0;
  int unsigned since_store = 0;
  longint unsigned worst = 0;
  bit polling = 1'b0;
  int unsigned warm = 3 * store_n + 40;
  int unsigned num_polls = 8;
  while (polls < num_polls) begin
    @(posedge clk);
    // Hart 1: a store to the line every store_n cycles (the next one is queued once the last
    // one completed, so it keeps its period unless the unit holds it back).
    since_store++;
    if (since_store >= store_n && hart_op[1].size() == 0) begin
      bit [31:0] a = line + 32'(((k % 3) == 0) ? 8 : 4 * ($urandom_range(7)));
      hart_op[1].push_back(mk(1, LsuStore, a, LsuSizeWord, {16'(store_n), 16'(k)}));
      k++;
      since_store = 0;
    end
    if (warm > 0) begin
      warm--;
      continue;
    end
    // Hart 0: one poll at a time.
    if (polling) begin
      held.push_back(model.read(poll_addr, 4));
      if (hart_op[0].size() == 0) begin
        longint unsigned took = cyc - poll_start;
        bit found = 1'b0;
        foreach (held[i]) if (held[i] == done_rdata[0]) found = 1'b1;
        void'(tb_check(
            took <= longint'(PollBound),
            $sformatf(
                "stores every %0d cycles, line %08h: poll %0d took %0d cycles, bound %0d",
                store_n,
                line,
                polls,
                took,
                PollBound)
        ));
        void'(tb_check(
            found,
            $sformatf(
                "stores every %0d cycles, line %08h: poll %0d returned %08h, never held",
                store_n,
                line,
                polls,
                done_rdata[0])
        ));
        if (took > worst) worst = took;
        polls++;
        polling = 1'b0;
      end else if (cyc - poll_start > 4 * longint'(PollBound)) begin
        void'(tb_check(
            1'b0,
            $sformatf(
                "stores every %0d cycles, line %08h: poll %0d not done after %0d cycles",
                store_n,
                line,
                polls,
                cyc - poll_start)
        ));
        return;
      end
    end
    if (!polling && polls < num_polls) begin
      held.delete();
      held.push_back(model.read(poll_addr, 4));
      hart_op[0].push_back(mk(0, LsuLoad, poll_addr, LsuSizeWord, '0));
      poll_start = cyc;
      polling = 1'b1;
      stores = k;
    end
  end
  void'(tb_check(
      k > stores || k > 2,
      $sformatf(
          "stores every %0d cycles: hart 1 made no progress (%0d stores)", store_n, k)
  ));
  idscp_dv_report::info("tb_lsu", $sformatf(
                        {
                          "lsu_store_pressure: stores every %0d cycles, line %08h: %0d polls, ",
                          "worst %0d cycles (bound %0d), %0d stores"
                        },
                        store_n,
                        line,
                        polls,
                        worst,
                        PollBound,
                        k
                        ));
endtask

task automatic test_store_pressure();
  int unsigned periods[3] = '{6, 16, 24};
  mem_agent.cfg.read_latency  = PressLatency;
  mem_agent.cfg.write_latency = PressLatency;
  mem_agent.cfg.set_backpressure(100);
  issue_pct = 100;
  foreach (periods[p]) begin
    for (int unsigned r = 0; r < 6; r++) begin
      press_round(periods[p], r);
      while (ops_left() != 0 || issued) @(posedge clk);
    end
  end
  drain_and_compare();
endtask
