// Top-level testbench, included in module tb_top: the corner case "a hart restart while its
// refill is filling a way another hart is hitting", in the instruction cache and in the data
// cache (test top_rst_refill, program top_rst_refill_ctrl.c).
// refill_rst_end_checks() runs at the end of every test and checks only that test.
// Aimed stimulus. Testbench device RR_ARM (0x4000_0090, a control-core store): bits 1:0 a
// hart h, bit 8 the cache (1: instruction cache, 0: data cache). From hart h's next release
// from reset on, the memory agent holds the first refill burst of hart h in that cache after
// its first beat (instruction cache: ID {IdClassIcacheRefill, h}; data cache: a burst of an
// MSHR that hart h waits on), while the other IDs' bursts go on, so that the other harts keep
// running; the testbench then raises interrupt source RrIrqSrc (level), which the program
// polls in PENDING_LO before it holds hart h in reset (HART_CTRL.RST: its cancel line rises at
// once). RrReleaseDelay cycles after that cancel rises
// the hold ends and the source is acknowledged, so that the rest of the burst arrives for an
// orphaned refill. Every arming must end that way: a hold that started and was ended by hart
// h's cancel within RrHoldMax cycles (a cancel before the hold, or no cancel, fails the test).
// Read-only probes: the hart run controller's cancel lines (the restart's quiesce), the
// instruction cache's refill engines (busy, line, way) and lookup hits (hart, set, way), the
// data cache's MSHRs (state, line, way), the harts' waits on an MSHR, and the data cache's
// lookups (hart, set, hit way). For each refill, from its allocation until it is free again,
// the harts that hit the way it fills are collected; a refill counts for the corner case when
// the hart it was filling for (the instruction-cache engine's hart, or a hart waiting on the
// MSHR) was cancelled while it was busy and another hart hit its way meanwhile (the same set
// is counted as well, where the cache has two ways). The test fails unless both caches saw the
// corner case; the results themselves are checked by the program and by the retirement
// comparison (the restarted hart's records, the other harts' records).
// +rr_trace prints, while a hold is armed or held, every cycle's hart waits, MSHR states and
// AXI4 read handshakes (lines "RR <cycle> ...").

localparam logic [31:0] RrArmDev = 32'h4000_0090;
localparam int unsigned RrIrqSrc = 5;  // level source raised while a refill is held
localparam int unsigned RrReleaseDelay = 8;  // cycles from the cancel to the end of the hold
localparam int unsigned RrHoldMax = 4000;  // cycles a hold may last

localparam int unsigned RrIcSets = Cfg.IcacheBytes / (Cfg.IcacheWays * Cfg.LineBytes);
localparam int unsigned RrDcSets = Cfg.DcacheBytes / (Cfg.DcacheWays * Cfg.LineBytes);
localparam int unsigned RrIcIdxW = $clog2(RrIcSets);
localparam int unsigned RrDcIdxW = $clog2(RrDcSets);
localparam int unsigned RrLineOffW = 5;

int unsigned rr_ic_cancelled = 0;  // engine refills cancelled while busy
int unsigned rr_ic_corner_way = 0;
int unsigned rr_ic_corner_set = 0;
int unsigned rr_dc_cancelled = 0;
int unsigned rr_dc_corner_way = 0;
int unsigned rr_dc_corner_set = 0;

function automatic bit rr_test();
  return test_name.len() >= 14 && test_name.substr(0, 13) == "top_rst_refill";
endfunction

// Restarts (rises of the cancel lines) during the test.
logic [NumHarts-1:0] rr_cancel_q = '0;
int unsigned rr_restarts = 0;
always @(posedge clk_core) begin
  if (running && rr_test()) begin
    rr_restarts += $countones(u_dut.hart_cancel & ~rr_cancel_q);
    rr_cancel_q = u_dut.hart_cancel;
  end
end

