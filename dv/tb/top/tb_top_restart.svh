// Top-level testbench, included in module tb_top: probes, stimulus and checks of the tests of
// hart restart, context hand-over and watchdog recovery (tests top_rst_*). All probes are
// read-only hierarchical references. restart_end_checks() runs at the end of every test and
// checks only the tests this file names.
// - Restart count: rising edges of each hart's cancel line (hart run controller, reset phase)
//   are counted and, for the directed tests, compared with the restarts the program makes.
// - Watchdog: rising edges of each hart's synchronized timeout and any rise of
//   sys_reset_req_o; a top_rst_ test fails if the system reset request ever rises.
// - Debug device: a control-core store of a hart index to RstDbgHaltAddr makes the APB agent
//   write the debug module's HALT register for that compute hart (mhartid h + 1).
// - Benchmarks (+bench): a control-core store to RstBenchPcAddr names the restart pc of the
//   next measurement. ctq_broadcast_cycles runs from the crossbar's acceptance of a CONFIG
//   write to the last destination hart's first instruction-cache request at that pc;
//   hart_restart_cycles from the acceptance of a HART_CTRL write with RESTART to the
//   restarted hart's first request at that pc.
// - Start pc (top_rst_pc): at each fall of a hart's reset line from the hart run controller,
//   the hart's first instruction-cache request that the cache accepts must be at the pc that
//   the controller's registers, as the control core wrote them (tb_top_hrc_shadow), give for
//   that release: HART_RESTART_PC after a restart sequence, else HART_BOOT_PC. Every store of
//   the hart to its mailbox's result word must then be the word of the code at that pc
//   (RstPcRestartWord at the restart entry, RstPcBootWord at the image's entry:
//   top_rst_pc.h), and the count of both checks per hart must match the program's releases.

localparam logic [31:0] RstDbgHaltAddr = 32'h4000_0040;
localparam logic [31:0] RstBenchPcAddr = 32'h4000_0044;
localparam logic [31:0] RstCtqConfigAddr = 32'h0200_2000;
localparam logic [31:0] RstHrcBase = 32'h0200_1000;
localparam int unsigned RstBroadcastTarget = 200;

int unsigned rst_cancel_rises[NumHarts];
int unsigned rst_timeout_rises[NumHarts];
bit rst_sys_reset_seen = 1'b0;
logic [NumHarts-1:0] rst_cancel_q = '0;
logic [NumHarts-1:0] rst_timeout_q = '0;
bit rst_probe_init = 1'b0;

// Benchmark state: the pc being waited for, the start cycle, the harts still to fetch.
logic [31:0] rst_bench_pc = '0;
bit rst_bench_pc_set = 1'b0;
longint unsigned rst_bench_t0 = 0;
bit rst_bench_armed = 1'b0;
bit rst_bench_is_bcast = 1'b0;
logic [3:0] rst_bench_wait = '0;  // one bit per hart, four wide in every configuration
longint unsigned rst_bench_last = 0;
longint unsigned rst_bcast_cycles[$];
longint unsigned rst_restart_cycles[$];

// Start pc state (top_rst_pc).
localparam logic [31:0] RstPcBootWord = 32'hA;
localparam logic [31:0] RstPcRestartWord = 32'hB;
tb_top_hrc_shadow rst_pc_hrc;
logic [NumHarts-1:0] rst_pc_rst_q = '1;
bit rst_pc_wait[NumHarts];  // the hart's first fetch after a release is still to come
bit rst_pc_restarted[NumHarts];  // its latest release ended a restart sequence
int unsigned rst_pc_fetches[NumHarts];
int unsigned rst_pc_words[NumHarts];

function automatic bit rst_pc_test();
  return test_name == "top_rst_pc";
endfunction

function automatic bit rst_test();
  return test_name.len() >= 8 && test_name.substr(0, 7) == "top_rst_";
endfunction

