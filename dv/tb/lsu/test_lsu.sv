// Tests of the load-store unit:
//   lsu_random    every hart: loads and stores of all sizes (8 bytes with +zilsd), LR/SC pairs,
//                 AMOs and fences over
//                 the memory window (shared lines, lines of one set with more tags than ways),
//                 the DTCM, ITCM reads, its own device-window and register slots, and faulting
//                 accesses; the memory agent with random latency, back-pressure and reordering;
//   lsu_conflict  all harts on four shared lines and three tags of one set: LR/SC races, line
//                 conflicts between harts, stores hitting lines under refill;
//   lsu_errors    lsu_random plus an AXI4 read-error line (loads, LR and AMOs there fault) and
//                 a write-error range (imprecise write errors, events allowed);
//   lsu_stream    every hart loads consecutive 8-byte blocks (register-pair loads) of its
//                 own region at 20-cycle AXI latency without back-pressure; the refill
//                 bandwidth (AXI4 R bytes on data-cache refill IDs per cycle, as the top-level
//                 benchmark counts it, between 10 % and 90 % of the loads done) is measured
//                 against the specified 4 bytes per cycle. The width is that of the top-level
//                 streaming kernel that the target is measured with (test plan,
//                 stream_bytes_per_cycle): the unit takes one request per cycle, so word loads
//                 could consume at most 4 bytes per cycle, and every replay cycle would leave
//                 the stream below the target whatever the refill path does.
// lsu_stream: hart h streams from StreamBase + h * StreamStride.
localparam logic [31:0] StreamBase = 32'h8010_0000;
localparam logic [31:0] StreamStride = 32'h0000_8000;

