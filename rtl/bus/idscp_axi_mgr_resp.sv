// AXI4 manager response side.
//
// Holds the outstanding-transaction table (MaxOut entries: direction, ID, SoC address, order
// among the entries of the same direction and ID, first error response), allocated when the
// top grants a mapped AR or AW. B and R from the bus pass a two-entry FIFO each (registered
// ready), are matched with the oldest entry of their direction and ID, and are routed to the
// client of their ID class; a response of an unknown class or without an entry is dropped.
// The local DECERR engines answer one unmapped read (len + 1 beats) and one unmapped write
// (one B) at a time, in cycles where no bus response is presented on that channel. Error
// events (SLVERR, DECERR, dropped responses) leave from registers one cycle later; a read
// burst is reported once, at its last beat.
module idscp_axi_mgr_resp
  import idscp_pkg::*;
  import idscp_axi_pkg::*;
  import idscp_axi_mgr_pkg::*;
#(
    parameter int unsigned MaxOut     = 8,
    parameter int unsigned NumClients = 4,
    // Derived, do not override
    parameter int unsigned ClientW    = (NumClients > 1) ? $clog2(NumClients) : 1
) (
    input logic clk_i,
    input logic rst_ni,
    // Table allocation (mapped grants)
    input logic ar_alloc_i,
    input axi_mgr_id_t ar_alloc_id_i,
    input logic [MgrAddrW-1:0] ar_alloc_addr_i,
    input logic aw_alloc_i,
    input axi_mgr_id_t aw_alloc_id_i,
    input logic [MgrAddrW-1:0] aw_alloc_addr_i,
    output logic rel_r_o,  // a read completed (credit back)
    output logic rel_b_o,  // a write completed (credit back)
    output logic [MaxOut-1:0] table_valid_o,
    // Local DECERR engines
    input logic lr_start_i,
    input axi_mgr_id_t lr_id_i,
    input logic [7:0] lr_len_i,
    input logic [MgrAddrW-1:0] lr_addr_i,
    input logic [ClientW-1:0] lr_client_i,
    output logic lr_busy_o,
    input logic lb_start_i,
    input axi_mgr_id_t lb_id_i,
    input logic [MgrAddrW-1:0] lb_addr_i,
    input logic [ClientW-1:0] lb_client_i,
    output logic lb_busy_o,
    // Bus responses
    input logic mgr_b_valid_i,
    input axi_mgr_b_t mgr_b_i,
    output logic mgr_b_ready_o,
    input logic mgr_r_valid_i,
    input axi_mgr_r_t mgr_r_i,
    output logic mgr_r_ready_o,
    // Client responses
    output logic [NumClients-1:0] client_b_valid_o,
    output axi_mgr_b_t client_b_o,
    input logic [NumClients-1:0] client_b_ready_i,
    output logic [NumClients-1:0] client_r_valid_o,
    output axi_mgr_r_t client_r_o,
    input logic [NumClients-1:0] client_r_ready_i,
    // Error events
    output idscp_err_event_t err_o[AxiMgrNumErr]
);

  `include "idscp_assert.svh"

  localparam int unsigned SlotW = (MaxOut > 1) ? $clog2(MaxOut) : 1;
  localparam int unsigned OrderW = 3;
  localparam int unsigned BW = $bits(axi_mgr_b_t);
  localparam int unsigned RW = $bits(axi_mgr_r_t);

  `IDSCP_PARAM_CHECK(gen_maxout_check, (MaxOut >= 1) && (MaxOut <= 8),
                     "idscp_axi_mgr_resp: MaxOut must be 1 to 8")
  `IDSCP_PARAM_CHECK(gen_clients_check, (NumClients >= 1) && (NumClients <= 8),
                     "idscp_axi_mgr_resp: NumClients must be 1 to 8")

  function automatic logic is_err(axi_resp_e resp);
    return (resp == RespSlvErr) || (resp == RespDecErr);
  endfunction

  // ------------------------------------------------------------------------------------------
  // Response FIFOs
  // ------------------------------------------------------------------------------------------
  logic                b_valid;
  logic       [BW-1:0] b_data;
  axi_mgr_b_t          b;
  logic                b_pop;
  logic                r_valid;
  logic       [RW-1:0] r_data;
  axi_mgr_r_t          r;
  logic                r_pop;
  logic       [   1:0] b_count;
  logic       [   1:0] r_count;

  idscp_fifo_sync #(
      .Width      (BW),
      .Depth      (2),
      .FallThrough(1'b0)
  ) u_b_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(mgr_b_valid_i),
      .push_ready_o(mgr_b_ready_o),
      .push_data_i (mgr_b_i),
      .pop_valid_o (b_valid),
      .pop_ready_i (b_pop),
      .pop_data_o  (b_data),
      .count_o     (b_count)
  );

  idscp_fifo_sync #(
      .Width      (RW),
      .Depth      (2),
      .FallThrough(1'b0)
  ) u_r_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(mgr_r_valid_i),
      .push_ready_o(mgr_r_ready_o),
      .push_data_i (mgr_r_i),
      .pop_valid_o (r_valid),
      .pop_ready_i (r_pop),
      .pop_data_o  (r_data),
      .count_o     (r_count)
  );

  assign b = axi_mgr_b_t'(b_data);
  assign r = axi_mgr_r_t'(r_data);

  // ------------------------------------------------------------------------------------------
  // Outstanding table: lookup
  // ------------------------------------------------------------------------------------------
  logic        [MaxOut-1:0]               valid_q;
  logic        [MaxOut-1:0]               write_q;
  axi_mgr_id_t [MaxOut-1:0]               id_q;
  logic        [MaxOut-1:0][MgrAddrW-1:0] addr_q;
  logic        [MaxOut-1:0][  OrderW-1:0] order_q;
  axi_resp_e   [MaxOut-1:0]               err_resp_q;
  logic        [MaxOut-1:0]               b_match;
  logic        [MaxOut-1:0]               r_match;
  logic        [ SlotW-1:0]               b_slot;
  logic        [ SlotW-1:0]               r_slot;

  always_comb begin
    b_slot = '0;
    r_slot = '0;
    for (int unsigned e = 0; e < MaxOut; e++) begin
      b_match[e] = valid_q[e] && write_q[e] && (id_q[e] == b.id) && (order_q[e] == '0);
      r_match[e] = valid_q[e] && !write_q[e] && (id_q[e] == r.id) && (order_q[e] == '0);
      if (b_match[e]) begin
        b_slot = SlotW'(e);
      end
      if (r_match[e]) begin
        r_slot = SlotW'(e);
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Routing
  // ------------------------------------------------------------------------------------------
  int unsigned               b_client;
  int unsigned               r_client;
  logic                      b_known;
  logic                      r_known;
  logic        [ClientW-1:0] b_cl;
  logic        [ClientW-1:0] r_cl;

  assign b_client = class_client(b.id.class_);
  assign r_client = class_client(r.id.class_);
  assign b_known  = (|b_match) && (b_client < NumClients);
  assign r_known  = (|r_match) && (r_client < NumClients);
  assign b_cl     = ClientW'(b_client);
  assign r_cl     = ClientW'(r_client);
  // Local engines. A local response, once presented, keeps its channel until accepted.
  logic                       lb_valid_q;
  axi_mgr_id_t                lb_id_q;
  logic        [MgrAddrW-1:0] lb_addr_q;
  logic        [ ClientW-1:0] lb_client_q;
  logic                       lb_fire;
  logic                       lr_valid_q;
  axi_mgr_id_t                lr_id_q;
  logic        [         7:0] lr_left_q;
  logic        [MgrAddrW-1:0] lr_addr_q;
  logic        [ ClientW-1:0] lr_client_q;
  logic                       lr_fire;
  logic                       lr_last;
  logic                       lb_sel;
  logic                       lr_sel;
  logic                       lb_hold_q;
  logic                       lr_hold_q;

  assign lr_last = (lr_left_q == '0);
  assign lb_sel  = lb_valid_q && (lb_hold_q || !b_valid);
  assign lr_sel  = lr_valid_q && (lr_hold_q || !r_valid);
  assign lb_fire = lb_sel && client_b_ready_i[lb_client_q];
  assign lr_fire = lr_sel && client_r_ready_i[lr_client_q];
  assign b_pop   = b_valid && !lb_sel && (!b_known || client_b_ready_i[b_cl]);
  assign r_pop   = r_valid && !lr_sel && (!r_known || client_r_ready_i[r_cl]);

  always_comb begin
    client_b_valid_o = '0;
    client_r_valid_o = '0;
    client_b_o       = b;
    client_r_o       = r;
    if (lb_sel) begin
      client_b_valid_o[lb_client_q] = 1'b1;
      client_b_o.id                 = lb_id_q;
      client_b_o.resp               = RespDecErr;
    end else if (b_valid && b_known) begin
      client_b_valid_o[b_cl] = 1'b1;
    end
    if (lr_sel) begin
      client_r_valid_o[lr_client_q] = 1'b1;
      client_r_o.id                 = lr_id_q;
      client_r_o.data               = '0;
      client_r_o.resp               = RespDecErr;
      client_r_o.last               = lr_last;
    end else if (r_valid && r_known) begin
      client_r_valid_o[r_cl] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lb_valid_q <= 1'b0;
      lr_valid_q <= 1'b0;
      lr_left_q  <= '0;
      lb_hold_q  <= 1'b0;
      lr_hold_q  <= 1'b0;
    end else begin
      lb_hold_q <= lb_sel && !lb_fire;
      lr_hold_q <= lr_sel && !lr_fire;
      if (lb_start_i) begin
        lb_valid_q <= 1'b1;
      end else if (lb_fire) begin
        lb_valid_q <= 1'b0;
      end
      if (lr_start_i) begin
        lr_valid_q <= 1'b1;
        lr_left_q  <= lr_len_i;
      end else if (lr_fire) begin
        lr_valid_q <= !lr_last;
        lr_left_q  <= lr_left_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (lb_start_i) begin
      lb_id_q     <= lb_id_i;
      lb_addr_q   <= lb_addr_i;
      lb_client_q <= lb_client_i;
    end
    if (lr_start_i) begin
      lr_id_q     <= lr_id_i;
      lr_addr_q   <= lr_addr_i;
      lr_client_q <= lr_client_i;
    end
  end

  assign lb_busy_o = lb_valid_q;
  assign lr_busy_o = lr_valid_q;

  // ------------------------------------------------------------------------------------------
  // Outstanding table: allocation and release
  // ------------------------------------------------------------------------------------------
  logic             b_rel;
  logic             r_rel;
  logic [SlotW-1:0] ar_slot;
  logic [SlotW-1:0] aw_slot;

  assign b_rel   = b_pop && b_known;
  assign r_rel   = r_pop && r_known && r.last;
  assign rel_b_o = b_rel;
  assign rel_r_o = r_rel;

  // AR takes the lowest free entry, AW the highest; the credit check leaves two free entries
  // when both allocate in one cycle.
  always_comb begin
    ar_slot = '0;
    aw_slot = '0;
    for (int e = MaxOut - 1; e >= 0; e--) begin
      if (!valid_q[e]) begin
        ar_slot = SlotW'(e);
      end
    end
    for (int e = 0; e < MaxOut; e++) begin
      if (!valid_q[e]) begin
        aw_slot = SlotW'(e);
      end
    end
  end

  // Order number of a new entry: entries of the same direction and ID that stay.
  function automatic logic [OrderW-1:0] order_of(logic wr, axi_mgr_id_t id,
                                                 logic [MaxOut-1:0] leaving);
    logic [OrderW-1:0] n;
    n = '0;
    for (int unsigned e = 0; e < MaxOut; e++) begin
      if (valid_q[e] && !leaving[e] && (write_q[e] == wr) && (id_q[e] == id)) begin
        n = n + 1'b1;
      end
    end
    return n;
  endfunction

  logic [MaxOut-1:0] leaving;

  always_comb begin
    leaving = '0;
    if (b_rel) begin
      leaving[b_slot] = 1'b1;
    end
    if (r_rel) begin
      leaving[r_slot] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q    <= '0;
      order_q    <= '0;
      err_resp_q <= '{default: RespOkay};
    end else begin
      for (int unsigned e = 0; e < MaxOut; e++) begin
        // Younger entries of the released ID move up in order.
        if (b_rel && valid_q[e] && write_q[e] && (id_q[e] == b.id) && !leaving[e]) begin
          order_q[e] <= order_q[e] - 1'b1;
        end
        if (r_rel && valid_q[e] && !write_q[e] && (id_q[e] == r.id) && !leaving[e]) begin
          order_q[e] <= order_q[e] - 1'b1;
        end
        if (leaving[e]) begin
          valid_q[e] <= 1'b0;
        end
        if (r_pop && r_known && (r_slot == SlotW'(e)) && is_err(
                r.resp
            ) && (err_resp_q[e] == RespOkay)) begin
          err_resp_q[e] <= r.resp;
        end
      end
      if (ar_alloc_i) begin
        valid_q[ar_slot]    <= 1'b1;
        order_q[ar_slot]    <= order_of(1'b0, ar_alloc_id_i, leaving);
        err_resp_q[ar_slot] <= RespOkay;
      end
      if (aw_alloc_i) begin
        valid_q[aw_slot]    <= 1'b1;
        order_q[aw_slot]    <= order_of(1'b1, aw_alloc_id_i, leaving);
        err_resp_q[aw_slot] <= RespOkay;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (ar_alloc_i) begin
      write_q[ar_slot] <= 1'b0;
      id_q[ar_slot]    <= ar_alloc_id_i;
      addr_q[ar_slot]  <= ar_alloc_addr_i;
    end
    if (aw_alloc_i) begin
      write_q[aw_slot] <= 1'b1;
      id_q[aw_slot]    <= aw_alloc_id_i;
      addr_q[aw_slot]  <= aw_alloc_addr_i;
    end
  end

  assign table_valid_o = valid_q;

  // ------------------------------------------------------------------------------------------
  // Error events
  // ------------------------------------------------------------------------------------------
  idscp_err_event_t err_rd_d;
  idscp_err_event_t err_wr_d;
  idscp_err_event_t err_rd_q;
  idscp_err_event_t err_wr_q;
  axi_resp_e        r_first_err;

  assign r_first_err = (err_resp_q[r_slot] != RespOkay) ? err_resp_q[r_slot] : r.resp;

  always_comb begin
    err_rd_d     = ErrEventNone;
    err_rd_d.src = ErrSrcBusRead;
    err_rd_d.sev = SevUncorrectable;
    if (r_pop && !r_known) begin
      err_rd_d.valid     = 1'b1;
      err_rd_d.syndrome  = {2'b00, r.id};
      err_rd_d.requester = id_requester(r.id);
    end else if (r_rel && is_err(r_first_err)) begin
      err_rd_d.valid     = 1'b1;
      err_rd_d.addr      = addr_q[r_slot];
      err_rd_d.syndrome  = {6'b0, r_first_err};
      err_rd_d.requester = id_requester(r.id);
    end else if (lr_fire && lr_last) begin
      err_rd_d.valid     = 1'b1;
      err_rd_d.addr      = lr_addr_q;
      err_rd_d.syndrome  = {6'b0, RespDecErr};
      err_rd_d.requester = id_requester(lr_id_q);
    end
  end

  always_comb begin
    err_wr_d     = ErrEventNone;
    err_wr_d.src = ErrSrcBusWrite;
    err_wr_d.sev = SevUncorrectable;
    if (b_pop && !b_known) begin
      err_wr_d.valid     = 1'b1;
      err_wr_d.syndrome  = {2'b00, b.id};
      err_wr_d.requester = id_requester(b.id);
    end else if (b_rel && is_err(b.resp)) begin
      err_wr_d.valid     = 1'b1;
      err_wr_d.addr      = addr_q[b_slot];
      err_wr_d.syndrome  = {6'b0, b.resp};
      err_wr_d.requester = id_requester(b.id);
    end else if (lb_fire) begin
      err_wr_d.valid     = 1'b1;
      err_wr_d.addr      = lb_addr_q;
      err_wr_d.syndrome  = {6'b0, RespDecErr};
      err_wr_d.requester = id_requester(lb_id_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_rd_q <= ErrEventNone;
      err_wr_q <= ErrEventNone;
    end else begin
      err_rd_q <= err_rd_d;
      err_wr_q <= err_wr_d;
    end
  end

  assign err_o[AxiMgrErrRead]  = err_rd_q;
  assign err_o[AxiMgrErrWrite] = err_wr_q;

  // FIFO counts are checked by the FIFOs themselves.
  logic unused_counts;
  assign unused_counts = ^{b_count, r_count};

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
  logic cl_b_stall;
  logic cl_r_stall;

  assign cl_b_stall = |(client_b_valid_o & ~client_b_ready_i);
  assign cl_r_stall = |(client_r_valid_o & ~client_r_ready_i);

  `IDSCP_ASSERT(BMatchOneHot, $onehot0(b_match))
  `IDSCP_ASSERT(RMatchOneHot, $onehot0(r_match))
  `IDSCP_ASSERT(ClientBOneHot, $onehot0(client_b_valid_o))
  `IDSCP_ASSERT(ClientROneHot, $onehot0(client_r_valid_o))
  `IDSCP_ASSERT(ArAllocFree, ar_alloc_i |-> !valid_q[ar_slot])
  `IDSCP_ASSERT(AwAllocFree, aw_alloc_i |-> !valid_q[aw_slot])
  `IDSCP_ASSERT(TwoAllocsTwoSlots, (ar_alloc_i && aw_alloc_i) |-> (ar_slot != aw_slot))
  `IDSCP_ASSERT(LocalStartsWhenFree, !(lr_start_i && lr_valid_q) && !(lb_start_i && lb_valid_q))
  `IDSCP_ASSERT(LocalRdClientInRange, lr_valid_q |-> (32'(lr_client_q) < NumClients))
  `IDSCP_ASSERT(LocalWrClientInRange, lb_valid_q |-> (32'(lb_client_q) < NumClients))
  // The bus side of the B and R handshakes is the environment's: assumed, not asserted.
  `IDSCP_ASSUME(BusBHeld, (mgr_b_valid_i && !mgr_b_ready_o) |=> (mgr_b_valid_i && $stable(mgr_b_i)))
  `IDSCP_ASSUME(BusRHeld, (mgr_r_valid_i && !mgr_r_ready_o) |=> (mgr_r_valid_i && $stable(mgr_r_i)))
  `IDSCP_ASSERT(ClientBHeld, cl_b_stall |=> ($stable(client_b_valid_o) && $stable(client_b_o)))
  `IDSCP_ASSERT(ClientRHeld, cl_r_stall |=> ($stable(client_r_valid_o) && $stable(client_r_o)))
  `IDSCP_ASSERT_KNOWN(MgrBReadyKnown, mgr_b_ready_o)
  `IDSCP_ASSERT_KNOWN(MgrRReadyKnown, mgr_r_ready_o)
  `IDSCP_ASSERT_KNOWN(ClientBValidKnown, client_b_valid_o)
  `IDSCP_ASSERT_KNOWN(ClientRValidKnown, client_r_valid_o)
  `IDSCP_ASSERT_KNOWN(ErrRdKnown, err_o[AxiMgrErrRead].valid)
  `IDSCP_ASSERT_KNOWN(ErrWrKnown, err_o[AxiMgrErrWrite].valid)
  `IDSCP_ASSERT_KNOWN_IF(ClientBKnown, client_b_o, |client_b_valid_o)
  `IDSCP_ASSERT_KNOWN_IF(ClientRKnown, client_r_o, |client_r_valid_o)

endmodule
