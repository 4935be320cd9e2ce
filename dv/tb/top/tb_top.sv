// Top-level testbench of Idaho-SCP: idscp_top in configuration Config with clk_core at 400 MHz,
// clk_aon at 100 MHz (random phase), the AXI4 memory agent on m_axi (the compute image
// preloaded at its memory-window SoC addresses) and the AXI4 requester agent on s_axi, which
// boot-loads the control image into the ITCM and DTCM before ctrl_fetch_en_i rises.
// The test ends when the control core stores to tohost (0x0010_0000, sw/link/ctrl.ld): code 0
// passes. Both cores' retirement records (read-only hierarchical probes of u_ctrl.trace_o and
// u_cmp.trace_o / trace_hart_o) go to trace.log, drive the console (TOP_CONSOLE), the
// benchmark markers and the checks of the compute harts' mailbox stores, and are compared with
// the reference model (tb_top_retire.svh; +no_retire_cmp turns the comparison off).
// Plusargs: +hex_ctrl=<control image> (or +hex=), +hex_cmp=<compute image>, paths relative to
// the repository root; +axi_lat=<cycles> (default 3, 20 with +bench); +axi_bp=<ready percent>
// (default 80, 100 with +bench: no back-pressure); +mem_win_base=<hex SoC address> (default
// 1080000000, the mapping the top_ programs set); +bench (print the BENCH lines);
// +test=<name> (top_stream*: check each hart's sum); +max_cycles=<n> (watchdog); +axi_hostile
// (the memory agent's hostile schedule, idscp_axi_mem_hostile, and a hostile legal requester on
// the subordinate for the boot load).
// The APB4 debug port is driven by the APB agent (apb_agent) and the interrupt sources by the
// interrupt agent (irq_agent). Testbench interrupt devices in the device window, written by
// any core: TOP_IRQ_RAISE (bits 5:0 source, bit 7 edge, bits 23:8 delay in cycles) makes the
// agent raise that source; TOP_IRQ_ACK (bits 5:0 source) acknowledges it (a level source
// drops). Each raise cycle is kept for the latency figures.
module tb_top #(
    parameter int unsigned Config = 0
);

  import idscp_pkg::*;
  import idscp_axi_pkg::*;
  import idscp_dv_pkg::*;
  import tb_top_pkg::*;

  localparam idscp_cfg_pkg::idscp_cfg_t Cfg = idscp_cfg_pkg::get_cfg(Config);
  localparam int unsigned NumHarts = Cfg.NumHarts;
  localparam int unsigned NumIrqSrc = Cfg.NumIrqSrc;

  // Addresses shared with the programs (sw/link/*.ld, dv/tests/cases/top_common.h).
  localparam logic [31:0] TohostCtrl = 32'h0010_0000;
  localparam logic [31:0] TohostCmp = 32'h8001_0000;
  localparam logic [31:0] ConsoleAddr = 32'h4000_0000;
  localparam logic [31:0] IrqRaiseAddr = 32'h4000_0010;
  localparam logic [31:0] IrqAckAddr = 32'h4000_0014;
  localparam logic [31:0] MarkBase = 32'h8004_0100;
  localparam logic [31:0] StreamBase = 32'h8010_0000;
  localparam int unsigned StreamBytes = 32'h0001_0000;
  localparam int unsigned StreamStride = 32'h0001_1000;
  localparam logic [31:0] MboxBase = DtcmBase + 32'(Cfg.DtcmBytes / 4);
  localparam int unsigned MboxStride = 16;
  localparam int unsigned MboxResultOff = 4;

  // ------------------------------------------------------------------------------------------
  // Clocks and resets
  // ------------------------------------------------------------------------------------------
  logic clk_core;
  logic clk_aon;
  logic rst_core_n;
  logic rst_aon_n;
  logic ctrl_fetch_en;

  initial begin
    clk_core = 1'b0;
    forever #1250ps clk_core = ~clk_core;
  end

  // A simulator resets an asynchronously reset flop only on an edge of its reset. The complex's
  // second reset synchronizer takes a reset made from the first one's voters and NDMRESET, which
  // may start at its random initial value 0, so that it sees its first assertion only at the
  // first clock edge (with the reset low, as the silicon's level-sensitive reset pins would see
  // it from time 0). The design's assertions therefore start after the second clock edge.
  initial begin
    $assertoff;
    repeat (2) @(posedge clk_core);
    $asserton;
  end

  // clk_aon: 100 MHz with a random phase against clk_core (asynchronous domains), through a
  // testbench clock gate (clk_aon_en, open unless a test pauses the clock; tb_top_xbar.svh
  // changes it only while clk_aon_free is low, so that clk_aon never has a short pulse).
  logic clk_aon_free;
  logic clk_aon_en = 1'b1;
  initial begin
    int unsigned phase_ps;
    clk_aon_free = 1'b0;
    phase_ps     = $urandom_range(9999);
    repeat (phase_ps) #1ps;
    forever #5000ps clk_aon_free = ~clk_aon_free;
  end
  assign clk_aon = clk_aon_free && clk_aon_en;

  idscp_dv_watchdog #(.DefaultMaxCycles(3_000_000)) u_watchdog (.clk_i(clk_core));

  // ------------------------------------------------------------------------------------------
  // Design
  // ------------------------------------------------------------------------------------------
  idscp_axi_if m_if (
      .clk_i (clk_core),
      .rst_ni(rst_core_n)
  );
  idscp_axi_if s_if (
      .clk_i (clk_core),
      .rst_ni(rst_core_n)
  );
  idscp_apb_if apb_if (
      .clk_i (clk_core),
      .rst_ni(rst_core_n)
  );
  idscp_irq_if irq_if (
      .clk_i (clk_core),
      .rst_ni(rst_core_n)
  );

  logic [  MgrIdW-1:0] m_awid;
  logic [MgrAddrW-1:0] m_awaddr;
  logic [         7:0] m_awlen;
  logic [         2:0] m_awsize;
  logic [         1:0] m_awburst;
  logic                m_awlock;
  logic [         3:0] m_awcache;
  logic [         2:0] m_awprot;
  logic [         3:0] m_awqos;
  logic                m_awvalid;
  logic [MgrDataW-1:0] m_wdata;
  logic [MgrStrbW-1:0] m_wstrb;
  logic                m_wlast;
  logic                m_wvalid;
  logic                m_bready;
  logic [  MgrIdW-1:0] m_arid;
  logic [MgrAddrW-1:0] m_araddr;
  logic [         7:0] m_arlen;
  logic [         2:0] m_arsize;
  logic [         1:0] m_arburst;
  logic                m_arlock;
  logic [         3:0] m_arcache;
  logic [         2:0] m_arprot;
  logic [         3:0] m_arqos;
  logic                m_arvalid;
  logic                m_rready;
  logic [  SubIdW-1:0] s_bid;
  logic [         1:0] s_bresp;
  logic                s_bvalid;
  logic                s_awready;
  logic                s_wready;
  logic                s_arready;
  logic [  SubIdW-1:0] s_rid;
  logic [SubDataW-1:0] s_rdata;
  logic [         1:0] s_rresp;
  logic                s_rlast;
  logic                s_rvalid;
  logic [        31:0] apb_prdata;
  logic                apb_pready;
  logic                apb_pslverr;
  logic                err_uncorrectable;
  logic                err_fatal;
  logic                sys_reset_req;
  logic                err_ruser;  // RUSER poison of one beat (tb_top_errors.svh)
  // Debug enable, timebase tick and SoC status (tb_top_integ.svh drives and checks them)
  logic                dbg_en = 1'b1;
  logic                mtime_tick = 1'b0;
  logic                doorbell;
  logic                ctrl_halted;
  logic                ctrl_sleeping;
  logic [NumHarts-1:0] hart_halted;
  logic [NumHarts-1:0] hart_sleeping;

  idscp_top #(
      .Config(Config)
  ) u_dut (
      .clk_core_i         (clk_core),
      .rst_core_ni        (rst_core_n),
      .clk_aon_i          (clk_aon),
      .rst_aon_ni         (rst_aon_n),
      .test_mode_i        (1'b0),
      .scan_en_i          (1'b0),
      .mtime_tick_i       (mtime_tick),
      .boot_addr_i        (32'h0000_0000),
      .ctrl_fetch_en_i    (ctrl_fetch_en),
      .m_axi_awid_o       (m_awid),
      .m_axi_awaddr_o     (m_awaddr),
      .m_axi_awlen_o      (m_awlen),
      .m_axi_awsize_o     (m_awsize),
      .m_axi_awburst_o    (m_awburst),
      .m_axi_awlock_o     (m_awlock),
      .m_axi_awcache_o    (m_awcache),
      .m_axi_awprot_o     (m_awprot),
      .m_axi_awqos_o      (m_awqos),
      .m_axi_awvalid_o    (m_awvalid),
      .m_axi_awready_i    (m_if.aw_ready),
      .m_axi_wdata_o      (m_wdata),
      .m_axi_wstrb_o      (m_wstrb),
      .m_axi_wlast_o      (m_wlast),
      .m_axi_wvalid_o     (m_wvalid),
      .m_axi_wready_i     (m_if.w_ready),
      .m_axi_bid_i        (m_if.b_id[MgrIdW-1:0]),
      .m_axi_bresp_i      (m_if.b_resp),
      .m_axi_bvalid_i     (m_if.b_valid),
      .m_axi_bready_o     (m_bready),
      .m_axi_arid_o       (m_arid),
      .m_axi_araddr_o     (m_araddr),
      .m_axi_arlen_o      (m_arlen),
      .m_axi_arsize_o     (m_arsize),
      .m_axi_arburst_o    (m_arburst),
      .m_axi_arlock_o     (m_arlock),
      .m_axi_arcache_o    (m_arcache),
      .m_axi_arprot_o     (m_arprot),
      .m_axi_arqos_o      (m_arqos),
      .m_axi_arvalid_o    (m_arvalid),
      .m_axi_arready_i    (m_if.ar_ready),
      .m_axi_rid_i        (m_if.r_id[MgrIdW-1:0]),
      .m_axi_rdata_i      (m_if.r_data),
      .m_axi_rresp_i      (m_if.r_resp),
      .m_axi_rlast_i      (m_if.r_last),
      .m_axi_rvalid_i     (m_if.r_valid),
      .m_axi_ruser_i      (err_ruser),
      .m_axi_rready_o     (m_rready),
      .s_axi_awid_i       (s_if.aw_id[SubIdW-1:0]),
      .s_axi_awaddr_i     (s_if.aw_addr[SubAddrW-1:0]),
      .s_axi_awlen_i      (s_if.aw_len),
      .s_axi_awsize_i     (s_if.aw_size),
      .s_axi_awburst_i    (s_if.aw_burst),
      .s_axi_awlock_i     (s_if.aw_lock),
      .s_axi_awcache_i    (s_if.aw_cache),
      .s_axi_awprot_i     (s_if.aw_prot),
      .s_axi_awqos_i      (s_if.aw_qos),
      .s_axi_awvalid_i    (s_if.aw_valid),
      .s_axi_awready_o    (s_awready),
      .s_axi_wdata_i      (s_if.w_data[SubDataW-1:0]),
      .s_axi_wstrb_i      (s_if.w_strb[SubStrbW-1:0]),
      .s_axi_wlast_i      (s_if.w_last),
      .s_axi_wvalid_i     (s_if.w_valid),
      .s_axi_wready_o     (s_wready),
      .s_axi_bid_o        (s_bid),
      .s_axi_bresp_o      (s_bresp),
      .s_axi_bvalid_o     (s_bvalid),
      .s_axi_bready_i     (s_if.b_ready),
      .s_axi_arid_i       (s_if.ar_id[SubIdW-1:0]),
      .s_axi_araddr_i     (s_if.ar_addr[SubAddrW-1:0]),
      .s_axi_arlen_i      (s_if.ar_len),
      .s_axi_arsize_i     (s_if.ar_size),
      .s_axi_arburst_i    (s_if.ar_burst),
      .s_axi_arlock_i     (s_if.ar_lock),
      .s_axi_arcache_i    (s_if.ar_cache),
      .s_axi_arprot_i     (s_if.ar_prot),
      .s_axi_arqos_i      (s_if.ar_qos),
      .s_axi_arvalid_i    (s_if.ar_valid),
      .s_axi_arready_o    (s_arready),
      .s_axi_rid_o        (s_rid),
      .s_axi_rdata_o      (s_rdata),
      .s_axi_rresp_o      (s_rresp),
      .s_axi_rlast_o      (s_rlast),
      .s_axi_rvalid_o     (s_rvalid),
      .s_axi_rready_i     (s_if.r_ready),
      .apb_psel_i         (apb_if.psel),
      .apb_penable_i      (apb_if.penable),
      .apb_pwrite_i       (apb_if.pwrite),
      .apb_paddr_i        (apb_if.paddr[11:0]),
      .apb_pwdata_i       (apb_if.pwdata),
      .apb_pstrb_i        (apb_if.pstrb),
      .apb_pprot_i        (apb_if.pprot),
      .apb_prdata_o       (apb_prdata),
      .apb_pready_o       (apb_pready),
      .apb_pslverr_o      (apb_pslverr),
      .dbg_en_i           (dbg_en),
      .irq_src_i          (irq_if.src[NumIrqSrc-1:0]),
      .err_uncorrectable_o(err_uncorrectable),
      .err_fatal_o        (err_fatal),
      .sys_reset_req_o    (sys_reset_req),
      .doorbell_o         (doorbell),
      .ctrl_halted_o      (ctrl_halted),
      .ctrl_sleeping_o    (ctrl_sleeping),
      .hart_halted_o      (hart_halted),
      .hart_sleeping_o    (hart_sleeping)
  );

  // Manager port into the memory agent's interface.
  assign m_if.max_size  = 3'd3;
  assign m_if.aw_valid  = m_awvalid;
  assign m_if.aw_id     = 8'(m_awid);
  assign m_if.aw_addr   = 64'(m_awaddr);
  assign m_if.aw_len    = m_awlen;
  assign m_if.aw_size   = m_awsize;
  assign m_if.aw_burst  = m_awburst;
  assign m_if.aw_lock   = m_awlock;
  assign m_if.aw_cache  = m_awcache;
  assign m_if.aw_prot   = m_awprot;
  assign m_if.aw_qos    = m_awqos;
  assign m_if.w_valid   = m_wvalid;
  assign m_if.w_data    = m_wdata;
  assign m_if.w_strb    = m_wstrb;
  assign m_if.w_last    = m_wlast;
  assign m_if.b_ready   = m_bready;
  assign m_if.ar_valid  = m_arvalid;
  assign m_if.ar_id     = 8'(m_arid);
  assign m_if.ar_addr   = 64'(m_araddr);
  assign m_if.ar_len    = m_arlen;
  assign m_if.ar_size   = m_arsize;
  assign m_if.ar_burst  = m_arburst;
  assign m_if.ar_lock   = m_arlock;
  assign m_if.ar_cache  = m_arcache;
  assign m_if.ar_prot   = m_arprot;
  assign m_if.ar_qos    = m_arqos;
  assign m_if.r_ready   = m_rready;

  // APB4 debug port and interrupt sources.
  assign apb_if.prdata  = apb_prdata;
  assign apb_if.pready  = apb_pready;
  assign apb_if.pslverr = apb_pslverr;

  // Subordinate port from the requester agent's interface.
  assign s_if.max_size  = 3'd2;
  assign s_if.aw_ready  = s_awready;
  assign s_if.w_ready   = s_wready;
  assign s_if.b_valid   = s_bvalid;
  assign s_if.b_id      = 8'(s_bid);
  assign s_if.b_resp    = s_bresp;
  assign s_if.ar_ready  = s_arready;
  assign s_if.r_valid   = s_rvalid;
  assign s_if.r_id      = 8'(s_rid);
  assign s_if.r_data    = 64'(s_rdata);
  assign s_if.r_resp    = s_rresp;
  assign s_if.r_last    = s_rlast;

  // ------------------------------------------------------------------------------------------
  // Test state
  // ------------------------------------------------------------------------------------------
  idscp_axi_mem_cfg          mem_cfg;
  idscp_axi_mem_agent        mem_agent;
  idscp_axi_req_agent        sub_agent;
  bit                        sub_hostile;
  tb_top_trace               trace;
  tb_top_console             console;
  tb_top_bench               bench;
  idscp_apb_agent            apb_agent;
  idscp_irq_agent            irq_agent;
  logic               [63:0] irq_ack_pulse = '0;
  longint unsigned           irq_raise_cycle                                        [      64];

  string                     test_name = "";
  bit                        bench_on = 1'b0;
  longint unsigned           mem_win_base = 64'h10_8000_0000;
  longint unsigned           cycle = 0;
  int unsigned               checks = 0;
  bit                        running = 1'b0;
  bit                        ended = 1'b0;
  logic               [31:0] exit_word = '0;
  // The boot load is done and verified.
  bit                        boot_loaded = 1'b0;
  longint unsigned           end_cycle = 0;
  logic               [31:0] hart_result                                            [NumHarts];
  bit                        hart_reported                                          [NumHarts];
  longint unsigned           ctrl_traps = 0;
  idscp_hex_image            tcm_image_g;  // the TCM part of the images (boot load)
  longint unsigned           cmp_traps = 0;

  // SoC address of a memory-window hart address.
  function automatic longint unsigned soc_addr(logic [31:0] addr);
    return mem_win_base + 64'(addr & 32'h7FFF_FFFF);
  endfunction

  // ------------------------------------------------------------------------------------------
  // Retirement probes (testbench only): trace, console, tohost, markers, mailbox results
  // ------------------------------------------------------------------------------------------
  idscp_trace_t               ctrl_tr;
  idscp_trace_t               cmp_tr;
  logic         [HartIdW-1:0] cmp_hart;
  assign ctrl_tr  = u_dut.u_ctrl.trace_o;
  assign cmp_tr   = u_dut.u_cmp.trace_o;
  assign cmp_hart = u_dut.u_cmp.trace_hart_o;

  function automatic bit is_store(idscp_trace_t r);
    return r.valid && !r.trap && r.mem_valid && r.mem_we;
  endfunction

  function automatic void on_ctrl(idscp_trace_t r);
    trace.write("ctrl", 0, r);
    if (r.trap) ctrl_traps++;
    if (!is_store(r)) return;
    if (r.mem_addr == ConsoleAddr) console.putc(r.mem_wdata[7:0]);
    on_irq_device(r);
    if (r.mem_addr == TohostCtrl && r.mem_wdata[0] && !ended) begin
      ended     = 1'b1;
      exit_word = r.mem_wdata;
      end_cycle = cycle;
    end
  endfunction

  // Testbench interrupt devices: a store to TOP_IRQ_RAISE queues a raise of one source with
  // the interrupt agent; a store to TOP_IRQ_ACK acknowledges a source in the next cycle.
  function automatic void on_irq_device(idscp_trace_t r);
    idscp_irq_txn t;
    if (!is_store(r)) return;
    if (r.mem_addr == IrqRaiseAddr) begin
      t                                 = new();
      t.src                             = int'(r.mem_wdata[5:0]);
      t.delay                           = int'(r.mem_wdata[23:8]);
      t.width                           = 2;
      irq_agent.driver.edge_mask[t.src] = r.mem_wdata[7];
      irq_raise_cycle[t.src]            = cycle + longint'(t.delay);
      void'(irq_agent.driver.seq_mbx.try_put(t));
    end
    if (r.mem_addr == IrqAckAddr) irq_ack_pulse[r.mem_wdata[5:0]] = 1'b1;
  endfunction

  function automatic void on_cmp(idscp_trace_t r, int unsigned h);
    int unsigned marker = 0;
    trace.write("cmp", h + 1, r);
    if (r.trap) cmp_traps++;
    on_irq_device(r);
    if (is_store(r)) begin
      if (r.mem_addr == MarkBase + 32'(4 * h)) marker = int'(r.mem_wdata[3:0]);
      if (h < NumHarts && r.mem_addr == MboxBase + 32'(MboxStride * h + MboxResultOff)) begin
        hart_result[h]   = r.mem_wdata;
        hart_reported[h] = 1'b1;
      end
      if (r.mem_addr == TohostCmp && r.mem_wdata[0] && !ended) begin
        // After an SEU whose outcome is classified, a compute hart that ends is a hart
        // failure: the hart waits in WFI without heartbeats, and the run goes on so that the
        // watchdog times it out and the control core restarts it from a context.
        if (seu_outcome_only) begin
          idscp_dv_report::info("top", $sformatf(
                                "compute hart %0d stopped with code 0x%0h at pc %08h: hart failure",
                                h,
                                r.mem_wdata >> 1,
                                r.pc
                                ));
        end else begin
          idscp_dv_report::error(
              "top", $sformatf(
              "compute hart %0d ended with code 0x%0h at pc %08h", h, r.mem_wdata >> 1, r.pc));
          ended     = 1'b1;
          exit_word = 32'hFFFF_FFFF;
          end_cycle = cycle;
        end
      end
    end
    if (bench_on) bench.sample(cycle, 0, 1'b1, r.trap, h, marker);
  endfunction

  always @(posedge clk_core) begin
    irq_if.ack <= irq_ack_pulse;
    irq_ack_pulse = '0;
    if (running) begin
      cycle++;
      if (bench_on) begin
        bench.sample(
            cycle, (m_if.r_valid && m_rready && m_if.r_id[5:3] == 3'(IdClassDcacheRefill)) ? 8 : 0,
            1'b0, 1'b0, 0, 0);
        if (m_arvalid && m_if.ar_ready && m_arid[5:3] == 3'(IdClassDcacheRefill)) begin
          bench.refill_request(longint'(m_araddr));
        end
      end
      if (ctrl_tr.valid) on_ctrl(ctrl_tr);
      if (cmp_tr.valid) on_cmp(cmp_tr, int'(cmp_hart));
    end
  end

  // ------------------------------------------------------------------------------------------
  // Feature tests: each file adds its probes, stimulus and checks for the tests it names, and
  // defines a <feature>_end_checks() function that the end of the test sequence calls.
  // ------------------------------------------------------------------------------------------
  `include "tb_top_devcnt.svh"
  `include "tb_top_retire.svh"
  `include "tb_top_restart.svh"
  `include "tb_top_errors.svh"
  `include "tb_top_irq_dbg.svh"
  `include "tb_top_devcnt_dbg.svh"
  `include "tb_top_mh.svh"
  `include "tb_top_fepar.svh"
  `include "tb_top_dtcm64.svh"
  `include "tb_top_scrub.svh"
  `include "tb_top_xbar.svh"
  `include "tb_top_ctx_src.svh"
  `include "tb_top_integ.svh"
  `include "tb_top_wdt_race.svh"
  `include "tb_top_refill_rst.svh"
  `include "tb_top_tmr.svh"
  `include "tb_top_axprot.svh"
  `include "tb_top_ndm_axi.svh"
  `include "tb_top_itcm_fair.svh"
  `include "tb_top_ld_fair.svh"
  `include "tb_top_sub_stream.svh"
  `include "tb_top_subrd.svh"
  // The upset injection forces design registers, which slows every simulation several times:
  // only the SEU testbench (dv/tb/seu) compiles it.
`ifdef TB_TOP_SEU
  `include "tb_top_seu.svh"
`else
  localparam bit seu_outcome_only = 1'b0;
  task automatic seu_drain();
  endtask
  function automatic void seu_end_checks();
  endfunction
`endif

  // ------------------------------------------------------------------------------------------
  // Test sequence
  // ------------------------------------------------------------------------------------------
  task automatic boot_load(idscp_hex_image tcm_img);
    idscp_axi_boot_seq seq;
    seq           = new("boot", sub_agent.driver, tcm_img);
    seq.verify    = 1'b1;
    seq.max_beats = 16;
    seq.num_ids   = 4;
    // +axi_hostile: a hostile legal requester on the subordinate (bursts of random length, all
    // IDs, narrow transfers; valid gaps and B/R back-pressure set at construction).
    if (sub_hostile) begin
      seq.hostile = 1'b1;
      seq.num_ids = 1 << SubIdW;
    end
    seq.body();
    checks++;
    idscp_dv_report::info("top", $sformatf(
                          "boot load: %0d bytes in %0d bursts (%0d narrow), %0d errors",
                          tcm_img.size(),
                          seq.bursts,
                          seq.narrow,
                          seq.errors
                          ));
  endtask

  // top_stream: the sum of every word of the hart's region; top_stream_ld (the register-pair
  // kernel): the sum of the last two words of every 128-byte block (test plan).
  function automatic void check_stream(bit last_pair_only);
    for (int unsigned h = 0; h < NumHarts; h++) begin
      logic [31:0] expected = '0;
      logic [31:0] base = StreamBase + 32'(h * StreamStride);
      for (int unsigned w = 0; w < StreamBytes / 4; w++) begin
        if (last_pair_only && ((w % 32) < 30)) continue;
        expected += 32'(mem_agent.mem.read(soc_addr(base + 32'(4 * w)), 4));
      end
      checks++;
      if (!hart_reported[h]) begin
        idscp_dv_report::error("top", $sformatf("stream: hart %0d wrote no result", h));
      end else if (hart_result[h] != expected) begin
        idscp_dv_report::error(
            "top", $sformatf("stream: hart %0d sum %08h, expected %08h", h, hart_result[h], expected
            ));
      end else begin
        idscp_dv_report::info("top", $sformatf("stream: hart %0d sum %08h as expected", h, expected
                              ));
      end
    end
  endfunction

  initial begin
    string           hex_ctrl;
    string           hex_cmp;
    string           info_line;
    int unsigned     axi_lat;
    int unsigned     axi_bp;
    idscp_hex_image  img_ctrl;
    idscp_hex_image  img_cmp;
    idscp_hex_image  tcm_img;
    idscp_hex_image  mem_img;
    longint unsigned a;

    hex_ctrl      = "";
    hex_cmp       = "";
    // Both resets fall shortly after time 0, so that every asynchronous reset sees an edge
    // before the first clock edge.
    rst_core_n    = 1'b1;
    rst_aon_n     = 1'b1;
    ctrl_fetch_en = 1'b0;
    #100ps;
    rst_core_n = 1'b0;
    rst_aon_n  = 1'b0;
    for (int unsigned h = 0; h < NumHarts; h++) begin
      hart_result[h]   = '0;
      hart_reported[h] = 1'b0;
    end

    void'($value$plusargs("test=%s", test_name));
    bench_on = $test$plusargs("bench") != 0;
    axi_lat  = bench_on ? 20 : 3;
    axi_bp   = bench_on ? 100 : 80;
    void'($value$plusargs("axi_lat=%d", axi_lat));
    void'($value$plusargs("axi_bp=%d", axi_bp));
    void'($value$plusargs("mem_win_base=%h", mem_win_base));
    if ($value$plusargs("hex_ctrl=%s", hex_ctrl) == 0) void'($value$plusargs("hex=%s", hex_ctrl));
    void'($value$plusargs("hex_cmp=%s", hex_cmp));

    trace                 = new("trace.log");
    console               = new();
    bench                 = new();

    // Memory agent on the manager port.
    mem_cfg               = new();
    mem_cfg.read_latency  = axi_lat;
    mem_cfg.write_latency = axi_lat;
    mem_cfg.set_backpressure(axi_bp);
    mem_agent   = new("m_axi", m_if, mem_cfg);
    // Requester agent on the subordinate port.
    sub_agent   = new("s_axi", s_if);
    sub_hostile = $test$plusargs("axi_hostile") != 0;
    if (sub_hostile) sub_agent.cfg.set_backpressure(60);
    // APB agent on the debug port, interrupt agent on the sources.
    apb_agent = new("apb", apb_if);
    irq_agent = new("irq", irq_if);
    info_line = $sformatf("config %0d (%0d harts), test %s, ", Config, NumHarts, test_name);
    info_line = {
      info_line,
      $sformatf("AXI latency %0d, ready %0d%%, memory window %010h", axi_lat, axi_bp, mem_win_base)
    };
    idscp_dv_report::info("top", info_line);

    // Images: the TCM part goes over the subordinate, the memory-window part into memory.
    tcm_img = new();
    mem_img = new();
    if (fair_test()) begin
      // top_itcm_fair: the testbench writes the TCM image (tb_top_itcm_fair.svh).
      itcm_fair_image(tcm_img);
    end else if (ld_fair_test()) begin
      // top_itcm_ld_fair, top_dtcm_ld_fair: both images from the testbench (tb_top_ld_fair.svh).
      ld_fair_image(tcm_img, mem_img);
    end else if (sub_stream_test()) begin
      // top_itcm_sub_stream: the testbench writes the TCM image (tb_top_sub_stream.svh).
      sub_stream_image(tcm_img);
    end else begin
      if (hex_ctrl == "") begin
        idscp_dv_report::error("top", "no control image (+hex_ctrl= or +hex=)");
        idscp_dv_report::finish_test(checks);
      end
      img_ctrl = tb_top_image::load(hex_ctrl);
      tb_top_image::split(img_ctrl, tcm_img, 1'b0);
      tb_top_image::split(img_ctrl, mem_img, 1'b1);
    end
    if (hex_cmp != "") begin
      img_cmp = tb_top_image::load(hex_cmp);
      tb_top_image::split(img_cmp, mem_img, 1'b1);
      tb_top_image::split(img_cmp, tcm_img, 1'b0);
    end
    if (idscp_dv_report::errors != 0) idscp_dv_report::finish_test(checks);
    if (mem_img.bytes.first(a) != 0) begin
      do begin mem_agent.mem.write_byte(soc_addr(32'(a)), mem_img.bytes[a]);
          end while (mem_img.bytes.next(a) != 0);
    end
    idscp_dv_report::info(
        "top", $sformatf(
        "TCM image %0d bytes, memory image %0d bytes", tcm_img.size(), mem_img.size()));
    retire_setup(tcm_img, mem_img);
    tcm_image_g = tcm_img;

    mem_agent.start();
    sub_agent.start();
    apb_agent.start();
    irq_agent.start();

    // Resets: the always-on reset is released first, the core reset later, independently.
    repeat (3) @(posedge clk_aon);
    rst_aon_n = 1'b1;
    repeat (10) @(posedge clk_core);
    rst_core_n = 1'b1;
    repeat (5) @(posedge clk_core);
    running = 1'b1;
    ndm_axi_pre_boot();

    // Boot load (the TCMs accept once their initialization sweep is done), then fetch.
    boot_load(tcm_img);
    if (idscp_dv_report::errors != 0) idscp_dv_report::finish_test(checks);
    boot_loaded = 1'b1;
    // top_itcm_sub_stream with +sub_stream_no_ctrl: the control core is never released.
    if (sub_stream_ctrl_held()) begin
      idscp_dv_report::info("top", $sformatf("boot load done at cycle %0d; control core held", cycle
                            ));
    end else begin
      idscp_dv_report::info("top", $sformatf("boot load done at cycle %0d; fetch enabled", cycle));
      ctrl_fetch_en = 1'b1;
    end

    wait (ended);
    repeat (20) @(posedge clk_core);
    console.flush();
    info_line = $sformatf("end at cycle %0d: tohost %08h; ", end_cycle, exit_word);
    info_line = {
      info_line,
      $sformatf(
          "%0d records (%0d control-core, %0d compute traps)", trace.records, ctrl_traps, cmp_traps
      )
    };
    idscp_dv_report::info("top", info_line);
    checks++;
    if (exit_word != 32'hFFFF_FFFF && exit_word != 32'h1 && !seu_outcome_only) begin
      idscp_dv_report::error(
          "top", $sformatf(
          "control core exit code %0d (TOP_ERR_* in dv/tests/cases/top_common.h)", exit_word >> 1));
    end
    if (test_name.substr(0, 9) == "top_stream") begin
      check_stream((test_name.len() >= 13) && (test_name.substr(0, 12) == "top_stream_ld"));
    end
    restart_end_checks();
    errors_end_checks();
    tmr_end_checks();
    irq_dbg_end_checks();
    retire_end_checks();
    mh_end_checks();
    fepar_end_checks();
    dtcm64_end_checks();
    scrub_end_checks();
    seu_drain();
    xbar_end_checks();
    ctx_src_end_checks();
    integ_end_checks();
    wdt_race_end_checks();
    refill_rst_end_checks();
    devcnt_end_checks();
    axprot_end_checks();
    devcnt_dbg_end_checks();
    ndm_axi_end_checks();
    itcm_fair_end_checks();
    ld_fair_end_checks();
    sub_stream_end_checks();
    subrd_end_checks();
    seu_end_checks();
    if (bench_on) begin
      bench.report();
      checks += int'(bench.checks);
    end
    for (int i = 0; i < 4000 && mem_agent.driver.outstanding() != 0; i++) @(posedge clk_core);
    mem_agent.final_check();
    trace.close();
    idscp_dv_report::finish_test(checks);
  end

  final begin
    if (trace != null) trace.close();
  end

endmodule
