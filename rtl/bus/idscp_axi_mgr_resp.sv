// AXI4 manager response side.
//
// Holds the outstanding-transaction table (MaxOut entries: direction, ID, SoC address, order
// among the entries of the same direction and ID, first error response, poison), allocated when
// the top grants a mapped AR or AW. B and R from the bus pass a two-entry FIFO each (registered
// ready), are matched with the oldest entry of their direction and ID, and are routed to the
// client of their ID class; a response of an unknown class or without an entry is dropped. The
// response side never waits for a client: a client marked in Buffered gets a two-entry B and R
// FIFO of its own, whose room the top checks before granting that client's address; every
// other client keeps b_ready and r_ready high (assumed). The local DECERR engines answer one
// unmapped read (len + 1 beats) and one unmapped write (one B) at a time; a local beat and a bus
// beat for the same client in one cycle take turns (the loser wins the next cycle), so neither
// starves the other. Error events (SLVERR, DECERR, RUSER poison, dropped responses) leave from
// registers one cycle later; a read burst is reported once, at its last beat, a response
// without an entry once per beat. flush_i (the clients in reset) orphans every entry: an
// orphaned entry's responses are matched and release it as usual but go to no client and raise
// no event; it also empties the client buffers and stops the local engines.
module idscp_axi_mgr_resp
  import idscp_pkg::*;
  import idscp_axi_pkg::*;
  import idscp_axi_mgr_pkg::*;