task automatic gen_ops(int h, int unsigned n, bit conflict_only, bit errors);
  bit [31:0] mem_base = 32'h8001_0000;
  bit [31:0] way_step = 32'(Cfg.DcacheBytes / Cfg.DcacheWays);
  for (int unsigned i = 0; i < n; i++) begin
    int unsigned pick = $urandom_range(99);
    int unsigned where = $urandom_range(99);
    bit [31:0] a;
    // 8-byte loads and stores (Zilsd) only where a test enables them (+zilsd).
    lsu_size_e sz = lsu_size_e'($urandom_range(zilsd_en ? 3 : 2));
    bit [31:0] wd = $urandom;
    // Address by region.
    if (conflict_only || where < 30) begin
      a = hot[$urandom_range(7)] + 32'($urandom_range(7) * 4);
    end else if (where < 55) begin
      a = mem_base + 32'($urandom_range(4095) * 4);
    end else if (where < 63) begin
      a = mem_base + 32'h0004_0000 + way_step * 32'($urandom_range(2)) +
          32'($urandom_range(15) * 4);
    end else if (where < 78) begin
      a = DtcmBase + Cfg.DtcmBytes / 4 + 32'($urandom_range(255) * 4);
    end else if (where < 83) begin
      a = ItcmBase + 32'($urandom_range(63) * 4);
    end else if (where < 88) begin
      a = 32'h4000_0000 + 32'(h * 256) + 32'($urandom_range(63) * 4);
    end else if (where < 92) begin
      a = PeriphBase + 32'(h * 32) + 32'($urandom_range(7) * 4);
    end else if (where < 94 && errors) begin
      a = model.rd_err_lo + 32'($urandom_range(15) * 4);
    end else if (where < 96 && errors) begin
      a = model.wr_err_lo + 32'($urandom_range(63) * 4);
    end else begin
      case ($urandom_range(
          3
      ))
        0:       a = 32'h0300_0000;
        1:       a = DtcmBase + 32'h10;  // private window: firewall
        2:       a = ItcmBase + 32'h8;  // ITCM store: firewall
        default: a = 32'h4000_0000 + 32'(h * 256);
      endcase
      if (a == ItcmBase + 32'h8) begin
        hart_op[h].push_back(mk(h, LsuStore, a, LsuSizeWord, wd));
        continue;
      end
      if (a == 32'h4000_0000 + 32'(h * 256)) begin
        hart_op[h].push_back(mk(h, LsuAmo, a, LsuSizeWord, wd, AmoAdd));  // AMO outside
        continue;
      end
    end
    a = a & ~((32'd1 << sz) - 1);
    if (pick < 40) begin
      hart_op[h].push_back(mk(h, LsuLoad, a, sz, '0));
    end else if (pick < 72) begin
      hart_op[h].push_back(mk(h, LsuStore, a, sz, wd));
    end else if (pick < 84) begin
      a = (model.region(a) inside {RegionMem, RegionDtcm} && !model.in_wr_err(a)) ? a :
          hot[$urandom_range(7)];
      a = a & ~32'h3;
      hart_op[h].push_back(mk(h, LsuLr, a, LsuSizeWord, '0));
      if ($urandom_range(2) == 0) hart_op[h].push_back(mk(h, LsuLoad, a ^ 32'h4, LsuSizeWord, '0));
      hart_op[h].push_back(mk(h, LsuSc, ($urandom_range(7) == 0) ? (a ^ 32'h8) : a, LsuSizeWord, wd
                           ));
    end else if (pick < 96) begin
      a = (model.region(a) inside {RegionMem, RegionDtcm} && !model.in_wr_err(a)) ? a :
          hot[$urandom_range(7)];
      hart_op[h].push_back(
          mk(h, LsuAmo, a & ~32'h3, LsuSizeWord, wd, idscp_amo_e'($urandom_range(9, 1))));
    end else if (pick < 99) begin
      hart_op[h].push_back(mk(h, LsuFence, '0, LsuSizeWord, '0));
    end else begin
      hart_op[h].push_back(mk(h, LsuFenceI, '0, LsuSizeWord, '0));
    end
  end
endtask

// Four shared lines, the last three in one set with different tags.
function automatic void init_hot();
  bit [31:0] way_step = 32'(Cfg.DcacheBytes / Cfg.DcacheWays);
  for (int i = 0; i < 8; i++) begin
    hot[i] = 32'h8000_0000 + ((i < 2) ? 32'(i * 32) : way_step * 32'(i / 2)) + 32'((i % 2) * 64);
  end
endfunction

// The random stream of a test name: a trailing _s<N> (a seed pinned by its list line) is
// dropped, and lsu_conflict_zilsd is lsu_conflict with +zilsd.
function automatic string stream_name(string name);
  int n = name.len();
  int i = n - 1;
  while (i > 0 && name[i] >= "0" && name[i] <= "9") i--;
  if (i > 1 && i < n - 1 && name[i] == "s" && name[i-1] == "_") name = name.substr(0, i - 2);
  if (name == "lsu_conflict_zilsd") name = "lsu_conflict";
  return name;
endfunction

task automatic run_test(string full_name, int unsigned ops);
  string                  name = stream_name(full_name);
  bit                     conflict_only = (name == "lsu_conflict");
  bit                     errors = (name == "lsu_errors");
  bit              [31:0] way_step = 32'(Cfg.DcacheBytes / Cfg.DcacheWays);
  longint unsigned        start_cyc;
  longint unsigned        stream_end;
  longint unsigned        stream_refill0;
  longint unsigned        win_start = 0;
  longint unsigned        win_end = 0;
  longint unsigned        win_refill0 = 0;
  longint unsigned        win_bytes = 0;
  int unsigned            guard = 0;
  // The random streams by name (+zilsd adds 8-byte accesses to any of them); any other name is
  // a test this testbench does not have.
  if (!(name inside {"lsu_random", "lsu_random_zilsd", "lsu_probe_merge_zilsd", "lsu_conflict",
                     "lsu_errors", "lsu_stream"})) begin
    idscp_dv_report::error("tb_lsu", $sformatf("unknown test %s", name));
    return;
  end
  init_hot();
  if (name == "lsu_stream") begin
    mem_agent.cfg.read_latency = 20;
    mem_agent.cfg.write_latency = 20;
    issue_pct = 100;
    for (int h = 0; h < NumHarts; h++) begin
      for (int unsigned i = 0; i < ops; i++) begin
        hart_op[h].push_back(
            mk(h, LsuLoad, StreamBase + 32'(h) * StreamStride + 32'(i * 8), LsuSizeDouble, '0));
      end
    end
  end else begin
    mem_agent.cfg.read_latency  = $urandom_range(20, 3);
    mem_agent.cfg.write_latency = $urandom_range(20, 3);
    mem_agent.cfg.set_backpressure(70);
    if (errors) begin
      model.rd_err_lo = 32'h8003_0000;
      model.rd_err_hi = 32'h8003_0020;
      model.wr_err_lo = 32'h8003_1000;
      model.wr_err_hi = 32'h8003_10FF;
      mem_agent.cfg.add_error(64'h8003_0000, 64'h8003_003F, 2'b10, 1'b1, 1'b0);
      mem_agent.cfg.add_error(64'h8003_1000, 64'h8003_10FF, 2'b11, 1'b0, 1'b1);
      err_sb.allow(ErrSrcBusRead);
      err_sb.allow(ErrSrcBusWrite);
    end
    for (int h = 0; h < NumHarts; h++) gen_ops(h, ops, conflict_only, errors);
  end
  start_cyc = cyc;
  stream_refill0 = refill_bytes;
  while (guard < 3_000_000) begin
    int unsigned left = 0;
    for (int h = 0; h < NumHarts; h++) left += hart_op[h].size();
    if (left == 0 && !issued) break;
    // Steady-state window of the streaming test: from 10 % to 90 % of the operations done.
    if (done_ops >= NumHarts * ops / 10 && win_start == 0) begin
      win_start   = cyc;
      win_refill0 = refill_bytes;
    end
    if (done_ops >= NumHarts * ops * 9 / 10 && win_end == 0) begin
      win_end   = cyc;
      win_bytes = refill_bytes - win_refill0;
    end
    @(posedge clk);
    guard++;
  end
  stream_end = cyc;
  drain_and_compare();
  void'(tb_check(done_ops >= NumHarts * ops, $sformatf("only %0d operations completed", done_ops)));
  idscp_dv_report::info("tb_lsu", $sformatf(
                        {
                          "%0d operations, %0d replays, %0d faults, SC %0d ok / %0d failed, %0d ",
                          "cycles"
                        },
                        done_ops,
                        replays,
                        faults_seen,
                        sc_ok,
                        sc_fail,
                        cyc - start_cyc
                        ));
  if (name == "lsu_stream") begin
    real bw = real'(win_bytes) / real'(win_end - win_start);
    real ld = real'(load_bytes) / real'(stream_end - start_cyc);
    idscp_dv_report::info(
        "tb_lsu", $sformatf(
        "BENCH lsu_stream_refill_bytes_per_cycle %0.3f target 4 (loads %0.3f bytes/cycle)", bw, ld
        ));
    void'(tb_check(
        bw >= 4.0,
        $sformatf(
            "streaming loads at 20-cycle latency: %0.3f refill bytes/cycle, specified 4", bw)
    ));
  end else begin
    void'(tb_check(replays > 0 && sc_ok > 0, "no replay or no successful SC exercised"));
  end
endtask

// Drain: fences on every hart push the store buffer out; then every memory-window byte the
// harts wrote must have reached the AXI4 memory.
task automatic drain_and_compare();
  for (int h = 0; h < NumHarts; h++) hart_op[h].push_back(mk(h, LsuFence, '0, LsuSizeWord, '0));
  while (ops_left() != 0 || issued) @(posedge clk);
  repeat (50) @(posedge clk);
  // Memory-window bytes written by the harts must have reached the AXI4 memory.
  foreach (model.mem.bytes[a]) begin
    if (a >= 64'h8000_0000 && !model.in_wr_err(32'(a))) begin
      void'(tb_check(
          mem_agent.mem.read_byte(
              a
          ) == model.mem.bytes[a],
          $sformatf(
              "memory byte %08h: %02h, model %02h",
              a,
              mem_agent.mem.read_byte(
                  a
              ),
              model.mem.bytes[a])
      ));
    end
  end
endtask

// Operations not yet completed over all harts.
function automatic int unsigned ops_left();
  int unsigned n = 0;
  for (int h = 0; h < NumHarts; h++) n += hart_op[h].size();
  return n;
endfunction

// Waits until hart h has completed every queued operation (guarded by the watchdog).
task automatic wait_hart_done(int h);
  while (hart_op[h].size() != 0 || (issued && issued_hart == h)) @(posedge clk);
endtask