// Debug halt requests from the program, served one at a time by the APB agent.
mailbox #(int unsigned) rst_dbg_mbx = new();

initial begin
  int unsigned h;
  bit          slverr;
  forever begin
    rst_dbg_mbx.get(h);
    apb_agent.write(32'h010, 32'(1) << (h + 1), 4'hF, slverr);
    idscp_dv_report::info("top", $sformatf("restart: debug HALT of hart %0d (slverr %0d)", h, slverr
                          ));
  end
end

always @(posedge clk_core) begin
  if (running) begin
    // The first sample only loads the previous values: harts leave reset with cancel high.
    for (int unsigned h = 0; h < NumHarts; h++) begin
      if (rst_probe_init && u_dut.hart_cancel[h] && !rst_cancel_q[h]) rst_cancel_rises[h]++;
      if (rst_probe_init && u_dut.wdt_hart_timeout[h] && !rst_timeout_q[h]) begin
        rst_timeout_rises[h]++;
      end
    end
    rst_cancel_q   = u_dut.hart_cancel;
    rst_timeout_q  = u_dut.wdt_hart_timeout;
    rst_probe_init = 1'b1;
    if (sys_reset_req) rst_sys_reset_seen = 1'b1;
    // Control-core device stores (retirement trace).
    if (is_store(ctrl_tr)) begin
      if (ctrl_tr.mem_addr == RstDbgHaltAddr) void'(rst_dbg_mbx.try_put(int'(ctrl_tr.mem_wdata)));
      if (ctrl_tr.mem_addr == RstBenchPcAddr) begin
        rst_bench_pc     = ctrl_tr.mem_wdata;
        rst_bench_pc_set = 1'b1;
      end
    end
    if (bench_on) rst_bench_sample();
    if (rst_pc_test()) rst_pc_sample();
  end
end

