// 64-bit AXI4 manager of the complex.
//
// NumClients client ports (0 control core, 1 instruction cache, 2 load-store unit, 3 debug
// module) to the top-level AXI4 manager port. Each client's AW and W enter a write buffer of
// its own (idscp_axi_mgr_wbuf, ready from registers), which offers an AW only with its W data at
// hand, so a client that sends W late holds up no other client's writes. AR (from the client)
// and the offered AWs are arbitrated round robin (idscp_arb_rr) among eligible clients: a mapped
// address needs a credit (at most AxiMaxOutstanding out; with one credit left AR and AW take
// turns) and room towards the bus; an unmapped one needs the local DECERR engine of its channel;
// a client in RspBuffered also needs room in its response buffer. Each AW grant pushes its
// client into a fall-through W order FIFO; W beats pass from that client's buffer until the beat
// with last, so W leaves in AW order. Addresses are mapped through the device or memory window.
// AR and W leave through two-entry FIFOs and AW through a register, B and R enter through
// two-entry FIFOs (idscp_axi_mgr_resp): every AXI4 output is a register and no input reaches an
// output combinationally. Latency: one cycle per direction (two for a buffered client's
// responses). Responses return to the client of their ID class without waiting for any other
// client; errors are reported by idscp_axi_mgr_resp. While cli_rst_i is high (the clients in
// reset; the manager is not) nothing is granted, the client side (write buffers, response
// buffers, local engines) is emptied, every AW already granted is completed on W with WSTRB-0
// beats from a filler (until the W order is empty), and the outstanding transactions are
// orphaned: their responses are dropped as they come.
module idscp_axi_mgr
  import idscp_pkg::*;
  import idscp_axi_pkg::*;
  import idscp_axi_mgr_pkg::*;
