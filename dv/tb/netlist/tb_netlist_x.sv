// Netlist check from X: the synthesized idscp_top (the flow's netlist with the asap7 cell models
// and the macro models of syn/ram/models) starts with every flop and RAM word unknown, is held in
// reset for ResetCycles clk_core cycles with both clocks running, then released with the control
// core's fetch enabled, and runs RunCycles cycles with every input held at a known idle value.
// From the first clk_core edge after the release of rst_core_ni every control output (each
// valid, ready and response-error line of the AXI4 and APB ports, the error, reset-request,
// doorbell and status outputs) must be 0 or 1 at every falling clk_core edge. Prints one line
// per unknown output (the first ten cycles with one) and ends with one result line:
// "NETLIST X CHECK PASSED" or "NETLIST X CHECK FAILED". Written for Icarus Verilog
// (iverilog -g2012); NumHarts and NumIrqSrc give the configuration's port widths.
`timescale 1ps / 1ps

module tb_netlist_x;

  parameter integer NumHarts = 2;
  parameter integer NumIrqSrc = 16;
  parameter integer ResetCycles = 16;
  parameter integer RunCycles = 2000;

  localparam integer CorePeriod = 2500;
  localparam integer AonPeriod = 10000;
  localparam integer NumCtrl = 18;  // one-bit control outputs; the per-hart ones apart

  reg clk_core = 1'b0;
  reg clk_aon = 1'b0;
  reg rst_core_n = 1'b0;
  reg rst_aon_n = 1'b0;
  reg fetch_en = 1'b0;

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
      .s_axi_awaddr_i     (32'd0),
      .s_axi_awlen_i      (8'd0),
      .s_axi_awsize_i     (3'd0),
      .s_axi_awburst_i    (2'd0),
      .s_axi_awlock_i     (1'b0),
      .s_axi_awcache_i    (4'd0),
      .s_axi_awprot_i     (3'd0),
      .s_axi_awqos_i      (4'd0),
      .s_axi_awvalid_i    (1'b0),
      .s_axi_awready_o    (s_awready),
      .s_axi_wdata_i      (32'd0),
      .s_axi_wstrb_i      (4'd0),
      .s_axi_wlast_i      (1'b0),
      .s_axi_wvalid_i     (1'b0),
      .s_axi_wready_o     (s_wready),
      .s_axi_bid_o        (s_bid),
      .s_axi_bresp_o      (s_bresp),
      .s_axi_bvalid_o     (s_bvalid),
      .s_axi_bready_i     (1'b1),
      .s_axi_arid_i       (4'd0),
      .s_axi_araddr_i     (32'd0),
      .s_axi_arlen_i      (8'd0),
      .s_axi_arsize_i     (3'd0),
      .s_axi_arburst_i    (2'd0),
      .s_axi_arlock_i     (1'b0),
      .s_axi_arcache_i    (4'd0),
      .s_axi_arprot_i     (3'd0),
      .s_axi_arqos_i      (4'd0),
      .s_axi_arvalid_i    (1'b0),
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

  // The control outputs by name, for the report.
  wire [NumCtrl-1:0] ctrl_out = {
    m_awvalid,
    m_wvalid,
    m_bready,
    m_arvalid,
    m_rready,
    s_awready,
    s_wready,
    s_bvalid,
    s_arready,
    s_rvalid,
    apb_pready,
    apb_pslverr,
    err_unc,
    err_fatal,
    sys_reset_req,
    doorbell,
    ctrl_halted,
    ctrl_sleeping
  };
  reg [8*16-1:0] ctrl_name[NumCtrl];

  initial begin
    ctrl_name[17] = "m_axi_awvalid_o";
    ctrl_name[16] = "m_axi_wvalid_o";
    ctrl_name[15] = "m_axi_bready_o";
    ctrl_name[14] = "m_axi_arvalid_o";
    ctrl_name[13] = "m_axi_rready_o";
    ctrl_name[12] = "s_axi_awready_o";
    ctrl_name[11] = "s_axi_wready_o";
    ctrl_name[10] = "s_axi_bvalid_o";
    ctrl_name[9]  = "s_axi_arready_o";
    ctrl_name[8]  = "s_axi_rvalid_o";
    ctrl_name[7]  = "apb_pready_o";
    ctrl_name[6]  = "apb_pslverr_o";
    ctrl_name[5]  = "err_uncorr_o";
    ctrl_name[4]  = "err_fatal_o";
    ctrl_name[3]  = "sys_reset_req_o";
    ctrl_name[2]  = "doorbell_o";
    ctrl_name[1]  = "ctrl_halted_o";
    ctrl_name[0]  = "ctrl_sleeping_o";
  end

  integer cycle = 0;
  integer x_cycles = 0;
  integer i;
  reg released = 1'b0;

  // Responses of the AXI4 subordinate carry their response codes with the valid; they are
  // checked while the valid is high, as control outputs too.
  wire resp_x = (s_bvalid === 1'b1 && ^s_bresp === 1'bx) ||
                (s_rvalid === 1'b1 && ^s_rresp === 1'bx);
  wire hart_x = ^{hart_halted, hart_sleeping} === 1'bx;

  always @(negedge clk_core) begin
    if (released) begin
      if (^ctrl_out === 1'bx || resp_x || hart_x) begin
        x_cycles = x_cycles + 1;
        if (x_cycles <= 10) begin
          for (i = 0; i < NumCtrl; i = i + 1) begin
            if (ctrl_out[i] !== 1'b0 && ctrl_out[i] !== 1'b1) begin
              $display("NETLIST X: cycle %0d after reset: %0s unknown", cycle, ctrl_name[i]);
            end
          end
          if (hart_x) begin
            $display("NETLIST X: cycle %0d after reset: hart_halted_o %b, hart_sleeping_o %b",
                     cycle, hart_halted, hart_sleeping);
          end
          if (resp_x) begin
            $display("NETLIST X: cycle %0d after reset: subordinate response code unknown", cycle);
          end
        end
      end
      cycle = cycle + 1;
      if (cycle % 250 == 0) begin
        $display("netlist-x: %0d cycles after reset", cycle);
        $fflush();
      end
    end
  end

  initial begin
    repeat (ResetCycles) @(posedge clk_core);
    #(CorePeriod / 4);
    rst_aon_n  = 1'b1;
    rst_core_n = 1'b1;
    fetch_en   = 1'b1;
    @(posedge clk_core);
    released = 1'b1;
    repeat (RunCycles) @(posedge clk_core);
    @(negedge clk_core);
    if (x_cycles == 0) begin
      $display("NETLIST X CHECK PASSED: every control output known in each of %0d cycles", cycle);
    end else begin
      $display("NETLIST X CHECK FAILED: a control output unknown in %0d of %0d cycles", x_cycles,
               cycle);
    end
    $finish;
  end

endmodule