// The first accepted fetch after each release, and the result-word stores of the compute
// harts (retirement records), against the shadow of the controller's registers.
function automatic void rst_pc_sample();
  if (rst_pc_hrc == null) begin
    rst_pc_hrc = new(NumHarts);
    for (int unsigned h = 0; h < NumHarts; h++) begin
      rst_pc_wait[h]      = 1'b0;
      rst_pc_restarted[h] = 1'b0;
      rst_pc_fetches[h]   = 0;
      rst_pc_words[h]     = 0;
    end
  end
  if (is_store(ctrl_tr)) begin
    rst_pc_hrc.ctrl_store(ctrl_tr.mem_addr, ctrl_tr.mem_wdata, tb_top_trace::store_bytes(
                          ctrl_tr.insn));
  end
  for (int unsigned h = 0; h < NumHarts; h++) begin
    if (!u_dut.hart_ctrl[h].rst_req && rst_pc_rst_q[h]) rst_pc_wait[h] = 1'b1;
    rst_pc_rst_q[h] = u_dut.hart_ctrl[h].rst_req;
  end
  if (u_dut.ic_req_valid && u_dut.ic_req_ready && rst_pc_wait[int'(u_dut.ic_req.hart)]) begin
    int unsigned h = int'(u_dut.ic_req.hart);
    logic [31:0] pc = rst_pc_hrc.release_pc(h);
    rst_pc_restarted[h] = rst_pc_hrc.restart_seq[h];
    void'(rst_pc_hrc.take_release_pc(h));
    rst_pc_wait[h] = 1'b0;
    rst_pc_fetches[h]++;
    checks++;
    if (u_dut.ic_req.addr != {pc[31:3], 3'b000}) begin
      idscp_dv_report::error("top", $sformatf(
                             "start pc: hart %0d first fetch at %08h after its %s, expected %08h",
                             h,
                             u_dut.ic_req.addr,
                             rst_pc_restarted[h] ? "restart" : "release",
                             {
                               pc[31:3], 3'b000
                             }
                             ));
    end else begin
      idscp_dv_report::info("top", $sformatf(
                            "start pc: hart %0d first fetch at %08h after its %s",
                            h,
                            pc,
                            rst_pc_restarted[h] ? "restart" : "release"
                            ));
    end
  end
  if (is_store(cmp_tr) && int'(cmp_hart) < NumHarts) begin
    int unsigned h = int'(cmp_hart);
    if (cmp_tr.mem_addr == MboxBase + 32'(MboxStride * h + MboxResultOff)) begin
      logic [31:0] want = rst_pc_restarted[h] ? RstPcRestartWord : RstPcBootWord;
      rst_pc_words[h]++;
      checks++;
      if (cmp_tr.mem_wdata != want) begin
        idscp_dv_report::error("top", $sformatf(
                               "start pc: hart %0d stored %08h at %08h (pc %08h), expected %08h",
                               h,
                               cmp_tr.mem_wdata,
                               cmp_tr.mem_addr,
                               cmp_tr.pc,
                               want
                               ));
      end
    end
  end
endfunction

// Crossbar acceptance of a control-core write and the compute core's fetch requests.
function automatic void rst_bench_sample();
  for (int r = 0; r < int'(idscp_reg_pkg::PeriphNumReq); r++) begin
    idscp_reg_req_t q = u_dut.rreq[r];
    if (!(u_dut.rreq_valid[r] && u_dut.rreq_ready[r] && q.we && rst_bench_pc_set)) continue;
    if (q.addr == RstCtqConfigAddr) begin
      rst_bench_armed    = 1'b1;
      rst_bench_is_bcast = 1'b1;
      rst_bench_t0       = cycle;
      rst_bench_wait     = 4'(q.wdata[NumHarts-1:0]);
    end else if (q.addr >= RstHrcBase && q.addr < RstHrcBase + 32'(16 * NumHarts) &&
                 q.addr[3:0] == 4'h0 && q.wdata[3]) begin
      rst_bench_armed                   = 1'b1;
      rst_bench_is_bcast                = 1'b0;
      rst_bench_t0                      = cycle;
      rst_bench_wait                    = '0;
      rst_bench_wait[int'(q.addr[5:4])] = 1'b1;
    end
  end
  if (rst_bench_armed && u_dut.ic_req_valid && u_dut.ic_req_ready &&
      u_dut.ic_req.addr == {rst_bench_pc[31:3], 3'b000} &&
      rst_bench_wait[int'(u_dut.ic_req.hart)]) begin
    rst_bench_wait[int'(u_dut.ic_req.hart)] = 1'b0;
    if (rst_bench_wait == '0) begin
      rst_bench_armed = 1'b0;
      if (rst_bench_is_bcast) rst_bcast_cycles.push_back(cycle - rst_bench_t0);
      else rst_restart_cycles.push_back(cycle - rst_bench_t0);
      idscp_dv_report::info("top", $sformatf(
                            "restart bench: %s %0d cycles",
                            rst_bench_is_bcast ? "broadcast" : "restart",
                            cycle - rst_bench_t0
                            ));
      rst_bench_pc_set = 1'b0;
    end
  end
endfunction

// Expected cancel rises per hart of the directed tests, from the programs.
function automatic int rst_expected_cancels(int unsigned h);
  if (test_name == "top_rst_crc") begin
    // hart 1 by RESTART, hart 0 with RESTART_HOLD, the last hart with a context.
    if (h == 0) return 1;
    if (h == 1) return (NumHarts == 2) ? 2 : 1;
    if (h == NumHarts - 1) return 1;
    return 0;
  end
  if (test_name == "top_rst_wdt") return (h == 1) ? 1 : 0;
  if (test_name == "top_rst_sw" || test_name == "top_rst_bench_bcast") return 0;
  // hart 0: from the debug halt, the back-to-back pair, the restart held twice; hart 1 once.
  if (test_name == "top_rst_bad") return (h == 0) ? 3 : ((h == 1) ? 1 : 0);
  if (test_name == "top_rst_bench_restart") return (h == 0) ? 1 : 0;
  // hart 0 by RESTART and twice with RESTART_HOLD; the last hart once from running (its
  // cancel stays high from the complex's reset through its first restart).
  if (test_name == "top_rst_pc") return (h == 0) ? 3 : ((h == NumHarts - 1) ? 1 : 0);
  return -1;
endfunction

function automatic void restart_end_checks();
  if (!rst_test()) return;
  for (int unsigned h = 0; h < NumHarts; h++) begin
    int e = rst_expected_cancels(h);
    idscp_dv_report::info("top", $sformatf(
                          "restart: hart %0d cancel rises %0d, timeouts %0d",
                          h,
                          rst_cancel_rises[h],
                          rst_timeout_rises[h]
                          ));
    if (e >= 0) begin
      checks++;
      if (rst_cancel_rises[h] != e) begin
        idscp_dv_report::error(
            "top", $sformatf(
            "restart: hart %0d restarted %0d times, expected %0d", h, rst_cancel_rises[h], e));
      end
    end
  end
  checks++;
  if (rst_sys_reset_seen) idscp_dv_report::error("top", "restart: sys_reset_req_o rose");
  if (rst_pc_test()) begin
    for (int unsigned h = 0; h < NumHarts; h++) begin
      // hart 0: the release at HART_BOOT_PC and three restarts; the last hart: two restarts.
      int unsigned want = (h == 0) ? 4 : ((h == NumHarts - 1) ? 2 : 0);
      checks++;
      if (rst_pc_hrc == null || rst_pc_fetches[h] != want || rst_pc_words[h] != want) begin
        idscp_dv_report::error("top", $sformatf(
                               "start pc: hart %0d: %0d fetches, %0d words, expected %0d each",
                               h,
                               (rst_pc_hrc == null) ? 0 : rst_pc_fetches[h],
                               (rst_pc_hrc == null) ? 0 : rst_pc_words[h],
                               want
                               ));
      end
    end
  end
  if (test_name == "top_rst_wdt") begin
    for (int unsigned h = 0; h < NumHarts; h++) begin
      checks++;
      if (rst_timeout_rises[h] != ((h == 1) ? 1 : 0)) begin
        idscp_dv_report::error("top", $sformatf(
                               "restart: hart %0d watchdog timeouts %0d", h, rst_timeout_rises[h]));
      end
    end
  end
  if (bench_on && test_name == "top_rst_bench_bcast") begin
    longint unsigned worst = 0;
    checks++;
    if (rst_bcast_cycles.size() != 2) begin
      idscp_dv_report::error(
          "top", $sformatf(
          "restart bench: %0d broadcasts measured, expected 2", rst_bcast_cycles.size()));
    end else begin
      foreach (rst_bcast_cycles[i]) if (rst_bcast_cycles[i] > worst) worst = rst_bcast_cycles[i];
      $display("BENCH ctq_broadcast_cycles_idle %0d target %0d", rst_bcast_cycles[0],
               RstBroadcastTarget);
      $display("BENCH ctq_broadcast_cycles_running %0d target %0d", rst_bcast_cycles[1],
               RstBroadcastTarget);
      $display("BENCH ctq_broadcast_cycles %0d target %0d", worst, RstBroadcastTarget);
      if (worst > longint'(RstBroadcastTarget)) begin
        idscp_dv_report::error(
            "top", $sformatf(
            "restart bench: broadcast %0d cycles misses its target %0d", worst, RstBroadcastTarget
            ));
      end
    end
  end
  if (bench_on && test_name == "top_rst_bench_restart") begin
    checks++;
    if (rst_restart_cycles.size() != 1) begin
      idscp_dv_report::error(
          "top", $sformatf(
          "restart bench: %0d restarts measured, expected 1", rst_restart_cycles.size()));
    end else begin
      $display("BENCH hart_restart_cycles %0d", rst_restart_cycles[0]);
    end
  end
endfunction