// Instruction cache: engine h refills for hart h.
for (genvar g = 0; g < NumHarts; g++) begin : g_rr_ic
  bit                busy_q = 1'b0;
  bit                cancelled = 1'b0;
  logic        [3:0] hit_way = '0;  // harts that hit the way being filled
  logic        [3:0] hit_set = '0;  // harts that hit the set being filled
  int unsigned       set;
  int unsigned       way;
  always @(posedge clk_core) begin
    automatic bit busy = u_dut.u_icache.u_refill.eng_busy_o[g];
    if (running && rr_test()) begin
      if (busy && !busy_q) begin
        cancelled = 1'b0;
        hit_way   = '0;
        hit_set   = '0;
      end
      if (busy) begin
        set = int'(u_dut.u_icache.u_refill.gen_eng[g].line_q[RrLineOffW+:RrIcIdxW]);
        way = int'(u_dut.u_icache.u_refill.gen_eng[g].way_q);
        if (u_dut.hart_cancel[g]) cancelled = 1'b1;
        for (int w = 0; w < Cfg.IcacheWays; w++) begin
          if (u_dut.u_icache.way_hit[w] && int'(u_dut.u_icache.c1_hart_q) < 4) begin
            if (w == way) hit_way[u_dut.u_icache.c1_hart_q] = 1'b1;
            if (int'(u_dut.u_icache.c1_set) == set) hit_set[u_dut.u_icache.c1_hart_q] = 1'b1;
          end
        end
      end
      if (!busy && busy_q && cancelled) begin
        rr_ic_cancelled++;
        if ((hit_way & ~(4'(1) << g)) != 0) rr_ic_corner_way++;
        if ((hit_set & ~(4'(1) << g)) != 0) rr_ic_corner_set++;
      end
      busy_q = busy;
    end
  end
end

// Data cache: MSHR m refills for the harts that wait on it.
for (genvar g = 0; g < Cfg.NumMshr; g++) begin : g_rr_dc
  bit                live_q = 1'b0;
  logic        [3:0] cancelled = '0;  // harts cancelled while waiting on the MSHR
  logic        [3:0] hit_way = '0;
  logic        [3:0] hit_set = '0;
  int unsigned       set;
  int unsigned       way;
  always @(posedge clk_core) begin
    automatic bit live = u_dut.u_lsu.u_mem.u_mshr.state_q[g] != idscp_lsu_pkg::MshrFree;
    automatic int unsigned rh = int'(u_dut.u_lsu.rq_q.hart);
    if (running && rr_test()) begin
      if (live && !live_q) begin
        cancelled = '0;
        hit_way   = '0;
        hit_set   = '0;
      end
      if (live) begin
        set = int'(u_dut.u_lsu.u_mem.u_mshr.line_q[g][RrDcIdxW-1:0]);
        way = int'(u_dut.u_lsu.u_mem.u_mshr.way_q[g]);
        for (int h = 0; h < NumHarts; h++) begin
          if (u_dut.hart_cancel[h] && u_dut.u_lsu.u_hart.wait_valid_q[h] &&
              u_dut.u_lsu.u_hart.wait_reason_q[h] == idscp_lsu_pkg::WaitMshr &&
              int'(u_dut.u_lsu.u_hart.wait_mshr_q[h]) == g) begin
            cancelled[h] = 1'b1;
          end
        end
        if (u_dut.u_lsu.mem_lookup && u_dut.u_lsu.dc_hit && rh < 4) begin
          if (int'(u_dut.u_lsu.dc_hit_way) == way) hit_way[rh] = 1'b1;
          if (int'(u_dut.u_lsu.rq_q.addr[RrLineOffW+:RrDcIdxW]) == set) hit_set[rh] = 1'b1;
        end
      end
      if (!live && live_q && cancelled != 0) begin
        rr_dc_cancelled++;
        if ((hit_way & ~cancelled) != 0) rr_dc_corner_way++;
        if ((hit_set & ~cancelled) != 0) rr_dc_corner_set++;
      end
      live_q = live;
    end
  end
end

// Aimed stimulus: arming, the hold and its end.
typedef enum int unsigned {
  RrOff,
  RrWaitReset,    // armed: hart h not yet in reset for its restart
  RrWaitRelease,  // hart h in reset: the hold applies from its release on
  RrWaitHold,     // hart h released: the next refill burst of hart h is held
  RrHeld,         // held after its first beat, source raised: waiting for hart h's cancel
  RrRelease       // cancel seen: the hold ends RrReleaseDelay cycles later
} rr_state_e;

rr_state_e       rr_state = RrOff;
int unsigned     rr_hart = 0;
bit              rr_icache = 1'b0;
int unsigned     rr_arms_ic = 0;
int unsigned     rr_arms_dc = 0;
int unsigned     rr_holds_ic = 0;  // holds ended by the hart's cancel
int unsigned     rr_holds_dc = 0;
int unsigned     rr_holds_seen = 0;  // the driver's hold count at the last look
longint unsigned rr_since = 0;

// The refill IDs of hart h to hold in this cycle.
function automatic bit [255:0] rr_hold_ids(int unsigned h, bit icache);
  bit [255:0] ids = '0;
  if (icache) begin
    ids[{2'b00, 3'(IdClassIcacheRefill), 3'(h)}] = 1'b1;
  end else if (u_dut.u_lsu.u_hart.wait_valid_q[h] &&
               u_dut.u_lsu.u_hart.wait_reason_q[h] == idscp_lsu_pkg::WaitMshr) begin
    // The MSHR's demand refill, or its prefetch refill (index bit 2) that the hart merged into.
    ids[{2'b00, 3'(IdClassDcacheRefill), 3'(u_dut.u_lsu.u_hart.wait_mshr_q[h])}] = 1'b1;
    ids[{2'b00, 3'(IdClassDcacheRefill), 3'(u_dut.u_lsu.u_hart.wait_mshr_q[h])|3'd4}] = 1'b1;
  end
  return ids;
endfunction

// +rr_trace (see the top of this file).
bit rr_trace = 1'b0;
initial rr_trace = $test$plusargs("rr_trace") != 0;

always @(posedge clk_core) begin
  string line;
  if (running && rr_trace && rr_state inside {RrWaitHold, RrHeld, RrRelease}) begin
    line = $sformatf("RR %0d state %0d", cycle, rr_state);
    for (int h = 0; h < NumHarts; h++) begin
      line = {
        line,
        $sformatf(
            " h%0d:%0d/%0d/%0d",
            h,
            u_dut.u_lsu.u_hart.wait_valid_q[h],
            u_dut.u_lsu.u_hart.wait_reason_q[h],
            u_dut.u_lsu.u_hart.wait_mshr_q[h]
        )
      };
    end
    for (int m = 0; m < Cfg.NumMshr; m++) begin
      line = {line, $sformatf(" m%0d:%0d", m, u_dut.u_lsu.u_mem.u_mshr.state_q[m])};
    end
    if (m_arvalid && m_if.ar_ready) line = {line, $sformatf(" AR %02h %010h", m_arid, m_araddr)};
    if (m_if.r_valid && m_rready) line = {line, $sformatf(" R %02h", m_if.r_id)};
    $display("%s", line);
  end
end

function automatic void rr_fail(string msg);
  idscp_dv_report::error("top", $sformatf("refill restart: %s (cycle %0d)", msg, cycle));
endfunction

always @(posedge clk_core) begin
  idscp_irq_txn t;
  bit           cancel;
  if (running && rr_test()) begin
    cancel = u_dut.hart_cancel[rr_hart];
    unique case (rr_state)
      RrOff:         ;
      RrWaitReset:   if (cancel) rr_state = RrWaitRelease;
      RrWaitRelease: if (!cancel) rr_state = RrWaitHold;
      RrWaitHold: begin
        if (mem_agent.driver.r_holds != rr_holds_seen) begin
          rr_holds_seen                        = mem_agent.driver.r_holds;
          rr_state                             = RrHeld;
          rr_since                             = cycle;
          t                                    = new();
          t.src                                = RrIrqSrc;
          t.delay                              = 0;
          t.width                              = 2;
          irq_agent.driver.edge_mask[RrIrqSrc] = 1'b0;
          void'(irq_agent.driver.seq_mbx.try_put(t));
          idscp_dv_report::info("top", $sformatf(
                                "refill restart: %s refill of hart %0d (ID %02h) held at cycle %0d",
                                rr_icache ? "instruction-cache" : "data-cache",
                                rr_hart,
                                mem_agent.driver.r_held_id,
                                cycle
                                ));
        end else if (cancel) begin
          mem_agent.driver.r_hold_ids = '0;
          rr_state = RrOff;
          rr_fail($sformatf("hart %0d cancelled before its refill was held", rr_hart));
        end else begin
          mem_agent.driver.r_hold_ids = rr_hold_ids(rr_hart, rr_icache);
        end
      end
      RrHeld: begin
        if (cancel) begin
          rr_state = RrRelease;
          rr_since = cycle;
        end else if (cycle - rr_since > longint'(RrHoldMax)) begin
          rr_fail($sformatf(
                  "hart %0d not cancelled within %0d cycles of its held refill", rr_hart, RrHoldMax
                  ));
          mem_agent.driver.r_held = 1'b0;
          irq_ack_pulse[RrIrqSrc] = 1'b1;
          rr_state = RrOff;
        end
      end
      RrRelease: begin
        if (cycle - rr_since >= longint'(RrReleaseDelay)) begin
          mem_agent.driver.r_held = 1'b0;
          irq_ack_pulse[RrIrqSrc] = 1'b1;
          if (rr_icache) rr_holds_ic++;
          else rr_holds_dc++;
          rr_state = RrOff;
          idscp_dv_report::info(
              "top", $sformatf("refill restart: hold of hart %0d ended at cycle %0d", rr_hart, cycle
              ));
        end
      end
      default:       ;
    endcase
    if (is_store(ctrl_tr) && ctrl_tr.mem_addr == RrArmDev) begin
      if (rr_state != RrOff) rr_fail("RR_ARM written while a hold is armed");
      rr_hart   = 32'(ctrl_tr.mem_wdata[1:0]);
      rr_icache = ctrl_tr.mem_wdata[8];
      if (rr_hart >= NumHarts) begin
        rr_fail($sformatf("RR_ARM names hart %0d", rr_hart));
      end else begin
        rr_state = u_dut.hart_cancel[rr_hart] ? RrWaitRelease : RrWaitReset;
        if (rr_icache) rr_arms_ic++;
        else rr_arms_dc++;
      end
    end
  end
end

function automatic void refill_rst_end_checks();
  if (!rr_test()) return;
  checks++;
  idscp_dv_report::info("top", $sformatf(
                        {
                          "refill restart: %0d restarts; instruction cache %0d cancelled refills, ",
                          "%0d with another hart hitting the way (%0d the set); data cache %0d, %0d ",
                          "(%0d)"
                        },
                        rr_restarts,
                        rr_ic_cancelled,
                        rr_ic_corner_way,
                        rr_ic_corner_set,
                        rr_dc_cancelled,
                        rr_dc_corner_way,
                        rr_dc_corner_set
                        ));
  idscp_dv_report::info("top", $sformatf(
                        "refill restart: armed %0d instruction-cache and %0d data-cache holds, %0d and %0d ended by the cancel",
                        rr_arms_ic,
                        rr_arms_dc,
                        rr_holds_ic,
                        rr_holds_dc
                        ));
  if (rr_holds_ic != rr_arms_ic || rr_holds_dc != rr_arms_dc || rr_state != RrOff) begin
    rr_fail("an armed hold did not start, or did not end by its hart's cancel");
  end
  if (rr_arms_ic == 0 || rr_arms_dc == 0) rr_fail("no hold armed in one of the caches");
  if (rr_ic_corner_way == 0) begin
    idscp_dv_report::error("top", {
                           "refill restart: no instruction-cache refill of a restarted hart ",
                           "into a way another hart was hitting"
                           });
  end
  if (rr_dc_corner_way == 0) begin
    idscp_dv_report::error("top", {
                           "refill restart: no data-cache refill of a restarted hart into a ",
                           "way another hart was hitting"
                           });
  end
endfunction