#(
    parameter idscp_cfg_pkg::idscp_cfg_t                  Cfg         = idscp_cfg_pkg::ServerMain,
    parameter int unsigned                                NumClients  = 4,
    // Clients whose b_ready or r_ready may be low: their responses are buffered (at most two
    // beats of each channel in flight); every other client keeps both high.
    parameter logic                      [NumClients-1:0] RspBuffered = NumClients'(4'b1001)
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    // The clients are in reset (a level from flops)
    input  logic             cli_rst_i,
    // Window bases from system control
    input  idscp_win_cfg_t   win_cfg_i,
    // Client ports
    input  axi_mgr_req_t     client_req_i[  NumClients],
    output axi_mgr_rsp_t     client_rsp_o[  NumClients],
    // Top-level AXI4 manager port
    output axi_mgr_req_t     mgr_req_o,
    input  axi_mgr_rsp_t     mgr_rsp_i,
    // Error events (indices AxiMgrErrRead, AxiMgrErrWrite)
    output idscp_err_event_t err_o       [AxiMgrNumErr]
);

  `include "idscp_assert.svh"

  localparam int unsigned MaxOut = Cfg.AxiMaxOutstanding;
  localparam int unsigned CntW = $clog2(MaxOut + 1);
  localparam int unsigned ClientW = (NumClients > 1) ? $clog2(NumClients) : 1;
  localparam int unsigned AxW = $bits(axi_mgr_ax_t);
  localparam int unsigned WW = $bits(axi_mgr_w_t);

  `IDSCP_PARAM_CHECK(gen_maxout_check, (MaxOut >= 1) && (MaxOut <= 8),
                     "idscp_axi_mgr: AxiMaxOutstanding must be 1 to 8")
  `IDSCP_PARAM_CHECK(gen_clients_check, (NumClients >= 1) && (NumClients <= 8),
                     "idscp_axi_mgr: NumClients must be 1 to 8")

  // ------------------------------------------------------------------------------------------
  // AxPROT by client. The control core's accesses are secure data accesses whose bit 0
  // (privileged) is the control core's own: it follows the privilege of the access (machine
  // mode, or MPP under mstatus.MPRV). The debug module's system bus accesses are privileged,
  // secure data accesses. The compute core's traffic (instruction refills, the load-store
  // unit) is unprivileged and non-secure whatever it drives, so that a compute access that the
  // SoC routes back to the AXI4 subordinate meets the subordinate's firewall as non-secure.
  // ------------------------------------------------------------------------------------------
  localparam int unsigned ProtPrivBit = 0;
  localparam logic [2:0] ProtCtrl = 3'b000;  // {instruction, non-secure, privileged}: bit 0 added
  localparam logic [2:0] ProtDebug = 3'b001;
  localparam logic [2:0] ProtCmpFetch = 3'b110;
  localparam logic [2:0] ProtCmpData = 3'b010;

  function automatic logic [2:0] client_prot(logic [ClientW-1:0] c, logic [2:0] prot);
    if (32'(c) == ClientIcache) return ProtCmpFetch;
    if (32'(c) == ClientLsu) return ProtCmpData;
    if (32'(c) == ClientCtrl) return ProtCtrl | {2'b00, prot[ProtPrivBit]};
    return ProtDebug;
  endfunction

  // Only the control core's privilege bit is taken from a client.
  logic unused_client_prot;
  always_comb begin
    unused_client_prot = 1'b0;
    for (int unsigned c = 0; c < NumClients; c++) begin
      if (c == ClientCtrl) begin
        unused_client_prot ^= ^{client_req_i[c].ar.prot[2:1], client_req_i[c].aw.prot[2:1]};
      end else begin
        unused_client_prot ^= ^{client_req_i[c].ar.prot, client_req_i[c].aw.prot};
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Credit counter
  // ------------------------------------------------------------------------------------------
  // The eligibility of each channel comes from registers only (idscp_axi_mgr_credit).
  logic [CntW-1:0] credit_out;  // transactions out on the bus
  logic            ar_take;
  logic            aw_take;
  logic            rel_r;
  logic            rel_b;
  logic            ar_credit;
  logic            aw_credit;

  idscp_axi_mgr_credit #(
      .MaxOut(MaxOut)
  ) u_credit (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .ar_take_i  (ar_take),
      .aw_take_i  (aw_take),
      .rel_r_i    (rel_r),
      .rel_b_i    (rel_b),
      .ar_credit_o(ar_credit),
      .aw_credit_o(aw_credit),
      .credit_o   (credit_out)
  );

  // ------------------------------------------------------------------------------------------
  // Response-buffer room of the buffered clients (beats granted and not yet taken)
  // ------------------------------------------------------------------------------------------
  localparam int unsigned BufBeats = 2;

  logic [NumClients-1:0][1:0] buf_r_pend_q;
  logic [NumClients-1:0][1:0] buf_b_pend_q;
  logic [NumClients-1:0]      ar_room;
  logic [NumClients-1:0]      aw_room;
  logic [NumClients-1:0]      ar_gnt;
  logic [NumClients-1:0]      aw_gnt;
  logic [NumClients-1:0]      cl_r_take;
  logic [NumClients-1:0]      cl_b_take;

  always_comb begin
    for (int unsigned c = 0; c < NumClients; c++) begin
      ar_room[c] = !RspBuffered[c] ||
                   ((32'(buf_r_pend_q[c]) + 32'(client_req_i[c].ar.len) + 1) <= BufBeats);
      aw_room[c] = !RspBuffered[c] || (32'(buf_b_pend_q[c]) < BufBeats);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buf_r_pend_q <= '0;
      buf_b_pend_q <= '0;
    end else if (cli_rst_i) begin
      // The response buffers are emptied and orphaned responses never reach them.
      buf_r_pend_q <= '0;
      buf_b_pend_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NumClients; c++) begin
        if (RspBuffered[c]) begin
          buf_r_pend_q[c] <= buf_r_pend_q[c] - 2'(cl_r_take[c]) +
                             (ar_gnt[c] ? 2'(client_req_i[c].ar.len + 8'd1) : 2'd0);
          buf_b_pend_q[c] <= buf_b_pend_q[c] - 2'(cl_b_take[c]) + 2'(aw_gnt[c]);
        end
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // AR arbitration
  // ------------------------------------------------------------------------------------------
  logic        [NumClients-1:0] ar_mapped;
  logic        [NumClients-1:0] ar_elig;
  logic        [   ClientW-1:0] ar_idx;
  logic                         ar_any;
  logic                         ar_push_ready;
  logic                         lr_busy;
  axi_mgr_ax_t                  ar_sel;
  axi_mgr_ax_t                  ar_out;
  logic                         ar_pop_valid;
  logic        [       AxW-1:0] ar_pop_data;
  logic        [           1:0] ar_count;

  always_comb begin
    for (int unsigned c = 0; c < NumClients; c++) begin
      ar_mapped[c] = addr_mapped(client_req_i[c].ar.addr[MgrAddrW-1:30]);
      ar_elig[c]   = client_req_i[c].ar_valid && ar_room[c] && !cli_rst_i &&
                     (ar_mapped[c] ? (ar_credit && ar_push_ready) : !lr_busy);
    end
  end

  idscp_arb_rr #(
      .N(NumClients)
  ) u_ar_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (ar_elig),
      .advance_i(ar_any),
      .gnt_o    (ar_gnt),
      .gnt_idx_o(ar_idx)
  );

  assign ar_any  = |ar_elig;
  assign ar_sel  = client_req_i[ar_idx].ar;
  assign ar_take = ar_any && ar_mapped[ar_idx];

  always_comb begin
    ar_out      = ar_sel;
    ar_out.addr = addr_window(ar_sel.addr[31:0], win_cfg_i);
    ar_out.prot = client_prot(ar_idx, ar_sel.prot);
  end

  idscp_fifo_sync #(
      .Width      (AxW),
      .Depth      (2),
      .FallThrough(1'b0)
  ) u_ar_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(ar_take),
      .push_ready_o(ar_push_ready),
      .push_data_i (ar_out),
      .pop_valid_o (ar_pop_valid),
      .pop_ready_i (mgr_rsp_i.ar_ready),
      .pop_data_o  (ar_pop_data),
      .count_o     (ar_count)
  );

  // ------------------------------------------------------------------------------------------
  // AW arbitration and W order
  // ------------------------------------------------------------------------------------------
  // W order entry: client, local answer (unmapped), ID and address for the local engine, burst
  // length for the W filler.
  localparam int unsigned WoW = ClientW + 1 + $bits(axi_mgr_id_t) + MgrAddrW + 8;

  logic        [NumClients-1:0] aw_mapped;
  logic        [NumClients-1:0] aw_elig;
  logic        [   ClientW-1:0] aw_idx;
  logic                         aw_any;
  logic                         aw_push_ready;
  logic                         wo_push_ready;
  logic                         w_push_ready;
  logic                         lb_pend_q;  // an unmapped write is between AW grant and its B
  logic                         lb_fire;
  logic                         lb_start;
  axi_mgr_ax_t                  aw_sel;
  axi_mgr_ax_t                  aw_out;
  logic                         aw_pop_valid;
  logic        [       AxW-1:0] aw_pop_data;
  logic        [           1:0] aw_count;
  logic                         wo_valid;
  logic        [       WoW-1:0] wo_data;
  logic        [           1:0] wo_count;
  logic        [   ClientW-1:0] w_client;
  logic                         w_discard;
  axi_mgr_id_t                  w_id;
  logic        [  MgrAddrW-1:0] w_addr;
  logic        [           7:0] w_len;
  logic                         w_fill;  // W beats of the W order head come from the filler
  logic                         fill_q;
  logic        [           7:0] w_beat_q;  // beats of the W order head already taken
  axi_mgr_w_t                   w_sel;
  axi_mgr_w_t                   w_filler;
  logic                         w_valid;
  logic                         w_accept;
  logic                         w_last_accept;
  logic                         w_push;
  logic                         w_pop_valid;
  logic        [        WW-1:0] w_pop_data;
  logic        [           1:0] w_count;

  // Client write buffers: the client's AW and W handshakes, and the AW offered for arbitration
  // once its W data is buffered.
  logic        [NumClients-1:0] wb_aw_ready;
  logic        [NumClients-1:0] wb_w_ready;
  logic        [NumClients-1:0] wb_offer;
  axi_mgr_ax_t [NumClients-1:0] wb_aw;
  logic        [NumClients-1:0] wb_w_valid;
  axi_mgr_w_t  [NumClients-1:0] wb_w;
  logic        [NumClients-1:0] wb_w_pop;

  for (genvar gc = 0; gc < NumClients; gc++) begin : gen_wbuf
    idscp_axi_mgr_wbuf u_wbuf (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .flush_i      (cli_rst_i),
        .aw_valid_i   (client_req_i[gc].aw_valid),
        .aw_i         (client_req_i[gc].aw),
        .aw_ready_o   (wb_aw_ready[gc]),
        .w_valid_i    (client_req_i[gc].w_valid),
        .w_i          (client_req_i[gc].w),
        .w_ready_o    (wb_w_ready[gc]),
        .issue_valid_o(wb_offer[gc]),
        .issue_aw_o   (wb_aw[gc]),
        .issue_i      (aw_gnt[gc]),
        .w_valid_o    (wb_w_valid[gc]),
        .w_o          (wb_w[gc]),
        .w_pop_i      (wb_w_pop[gc])
    );
  end

  always_comb begin
    for (int unsigned c = 0; c < NumClients; c++) begin
      aw_mapped[c] = addr_mapped(wb_aw[c].addr[MgrAddrW-1:30]);
      aw_elig[c]   = wb_offer[c] && wo_push_ready && aw_room[c] && !w_fill &&
                     (aw_mapped[c] ? (aw_credit && aw_push_ready) : !lb_pend_q);
    end
  end

  idscp_arb_rr #(
      .N(NumClients)
  ) u_aw_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (aw_elig),
      .advance_i(aw_any),
      .gnt_o    (aw_gnt),
      .gnt_idx_o(aw_idx)
  );

  assign aw_any  = |aw_elig;
  assign aw_sel  = wb_aw[aw_idx];
  assign aw_take = aw_any && aw_mapped[aw_idx];

  always_comb begin
    aw_out      = aw_sel;
    aw_out.addr = addr_window(aw_sel.addr[31:0], win_cfg_i);
    aw_out.prot = client_prot(aw_idx, aw_sel.prot);
  end

  // AW register towards the bus: loaded when empty or when the bus takes its AW in this cycle,
  // so the write buffers and this register hold no more AWs than one two-entry FIFO would.
  logic aw_out_valid_q;

  assign aw_push_ready = !aw_out_valid_q || mgr_rsp_i.aw_ready;
  assign aw_pop_valid  = aw_out_valid_q;
  assign aw_count      = {1'b0, aw_out_valid_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_out_valid_q <= 1'b0;
    end else if (aw_push_ready) begin
      aw_out_valid_q <= aw_take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (aw_take) begin
      aw_pop_data <= aw_out;
    end
  end

  // Fall-through: the W beats of a write granted in this cycle may pass in the same cycle (they
  // are already buffered); the path is the AW arbitration into the W multiplexer.
  idscp_fifo_sync #(
      .Width      (WoW),
      .Depth      (2),
      .FallThrough(1'b1)
  ) u_w_order (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(aw_any),
      .push_ready_o(wo_push_ready),
      .push_data_i ({aw_idx, !aw_mapped[aw_idx], aw_sel.id, aw_sel.addr, aw_sel.len}),
      .pop_valid_o (wo_valid),
      .pop_ready_i (w_last_accept),
      .pop_data_o  (wo_data),
      .count_o     (wo_count)
  );

  assign {w_client, w_discard, w_id, w_addr, w_len} = wo_data;

  // W filler. The clients' reset empties their write buffers, but every AW granted must get its
  // W beats: while cli_rst_i is high, and then until the W order is empty (no AW is granted
  // meanwhile), the head's remaining beats are made here, with no byte strobed and WLAST on the
  // beat its length gives.
  assign w_fill = cli_rst_i || fill_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_q <= 1'b0;
    end else if (cli_rst_i) begin
      fill_q <= 1'b1;
    end else if (!wo_valid) begin
      fill_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_beat_q <= '0;
    end else if (w_last_accept) begin
      w_beat_q <= '0;
    end else if (w_accept) begin
      w_beat_q <= w_beat_q + 8'd1;
    end
  end

  always_comb begin
    w_filler      = '0;
    w_filler.last = (w_beat_q == w_len);
  end

  assign w_sel         = w_fill ? w_filler : wb_w[w_client];
  assign w_valid       = wo_valid && (w_fill || wb_w_valid[w_client]);
  assign w_accept      = w_valid && (w_discard || w_push_ready);
  assign w_push        = w_valid && !w_discard && w_push_ready;
  assign w_last_accept = w_accept && w_sel.last;
  assign lb_start      = w_last_accept && w_discard && !w_fill;

  always_comb begin
    for (int unsigned c = 0; c < NumClients; c++) begin
      wb_w_pop[c] = w_accept && !w_fill && (w_client == ClientW'(c));
    end
  end

  // A local write between its AW grant and its B: the clients' reset drops its B (the filler
  // takes its W order entry, and no AW is granted before that entry has left).
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lb_pend_q <= 1'b0;
    end else if (cli_rst_i) begin
      lb_pend_q <= 1'b0;
    end else if (aw_any && !aw_mapped[aw_idx]) begin
      lb_pend_q <= 1'b1;
    end else if (lb_fire) begin
      lb_pend_q <= 1'b0;
    end
  end

  idscp_fifo_sync #(
      .Width      (WW),
      .Depth      (2),
      .FallThrough(1'b0)
  ) u_w_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(w_push),
      .push_ready_o(w_push_ready),
      .push_data_i (w_sel),
      .pop_valid_o (w_pop_valid),
      .pop_ready_i (mgr_rsp_i.w_ready),
      .pop_data_o  (w_pop_data),
      .count_o     (w_count)
  );

  // ------------------------------------------------------------------------------------------
  // Response side
  // ------------------------------------------------------------------------------------------
  logic       [NumClients-1:0] cl_b_valid;
  logic       [NumClients-1:0] cl_b_ready;
  logic       [NumClients-1:0] cl_r_valid;
  logic       [NumClients-1:0] cl_r_ready;
  axi_mgr_b_t [NumClients-1:0] cl_b;
  axi_mgr_r_t [NumClients-1:0] cl_r;
  logic                        mgr_b_ready;
  logic                        mgr_r_ready;
  logic       [    MaxOut-1:0] table_valid;
  logic                        lb_busy;

  always_comb begin
    for (int unsigned c = 0; c < NumClients; c++) begin
      cl_b_ready[c] = client_req_i[c].b_ready;
      cl_r_ready[c] = client_req_i[c].r_ready;
    end
  end

  assign cl_b_take = cl_b_valid & cl_b_ready;
  assign cl_r_take = cl_r_valid & cl_r_ready;

  idscp_axi_mgr_resp #(
      .MaxOut    (MaxOut),
      .NumClients(NumClients),
      .Buffered  (RspBuffered)
  ) u_resp (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .flush_i         (cli_rst_i),
      .ar_alloc_i      (ar_take),
      .ar_alloc_id_i   (ar_sel.id),
      .ar_alloc_addr_i (ar_out.addr),
      .aw_alloc_i      (aw_take),
      .aw_alloc_id_i   (aw_sel.id),
      .aw_alloc_addr_i (aw_out.addr),
      .rel_r_o         (rel_r),
      .rel_b_o         (rel_b),
      .table_valid_o   (table_valid),
      .lr_start_i      (ar_any && !ar_mapped[ar_idx]),
      .lr_id_i         (ar_sel.id),
      .lr_len_i        (ar_sel.len),
      .lr_addr_i       (ar_sel.addr),
      .lr_client_i     (ar_idx),
      .lr_busy_o       (lr_busy),
      .lb_start_i      (lb_start),
      .lb_id_i         (w_id),
      .lb_addr_i       (w_addr),
      .lb_client_i     (w_client),
      .lb_busy_o       (lb_busy),
      .lb_fire_o       (lb_fire),
      .mgr_b_valid_i   (mgr_rsp_i.b_valid),
      .mgr_b_i         (mgr_rsp_i.b),
      .mgr_b_ready_o   (mgr_b_ready),
      .mgr_r_valid_i   (mgr_rsp_i.r_valid),
      .mgr_r_i         (mgr_rsp_i.r),
      .mgr_r_ready_o   (mgr_r_ready),
      .client_b_valid_o(cl_b_valid),
      .client_b_o      (cl_b),
      .client_b_ready_i(cl_b_ready),
      .client_r_valid_o(cl_r_valid),
      .client_r_o      (cl_r),
      .client_r_ready_i(cl_r_ready),
      .err_o           (err_o)
  );

  // ------------------------------------------------------------------------------------------
  // Outputs
  // ------------------------------------------------------------------------------------------
  always_comb begin
    for (int unsigned c = 0; c < NumClients; c++) begin
      client_rsp_o[c]          = '0;
      client_rsp_o[c].ar_ready = ar_gnt[c];
      client_rsp_o[c].aw_ready = wb_aw_ready[c];
      client_rsp_o[c].w_ready  = wb_w_ready[c];
      client_rsp_o[c].b        = cl_b[c];
      client_rsp_o[c].b_valid  = cl_b_valid[c];
      client_rsp_o[c].r        = cl_r[c];
      client_rsp_o[c].r_valid  = cl_r_valid[c];
    end
  end

  always_comb begin
    mgr_req_o          = '0;
    mgr_req_o.aw       = axi_mgr_ax_t'(aw_pop_data);
    mgr_req_o.aw_valid = aw_pop_valid;
    mgr_req_o.w        = axi_mgr_w_t'(w_pop_data);
    mgr_req_o.w_valid  = w_pop_valid;
    mgr_req_o.b_ready  = mgr_b_ready;
    mgr_req_o.ar       = axi_mgr_ax_t'(ar_pop_data);
    mgr_req_o.ar_valid = ar_pop_valid;
    mgr_req_o.r_ready  = mgr_r_ready;
  end

  // FIFO counts are checked by the FIFOs themselves.
  logic unused_counts;
  assign unused_counts = ^{ar_count, aw_count, w_count, wo_count, lb_busy};

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
  logic aw_stall;
  logic w_stall;
  logic ar_stall;

  assign aw_stall = mgr_req_o.aw_valid && !mgr_rsp_i.aw_ready;
  assign w_stall  = mgr_req_o.w_valid && !mgr_rsp_i.w_ready;
  assign ar_stall = mgr_req_o.ar_valid && !mgr_rsp_i.ar_ready;

  `IDSCP_ASSERT(ArGrantOneHot, $onehot0(ar_gnt))
  `IDSCP_ASSERT(AwGrantOneHot, $onehot0(aw_gnt))
  `IDSCP_ASSERT(CreditInRange, 32'(credit_out) <= MaxOut)
  `IDSCP_ASSERT(CreditMatchesTable, credit_out == CntW'($countones(table_valid)))
  `IDSCP_ASSERT(NoReleaseWhenEmpty, ((32'(rel_r) + 32'(rel_b)) <= 32'(credit_out)))
  `IDSCP_ASSERT(NoTakeBeyondLimit, ((32'(credit_out) + 32'(ar_take) + 32'(aw_take)) <= MaxOut))
  `IDSCP_ASSERT(LocalWrOnePending, (aw_any && !aw_mapped[aw_idx]) |-> !lb_pend_q)
  `IDSCP_ASSERT(WOnlyHeadClient, (w_accept |-> wo_valid))
  `IDSCP_ASSERT(NoGrantInClientReset, cli_rst_i |-> !(ar_any || aw_any))
  `IDSCP_ASSERT(NoAwGrantWhileFilling, w_fill |-> !aw_any)
  // The W beats of a burst never outnumber its length.
  `IDSCP_ASSERT(WBeatsWithinLen, (wo_valid && !w_discard) |-> (w_beat_q <= w_len))
  `IDSCP_ASSERT(MgrAwHeld, aw_stall |=> (mgr_req_o.aw_valid && $stable(mgr_req_o.aw)))
  `IDSCP_ASSERT(MgrWHeld, w_stall |=> (mgr_req_o.w_valid && $stable(mgr_req_o.w)))
  `IDSCP_ASSERT(MgrArHeld, ar_stall |=> (mgr_req_o.ar_valid && $stable(mgr_req_o.ar)))
  `IDSCP_ASSERT_KNOWN(MgrAwValidKnown, mgr_req_o.aw_valid)
  `IDSCP_ASSERT_KNOWN(MgrWValidKnown, mgr_req_o.w_valid)
  `IDSCP_ASSERT_KNOWN(MgrArValidKnown, mgr_req_o.ar_valid)
  `IDSCP_ASSERT_KNOWN(MgrBReadyKnown, mgr_req_o.b_ready)
  `IDSCP_ASSERT_KNOWN(MgrRReadyKnown, mgr_req_o.r_ready)
  `IDSCP_ASSERT_KNOWN_IF(MgrAwKnown, mgr_req_o.aw, mgr_req_o.aw_valid)
  `IDSCP_ASSERT_KNOWN_IF(MgrWKnown, mgr_req_o.w, mgr_req_o.w_valid)
  `IDSCP_ASSERT_KNOWN_IF(MgrArKnown, mgr_req_o.ar, mgr_req_o.ar_valid)

  // Client channel state as packed vectors, one bit or field per client.
  logic        [NumClients-1:0] cl_ar_stall;
  logic        [NumClients-1:0] cl_aw_stall;
  logic        [NumClients-1:0] cl_w_stall;
  logic        [NumClients-1:0] cl_b_stall;
  logic        [NumClients-1:0] cl_r_stall;
  logic        [NumClients-1:0] cl_ar_valid;
  logic        [NumClients-1:0] cl_aw_valid;
  logic        [NumClients-1:0] cl_w_valid;
  axi_mgr_ax_t [NumClients-1:0] cl_ar;
  axi_mgr_ax_t [NumClients-1:0] cl_aw;
  axi_mgr_w_t  [NumClients-1:0] cl_w;
  axi_mgr_b_t  [NumClients-1:0] cl_b_out;
  axi_mgr_r_t  [NumClients-1:0] cl_r_out;
  logic        [NumClients-1:0] cl_b_out_valid;
  logic        [NumClients-1:0] cl_r_out_valid;

  always_comb begin
    for (int unsigned c = 0; c < NumClients; c++) begin
      cl_ar_valid[c]    = client_req_i[c].ar_valid;
      cl_aw_valid[c]    = client_req_i[c].aw_valid;
      cl_w_valid[c]     = client_req_i[c].w_valid;
      cl_ar[c]          = client_req_i[c].ar;
      cl_aw[c]          = client_req_i[c].aw;
      cl_w[c]           = client_req_i[c].w;
      cl_b_out[c]       = client_rsp_o[c].b;
      cl_r_out[c]       = client_rsp_o[c].r;
      cl_b_out_valid[c] = client_rsp_o[c].b_valid;
      cl_r_out_valid[c] = client_rsp_o[c].r_valid;
      cl_ar_stall[c]    = client_req_i[c].ar_valid && !client_rsp_o[c].ar_ready;
      cl_aw_stall[c]    = client_req_i[c].aw_valid && !client_rsp_o[c].aw_ready;
      cl_w_stall[c]     = client_req_i[c].w_valid && !client_rsp_o[c].w_ready;
      cl_b_stall[c]     = client_rsp_o[c].b_valid && !client_req_i[c].b_ready;
      cl_r_stall[c]     = client_rsp_o[c].r_valid && !client_req_i[c].r_ready;
    end
  end

  // The client-side handshakes start again after the clients' reset: not checked across it.
  logic cl_run;

  assign cl_run = rst_ni && !cli_rst_i;

  for (genvar c = 0; c < NumClients; c++) begin : gen_client_checks
    `IDSCP_ASSUME(ClientArHeld, cl_ar_stall[c] |=> (cl_ar_valid[c] && $stable(cl_ar[c])), clk_i,
                  cl_run)
    `IDSCP_ASSUME(ClientAwHeld, cl_aw_stall[c] |=> (cl_aw_valid[c] && $stable(cl_aw[c])), clk_i,
                  cl_run)
    `IDSCP_ASSUME(ClientWHeld, cl_w_stall[c] |=> (cl_w_valid[c] && $stable(cl_w[c])), clk_i, cl_run)
    `IDSCP_ASSERT(ClientBHeld, cl_b_stall[c] |=> (cl_b_out_valid[c] && $stable(cl_b_out[c])), clk_i,
                  cl_run)
    `IDSCP_ASSERT(ClientRHeld, cl_r_stall[c] |=> (cl_r_out_valid[c] && $stable(cl_r_out[c])), clk_i,
                  cl_run)
    `IDSCP_ASSERT_KNOWN_IF(ClientBKnown, cl_b_out[c], cl_b_out_valid[c])
    `IDSCP_ASSERT_KNOWN_IF(ClientRKnown, cl_r_out[c], cl_r_out_valid[c])
    if (RspBuffered[c]) begin : gen_buf_checks
      `IDSCP_ASSERT(BufRPendInRange, 32'(buf_r_pend_q[c]) <= BufBeats)
      `IDSCP_ASSERT(BufBPendInRange, 32'(buf_b_pend_q[c]) <= BufBeats)
    end
  end

  `IDSCP_ASSERT_KNOWN(ClientArReadyKnown, ar_gnt)
  `IDSCP_ASSERT_KNOWN(ClientAwReadyKnown, {aw_gnt, wb_aw_ready, wb_w_ready})
  `IDSCP_ASSERT_KNOWN(ClientRspValidKnown, {cl_b_out_valid, cl_r_out_valid})
  `IDSCP_ASSERT_KNOWN(ErrRdValidKnown, err_o[AxiMgrErrRead].valid)
  `IDSCP_ASSERT_KNOWN(ErrWrValidKnown, err_o[AxiMgrErrWrite].valid)
  `IDSCP_ASSERT_KNOWN_IF(ErrRdKnown, err_o[AxiMgrErrRead], err_o[AxiMgrErrRead].valid)
  `IDSCP_ASSERT_KNOWN_IF(ErrWrKnown, err_o[AxiMgrErrWrite], err_o[AxiMgrErrWrite].valid)

endmodule
