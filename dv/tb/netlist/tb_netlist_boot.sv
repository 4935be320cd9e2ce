// Top-level test on the synthesized idscp_top (the flow's netlist with the asap7 cell models and
// the macro models of syn/ram/models), started from X: after reset the testbench boot-loads a
// program into the ITCM through the AXI4 subordinate (single-beat writes, each answered OKAY),
// raises ctrl_fetch_en_i and waits for the control core to run it. The program
// (dv/tests/cases/netlist_boot.S) sums 1 to 10 in a loop, stores the sum into the DTCM and rings
// the system control DOORBELL only when the sum is 55. Checked: every write answered OKAY,
// doorbell_o high within RunCycles cycles, and the stored word read back through the subordinate
// equal to 55 (the arithmetic of the program, not the design). Ends with one result line:
// "NETLIST BOOT TEST PASSED" or "NETLIST BOOT TEST FAILED: reason". Written for Icarus Verilog
// (iverilog -g2012); +prog=<hex file> names the program, one 32-bit word per line.
`timescale 1ps / 1ps

module tb_netlist_boot;

  parameter integer NumHarts = 2;
  parameter integer NumIrqSrc = 16;
  parameter integer ResetCycles = 16;
  parameter integer RunCycles = 30000;
  parameter integer ProgWords = 16;

  localparam integer CorePeriod = 2500;
  localparam integer AonPeriod = 10000;
  localparam [31:0] SumAddr = 32'h0010_0800;
  localparam [31:0] SumExpected = 32'd55;

  reg clk_core = 1'b0;
  reg clk_aon = 1'b0;
  reg rst_core_n = 1'b0;
  reg rst_aon_n = 1'b0;
  reg fetch_en = 1'b0;
  reg aw_valid = 1'b0;
  reg [31:0] aw_addr = 32'd0;
  reg w_valid = 1'b0;
  reg [31:0] w_data = 32'd0;
  reg ar_valid = 1'b0;
  reg [31:0] ar_addr = 32'd0;
  reg [31:0] prog[ProgWords];
  reg [8*256-1:0] prog_path;

  always #(CorePeriod / 2) clk_core = ~clk_core;
  always #(AonPeriod / 2) clk_aon = ~clk_aon;

  // Control outputs
  wire m_awvalid, m_wvalid, m_bready, m_arvalid, m_rready;
  wire s_awready, s_wready, s_bvalid, s_arready, s_rvalid;
  wire [1:0] s_bresp, s_rresp;
  wire apb_pready, apb_pslverr;
  wire err_unc, err_fatal, sys_reset_req, doorbell, ctrl_halted, ctrl_sleeping;
  wire [NumHarts-1:0] hart_halted, hart_sleeping;
  // Data outputs (not checked: defined only while their valid is high)
  wire [5:0] m_awid, m_arid;
  wire [39:0] m_awaddr, m_araddr;
  wire [7:0] m_awlen, m_arlen, m_wstrb;
  wire [2:0] m_awsize, m_arsize, m_awprot, m_arprot;
  wire [1:0] m_awburst, m_arburst;
  wire m_awlock, m_arlock, m_wlast, s_rlast;
  wire [3:0] m_awcache, m_arcache, m_awqos, m_arqos, s_bid, s_rid;
  wire [63:0] m_wdata;
  wire [31:0] s_rdata, apb_prdata;

  idscp_top u_dut (
      .clk_core_i         (clk_core),
      .rst_core_ni        (rst_core_n),
      .clk_aon_i          (clk_aon),
      .rst_aon_ni         (rst_aon_n),
      .test_mode_i        (1'b0),
      .scan_en_i          (1'b0),
      .mtime_tick_i       (1'b0),
      .boot_addr_i        (32'h0000_0000),
      .ctrl_fetch_en_i    (fetch_en),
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
      .m_axi_awready_i    (1'b0),
      .m_axi_wdata_o      (m_wdata),
      .m_axi_wstrb_o      (m_wstrb),
      .m_axi_wlast_o      (m_wlast),
      .m_axi_wvalid_o     (m_wvalid),
      .m_axi_wready_i     (1'b0),
      .m_axi_bid_i        (6'd0),
      .m_axi_bresp_i      (2'd0),
      .m_axi_bvalid_i     (1'b0),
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
      .m_axi_arready_i    (1'b0),
      .m_axi_rid_i        (6'd0),
      .m_axi_rdata_i      (64'd0),
      .m_axi_rresp_i      (2'd0),
      .m_axi_rlast_i      (1'b0),
      .m_axi_rvalid_i     (1'b0),
      .m_axi_ruser_i      (1'b0),
      .m_axi_rready_o     (m_rready),
      .s_axi_awid_i       (4'd0),
      .s_axi_awaddr_i     (aw_addr),
      .s_axi_awlen_i      (8'd0),
      .s_axi_awsize_i     (3'd2),
      .s_axi_awburst_i    (2'd1),
      .s_axi_awlock_i     (1'b0),
      .s_axi_awcache_i    (4'd0),
      .s_axi_awprot_i     (3'd0),
      .s_axi_awqos_i      (4'd0),
      .s_axi_awvalid_i    (aw_valid),
      .s_axi_awready_o    (s_awready),
      .s_axi_wdata_i      (w_data),
      .s_axi_wstrb_i      (4'hf),
      .s_axi_wlast_i      (1'b1),
      .s_axi_wvalid_i     (w_valid),
      .s_axi_wready_o     (s_wready),
      .s_axi_bid_o        (s_bid),
      .s_axi_bresp_o      (s_bresp),
      .s_axi_bvalid_o     (s_bvalid),
      .s_axi_bready_i     (1'b1),
      .s_axi_arid_i       (4'd0),
      .s_axi_araddr_i     (ar_addr),
      .s_axi_arlen_i      (8'd0),
      .s_axi_arsize_i     (3'd2),
      .s_axi_arburst_i    (2'd1),
      .s_axi_arlock_i     (1'b0),
      .s_axi_arcache_i    (4'd0),
      .s_axi_arprot_i     (3'd0),
      .s_axi_arqos_i      (4'd0),
      .s_axi_arvalid_i    (ar_valid),
      .s_axi_arready_o    (s_arready),
      .s_axi_rid_o        (s_rid),
      .s_axi_rdata_o      (s_rdata),
      .s_axi_rresp_o      (s_rresp),
      .s_axi_rlast_o      (s_rlast),
      .s_axi_rvalid_o     (s_rvalid),
      .s_axi_rready_i     (1'b1),
      .apb_psel_i         (1'b0),
      .apb_penable_i      (1'b0),
      .apb_pwrite_i       (1'b0),
      .apb_paddr_i        (12'd0),
      .apb_pwdata_i       (32'd0),
      .apb_pstrb_i        (4'd0),
      .apb_pprot_i        (3'd0),
      .apb_prdata_o       (apb_prdata),
      .apb_pready_o       (apb_pready),
      .apb_pslverr_o      (apb_pslverr),
      .dbg_en_i           (1'b1),
      .irq_src_i          ({NumIrqSrc{1'b0}}),
      .err_uncorrectable_o(err_unc),
      .err_fatal_o        (err_fatal),
      .sys_reset_req_o    (sys_reset_req),
      .doorbell_o         (doorbell),
      .ctrl_halted_o      (ctrl_halted),
      .ctrl_sleeping_o    (ctrl_sleeping),
      .hart_halted_o      (hart_halted),
      .hart_sleeping_o    (hart_sleeping)
  );

  integer k;
  integer waited;
  reg failed = 1'b0;

  task automatic fail(input [8*64-1:0] why);
    begin
      $display("NETLIST BOOT TEST FAILED: %0s", why);
      failed = 1'b1;
    end
  endtask

  // One single-beat write: address and data presented together at a falling edge, each held
  // until it is accepted. A ready is sampled 1 ps after the falling edge, when the inputs set
  // there have settled, and holds until the rising edge that completes the handshake.
  task automatic sub_write(input [31:0] addr, input [31:0] data);
    reg aw_done, w_done, aw_rdy, w_rdy;
    begin
      @(negedge clk_core);
      aw_addr  = addr;
      w_data   = data;
      aw_valid = 1'b1;
      w_valid  = 1'b1;
      aw_done  = 1'b0;
      w_done   = 1'b0;
      waited   = 0;
      while (!(aw_done && w_done) && waited < 5000) begin
        #1;
        aw_rdy = (s_awready === 1'b1);
        w_rdy  = (s_wready === 1'b1);
        @(posedge clk_core);
        if (aw_valid && aw_rdy) aw_done = 1'b1;
        if (w_valid && w_rdy) w_done = 1'b1;
        @(negedge clk_core);
        if (aw_done) aw_valid = 1'b0;
        if (w_done) w_valid = 1'b0;
        waited = waited + 1;
      end
      if (!(aw_done && w_done)) fail("write not accepted");
      waited = 0;
      while (s_bvalid !== 1'b1 && waited < 5000) begin
        @(negedge clk_core);
        waited = waited + 1;
      end
      if (s_bvalid !== 1'b1) fail("no write response");
      else if (s_bresp !== 2'b00) fail("write answered with an error");
      @(posedge clk_core);
    end
  endtask

  task automatic sub_read(input [31:0] addr, output [31:0] data);
    reg ar_done, ar_rdy;
    begin
      @(negedge clk_core);
      ar_addr  = addr;
      ar_valid = 1'b1;
      ar_done  = 1'b0;
      waited   = 0;
      while (!ar_done && waited < 5000) begin
        #1;
        ar_rdy = (s_arready === 1'b1);
        @(posedge clk_core);
        if (ar_rdy) ar_done = 1'b1;
        @(negedge clk_core);
        if (ar_done) ar_valid = 1'b0;
        waited = waited + 1;
      end
      if (!ar_done) fail("read not accepted");
      waited = 0;
      while (s_rvalid !== 1'b1 && waited < 5000) begin
        @(negedge clk_core);
        waited = waited + 1;
      end
      data = s_rdata;
      if (s_rvalid !== 1'b1) fail("no read response");
      else if (s_rresp !== 2'b00) fail("read answered with an error");
      @(posedge clk_core);
    end
  endtask

  reg [31:0] sum;
  integer cycles = 0;

  always @(posedge clk_core) begin
    cycles = cycles + 1;
    if (cycles % 250 == 0) begin
      $display("netlist-boot: cycle %0d", cycles);
      $fflush();
    end
  end

  initial begin
    if (!$value$plusargs("prog=%s", prog_path)) begin
      $display("NETLIST BOOT TEST FAILED: no +prog=<hex file>");
      $finish;
    end
    $readmemh(prog_path, prog);
    repeat (ResetCycles) @(posedge clk_core);
    #(CorePeriod / 4);
    rst_aon_n  = 1'b1;
    rst_core_n = 1'b1;
    for (k = 0; k < ProgWords; k = k + 1) begin
      sub_write(4 * k, prog[k]);
      $display("netlist-boot: word %0d written", k);
      $fflush();
    end
    $display("netlist-boot: program loaded");
    $fflush();
    @(negedge clk_core);
    fetch_en = 1'b1;
    waited   = 0;
    while (doorbell !== 1'b1 && waited < RunCycles) begin
      @(negedge clk_core);
      waited = waited + 1;
    end
    if (doorbell !== 1'b1) fail("doorbell_o not set");
    else $display("netlist-boot: doorbell_o set %0d cycles after the fetch enable", waited);
    sub_read(SumAddr, sum);
    if (sum !== SumExpected) begin
      $display("netlist-boot: sum read back %h, expected %h", sum, SumExpected);
      fail("wrong sum");
    end
    if (!failed) $display("NETLIST BOOT TEST PASSED: doorbell_o set, sum %0d", sum);
    $finish;
  end

endmodule