#(
    parameter int unsigned                  MaxOut     = 8,
    parameter int unsigned                  NumClients = 4,
    parameter logic        [NumClients-1:0] Buffered   = '0,
    // Derived, do not override
    parameter int unsigned                  ClientW    = (NumClients > 1) ? $clog2(NumClients) : 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,  // the clients are in reset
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
    output logic lb_fire_o,  // the local B leaves this cycle
    // Bus responses
    input logic mgr_b_valid_i,
    input axi_mgr_b_t mgr_b_i,
    output logic mgr_b_ready_o,
    input logic mgr_r_valid_i,
    input axi_mgr_r_t mgr_r_i,
    output logic mgr_r_ready_o,
    // Client responses
    output logic [NumClients-1:0] client_b_valid_o,
    output axi_mgr_b_t [NumClients-1:0] client_b_o,
    input logic [NumClients-1:0] client_b_ready_i,
    output logic [NumClients-1:0] client_r_valid_o,
    output axi_mgr_r_t [NumClients-1:0] client_r_o,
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
  logic        [MaxOut-1:0]               poison_q;
  logic        [MaxOut-1:0]               orphan_q;  // issued before the clients' last reset
  logic        [MaxOut-1:0]               orphan;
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
  logic                      b_orph;
  logic                      r_orph;
  logic                      b_fwd;  // the bus beat goes to its client
  logic                      r_fwd;

  assign b_client = class_client(b.id.class_);
  assign r_client = class_client(r.id.class_);
  assign b_known  = (|b_match) && (b_client < NumClients);
  assign r_known  = (|r_match) && (r_client < NumClients);
  // Orphaned entries, and every entry while the clients are in reset: matched, not forwarded.
  assign orphan   = orphan_q | {MaxOut{flush_i}};
  assign b_orph   = |(b_match & orphan);
  assign r_orph   = |(r_match & orphan);
  assign b_fwd    = b_known && !b_orph;
  assign r_fwd    = r_known && !r_orph;
  assign b_cl     = ClientW'(b_client);
  assign r_cl     = ClientW'(r_client);

  // Local engines.
  logic                       lb_valid_q;
  axi_mgr_id_t                lb_id_q;
  logic        [MgrAddrW-1:0] lb_addr_q;
  logic        [ ClientW-1:0] lb_client_q;
  logic                       lb_fire;
  logic                       lb_turn_q;  // the local B lost its turn last cycle
  logic                       lr_valid_q;
  axi_mgr_id_t                lr_id_q;
  logic        [         7:0] lr_left_q;
  logic        [MgrAddrW-1:0] lr_addr_q;
  logic        [ ClientW-1:0] lr_client_q;
  logic                       lr_fire;
  logic                       lr_last;
  logic                       lr_turn_q;  // the local R lost its turn last cycle
  logic                       b_same;  // bus and local B for the same client
  logic                       r_same;

  // Every sink (client or its buffer) takes a beat in every cycle, so a beat leaves unless the
  // other source of its client has the turn.
  assign lr_last = (lr_left_q == '0);
  assign b_same  = b_valid && b_fwd && lb_valid_q && (lb_client_q == b_cl);
  assign r_same  = r_valid && r_fwd && lr_valid_q && (lr_client_q == r_cl);
  assign lb_fire = lb_valid_q && !flush_i && (!b_same || lb_turn_q);
  assign lr_fire = lr_valid_q && !flush_i && (!r_same || lr_turn_q);
  assign b_pop   = b_valid && !(b_same && lb_fire);
  assign r_pop   = r_valid && !(r_same && lr_fire);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lb_valid_q <= 1'b0;
      lr_valid_q <= 1'b0;
      lr_left_q  <= '0;
      lb_turn_q  <= 1'b0;
      lr_turn_q  <= 1'b0;
    end else if (flush_i) begin
      // The local answers are for clients in reset.
      lb_valid_q <= 1'b0;
      lr_valid_q <= 1'b0;
      lb_turn_q  <= 1'b0;
      lr_turn_q  <= 1'b0;
    end else begin
      lb_turn_q <= lb_valid_q && !lb_fire;
      lr_turn_q <= lr_valid_q && !lr_fire;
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
  assign lb_fire_o = lb_fire;

  // Beats towards each client this cycle: the local beat when it fires, else the bus beat.
  axi_mgr_b_t                  lb_beat;
  axi_mgr_r_t                  lr_beat;
  logic       [NumClients-1:0] sink_b_valid;
  axi_mgr_b_t [NumClients-1:0] sink_b;
  logic       [NumClients-1:0] sink_r_valid;
  axi_mgr_r_t [NumClients-1:0] sink_r;

  always_comb begin
    lb_beat      = '0;
    lb_beat.id   = lb_id_q;
    lb_beat.resp = RespDecErr;
    lr_beat      = '0;
    lr_beat.id   = lr_id_q;
    lr_beat.resp = RespDecErr;
    lr_beat.last = lr_last;
  end

  always_comb begin
    for (int unsigned c = 0; c < NumClients; c++) begin
      if (lb_fire && (lb_client_q == ClientW'(c))) begin
        sink_b_valid[c] = 1'b1;
        sink_b[c]       = lb_beat;
      end else begin
        sink_b_valid[c] = b_pop && b_fwd && (b_cl == ClientW'(c));
        sink_b[c]       = b;
      end
      if (lr_fire && (lr_client_q == ClientW'(c))) begin
        sink_r_valid[c] = 1'b1;
        sink_r[c]       = lr_beat;
      end else begin
        sink_r_valid[c] = r_pop && r_fwd && (r_cl == ClientW'(c));
        sink_r[c]       = r;
      end
    end
  end

  // Per-client buffers or direct outputs.
  logic [NumClients-1:0] buf_b_ready;
  logic [NumClients-1:0] buf_r_ready;

  for (genvar gc = 0; gc < NumClients; gc++) begin : gen_client_out
    if (Buffered[gc]) begin : gen_buffered
      logic [BW-1:0] pop_b;
      logic [RW-1:0] pop_r;
      logic [   1:0] cnt_b;
      logic [   1:0] cnt_r;

      idscp_fifo_sync #(
          .Width      (BW),
          .Depth      (2),
          .FallThrough(1'b0)
      ) u_cl_b_fifo (
          .clk_i       (clk_i),
          .rst_ni      (rst_ni),
          .flush_i     (flush_i),
          .push_valid_i(sink_b_valid[gc]),
          .push_ready_o(buf_b_ready[gc]),
          .push_data_i (sink_b[gc]),
          .pop_valid_o (client_b_valid_o[gc]),
          .pop_ready_i (client_b_ready_i[gc]),
          .pop_data_o  (pop_b),
          .count_o     (cnt_b)
      );

      idscp_fifo_sync #(
          .Width      (RW),
          .Depth      (2),
          .FallThrough(1'b0)
      ) u_cl_r_fifo (
          .clk_i       (clk_i),
          .rst_ni      (rst_ni),
          .flush_i     (flush_i),
          .push_valid_i(sink_r_valid[gc]),
          .push_ready_o(buf_r_ready[gc]),
          .push_data_i (sink_r[gc]),
          .pop_valid_o (client_r_valid_o[gc]),
          .pop_ready_i (client_r_ready_i[gc]),
          .pop_data_o  (pop_r),
          .count_o     (cnt_r)
      );

      assign client_b_o[gc] = axi_mgr_b_t'(pop_b);
      assign client_r_o[gc] = axi_mgr_r_t'(pop_r);

      logic unused_cnt;
      assign unused_cnt = ^{cnt_b, cnt_r};
    end else begin : gen_direct
      assign client_b_valid_o[gc] = sink_b_valid[gc];
      assign client_b_o[gc]       = sink_b[gc];
      assign client_r_valid_o[gc] = sink_r_valid[gc];
      assign client_r_o[gc]       = sink_r[gc];
      assign buf_b_ready[gc]      = 1'b1;
      assign buf_r_ready[gc]      = 1'b1;
    end
  end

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

  logic r_beat_poison;

  assign r_beat_poison = r.user[RUserPoison];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q    <= '0;
      order_q    <= '0;
      err_resp_q <= '{default: RespOkay};
      poison_q   <= '0;
      orphan_q   <= '0;
    end else begin
      if (flush_i) begin
        orphan_q <= '1;
      end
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
        if (r_pop && r_known && (r_slot == SlotW'(e)) && r_beat_poison) begin
          poison_q[e] <= 1'b1;
        end
      end
      if (ar_alloc_i) begin
        valid_q[ar_slot]    <= 1'b1;
        order_q[ar_slot]    <= order_of(1'b0, ar_alloc_id_i, leaving);
        err_resp_q[ar_slot] <= RespOkay;
        poison_q[ar_slot]   <= 1'b0;
        orphan_q[ar_slot]   <= 1'b0;
      end
      if (aw_alloc_i) begin
        valid_q[aw_slot]    <= 1'b1;
        order_q[aw_slot]    <= order_of(1'b1, aw_alloc_id_i, leaving);
        err_resp_q[aw_slot] <= RespOkay;
        poison_q[aw_slot]   <= 1'b0;
        orphan_q[aw_slot]   <= 1'b0;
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
  logic             r_poisoned;

  assign r_first_err = (err_resp_q[r_slot] != RespOkay) ? err_resp_q[r_slot] : r.resp;
  assign r_poisoned  = poison_q[r_slot] || r_beat_poison;

  function automatic logic is_prefetch(axi_mgr_id_t id);
    return (id.class_ == IdClassDcacheRefill) && id.index[RefillIdPrefetch];
  endfunction

  // Syndrome of a read error: bits 1:0 the first error response, bit 2 RUSER poison.
  always_comb begin
    err_rd_d     = ErrEventNone;
    err_rd_d.src = ErrSrcBusRead;
    err_rd_d.sev = SevUncorrectable;
    if (flush_i) begin
      err_rd_d.valid = 1'b0;
    end else if (r_pop && !r_known) begin
      err_rd_d.valid     = 1'b1;
      err_rd_d.syndrome  = {2'b00, r.id};
      err_rd_d.requester = id_requester(r.id);
    end else if (r_rel && !r_orph && (is_err(r_first_err) || r_poisoned)) begin
      err_rd_d.valid     = 1'b1;
      // A data-cache prefetch's read (ID bit RefillIdPrefetch) serves no access: its error
      // loses no data and is logged as correctable; the access that later needs the line reads
      // it again and gets its own record.
      err_rd_d.sev       = is_prefetch(r.id) ? SevCorrectable : SevUncorrectable;
      err_rd_d.addr      = addr_q[r_slot];
      err_rd_d.syndrome  = {5'b0, r_poisoned, r_first_err};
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
    if (flush_i) begin
      err_wr_d.valid = 1'b0;
    end else if (b_pop && !b_known) begin
      err_wr_d.valid     = 1'b1;
      err_wr_d.syndrome  = {2'b00, b.id};
      err_wr_d.requester = id_requester(b.id);
    end else if (b_rel && !b_orph && is_err(b.resp)) begin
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
  `IDSCP_ASSERT(BMatchOneHot, $onehot0(b_match))
  `IDSCP_ASSERT(RMatchOneHot, $onehot0(r_match))
  `IDSCP_ASSERT(ArAllocFree, ar_alloc_i |-> !valid_q[ar_slot])
  `IDSCP_ASSERT(AwAllocFree, aw_alloc_i |-> !valid_q[aw_slot])
  `IDSCP_ASSERT(TwoAllocsTwoSlots, (ar_alloc_i && aw_alloc_i) |-> (ar_slot != aw_slot))
  `IDSCP_ASSERT(NoAllocInFlush, flush_i |-> !(ar_alloc_i || aw_alloc_i))
  // Nothing reaches a client while the clients are in reset.
  `IDSCP_ASSERT(NoSinkInFlush, flush_i |-> ((sink_b_valid == '0) && (sink_r_valid == '0)))
  `IDSCP_ASSERT(LocalStartsWhenFree, !(lr_start_i && lr_valid_q) && !(lb_start_i && lb_valid_q))
  `IDSCP_ASSERT(LocalRdClientInRange, lr_valid_q |-> (32'(lr_client_q) < NumClients))
  `IDSCP_ASSERT(LocalWrClientInRange, lb_valid_q |-> (32'(lb_client_q) < NumClients))
  // A local beat that lost its turn leaves in the next cycle.
  `IDSCP_ASSERT(LocalRNotStarved, (lr_valid_q && !lr_fire) |=> lr_fire)
  `IDSCP_ASSERT(LocalBNotStarved, (lb_valid_q && !lb_fire) |=> lb_fire)
  // The top grants a buffered client only with room for every beat it will get.
  `IDSCP_ASSERT(SinkBRoom, (sink_b_valid & ~buf_b_ready) == '0)
  `IDSCP_ASSERT(SinkRRoom, (sink_r_valid & ~buf_r_ready) == '0)
  // A client without a buffer takes every beat.
  `IDSCP_ASSUME(DirectBReady, (client_b_valid_o & ~Buffered & ~client_b_ready_i) == '0)
  `IDSCP_ASSUME(DirectRReady, (client_r_valid_o & ~Buffered & ~client_r_ready_i) == '0)
  // The bus side of the B and R handshakes is the environment's: assumed, not asserted.
  `IDSCP_ASSUME(BusBHeld, (mgr_b_valid_i && !mgr_b_ready_o) |=> (mgr_b_valid_i && $stable(mgr_b_i)))
  `IDSCP_ASSUME(BusRHeld, (mgr_r_valid_i && !mgr_r_ready_o) |=> (mgr_r_valid_i && $stable(mgr_r_i)))
  `IDSCP_ASSERT_KNOWN(MgrBReadyKnown, mgr_b_ready_o)
  `IDSCP_ASSERT_KNOWN(MgrRReadyKnown, mgr_r_ready_o)
  `IDSCP_ASSERT_KNOWN(ClientBValidKnown, client_b_valid_o)
  `IDSCP_ASSERT_KNOWN(ClientRValidKnown, client_r_valid_o)
  `IDSCP_ASSERT_KNOWN(ErrRdKnown, err_o[AxiMgrErrRead].valid)
  `IDSCP_ASSERT_KNOWN(ErrWrKnown, err_o[AxiMgrErrWrite].valid)

endmodule
