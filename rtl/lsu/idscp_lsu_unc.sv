// Load-store unit uncached accesses.
//
// One slot per hart for a device-window (AXI4 single beat, ID class IdClassCmpUncached with the
// hart as index, AxCACHE device, the access size, 8 bytes for LsuSizeDouble) or peripheral
// (register bus, 32 bits) access. start_i (end of the request's cycle 1) captures the access;
// the slot waits for the AXI4 port (AR, or AW with W) or the register bus, then for the
// response, and holds the result (the 8-byte block of the access, error) until the hart's
// replay consumes it (consume_i). Another device or peripheral request of the hart moves a held
// result into the hart's parked register (one per hart), which keeps it for the replay of that
// access (an interrupt handler's own device accesses come between); the parked result is
// replaced only by a younger one and dropped by a cancel. Requests to other regions keep both.
// The register bus has one request outstanding: the request is loaded into an output register,
// held until accepted, and the response comes one or more cycles later. A cancel frees a slot
// that has not been sent, or marks a sent one to drop its response. The lookup (lk_*) reports
// the slot of the request stage's hart and whether its held or parked result is the result of
// the replayed access (same operation, address, size and store data).
module idscp_lsu_unc
  import idscp_pkg::*;
  import idscp_axi_pkg::*;
  import idscp_cmp_pkg::*;
  import idscp_lsu_pkg::*;
#(
    parameter idscp_cfg_pkg::idscp_cfg_t Cfg      = idscp_cfg_pkg::ServerMain,
    // Derived, do not override
    parameter int unsigned               NumHarts = Cfg.NumHarts
) (
    input logic clk_i,
    input logic rst_ni,
    // Start, consume and cancel
    input logic start_i,
    input logic [HartIdW-1:0] start_hart_i,
    input logic start_reg_i,  // peripheral (register bus), else device
    input logic start_we_i,
    input logic [31:0] start_addr_i,
    input lsu_size_e start_size_i,
    input logic [63:0] start_wdata_i,  // lane-aligned in the 8-byte block
    input logic start_priv_i,
    input logic consume_i,  // the request stage's hart takes its result
    input logic [NumHarts-1:0] cancel_i,
    // Lookup of the request stage's hart
    input logic lk_valid_i,  // the request stage holds a request of lk_hart_i
    input logic lk_uncached_i,  // that request is a device or peripheral load or store that
                                // can be performed (not an access the region rules fault)
    input logic lk_reissue_i,  // that request is a re-issue (lsu_req_t.reissue)
    input logic [HartIdW-1:0] lk_hart_i,
    input logic lk_we_i,
    input logic [31:0] lk_addr_i,
    input lsu_size_e lk_size_i,
    input logic [63:0] lk_wdata_i,  // lane-aligned like start_wdata_i
    output logic lk_held_match_o,  // a held or parked result of this very access
    output logic lk_busy_o,  // the slot is in use and not held
    output logic [31:0] lk_rdata_o,  // held word of the access
    output logic [31:0] lk_rdata_hi_o,  // held upper word of the block
    output logic lk_err_o,  // held error
    output logic lk_poison_o,  // held RUSER poison of a device read
    // Per-hart status
    output logic [NumHarts-1:0] ready_o,  // slot free or result held
    output logic [NumHarts-1:0] busy_o,  // access captured, in flight or dropping
    output logic [NumHarts-1:0] orphan_o,  // cancelled in flight: its response is dropped
    output logic [NumHarts-1:0] held_o,  // result held for the hart's re-issue
    // AXI4 read and write sources
    output logic ar_valid_o,
    output axi_mgr_ax_t ar_o,
    input logic ar_ready_i,
    output logic wr_valid_o,
    output axi_mgr_ax_t wr_aw_o,
    output axi_mgr_w_t wr_w_o,
    input logic wr_ready_i,
    input logic r_valid_i,  // R of class CmpUncached
    input axi_mgr_r_t r_i,
    input logic b_valid_i,  // B of class CmpUncached
    input axi_mgr_b_t b_i,
    // Register bus
    output logic reg_req_valid_o,
    input logic reg_req_ready_i,
    output idscp_reg_req_t reg_req_o,
    input logic reg_rsp_valid_i,
    input idscp_reg_rsp_t reg_rsp_i
);

  `include "idscp_assert.svh"

  localparam int unsigned HartW = (NumHarts > 1) ? $clog2(NumHarts) : 1;

  `IDSCP_PARAM_CHECK(gen_harts_check, (NumHarts >= 1) && (NumHarts <= MaxHarts),
                     "idscp_lsu_unc: NumHarts must be 1 to 4")

  lsu_unc_state_e [NumHarts-1:0]       state_q;
  lsu_unc_state_e [NumHarts-1:0]       state_d;
  logic           [NumHarts-1:0]       reg_q;
  logic           [NumHarts-1:0]       we_q;
  logic           [NumHarts-1:0][31:0] addr_q;
  lsu_size_e      [NumHarts-1:0]       size_q;
  logic           [NumHarts-1:0][63:0] wdata_q;
  logic           [NumHarts-1:0]       priv_q;
  logic           [NumHarts-1:0][63:0] rdata_q;
  logic           [NumHarts-1:0]       err_q;
  logic           [NumHarts-1:0]       poison_q;

  // ------------------------------------------------------------------------------------------
  // Source selection: round robin among the harts waiting for each path
  // ------------------------------------------------------------------------------------------
  logic           [NumHarts-1:0]       want_ar;
  logic           [NumHarts-1:0]       want_wr;
  logic           [NumHarts-1:0]       want_reg;
  logic           [NumHarts-1:0]       gnt_ar;
  logic           [NumHarts-1:0]       gnt_wr;
  logic           [NumHarts-1:0]       gnt_reg;
  logic           [   HartW-1:0]       ar_hart;
  logic           [   HartW-1:0]       wr_hart;
  logic           [   HartW-1:0]       reg_hart;
  logic                                ar_fire;
  logic                                wr_fire;
  logic                                reg_load;
  logic                                reg_out_valid_q;
  logic                                reg_wait_q;
  logic           [   HartW-1:0]       reg_owner_q;

  always_comb begin
    for (int unsigned h = 0; h < NumHarts; h++) begin
      want_ar[h]  = (state_q[h] == UncPend) && !reg_q[h] && !we_q[h];
      want_wr[h]  = (state_q[h] == UncPend) && !reg_q[h] && we_q[h];
      want_reg[h] = (state_q[h] == UncPend) && reg_q[h];
    end
  end

  assign ar_valid_o = |want_ar;
  assign wr_valid_o = |want_wr;
  assign ar_fire    = ar_valid_o && ar_ready_i;
  assign wr_fire    = wr_valid_o && wr_ready_i;
  assign reg_load   = (|want_reg) && !reg_out_valid_q && !reg_wait_q;

  idscp_arb_rr #(
      .N(NumHarts)
  ) u_ar_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (want_ar),
      .advance_i(ar_fire),
      .gnt_o    (gnt_ar),
      .gnt_idx_o(ar_hart)
  );

  idscp_arb_rr #(
      .N(NumHarts)
  ) u_wr_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (want_wr),
      .advance_i(wr_fire),
      .gnt_o    (gnt_wr),
      .gnt_idx_o(wr_hart)
  );

  idscp_arb_rr #(
      .N(NumHarts)
  ) u_reg_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (want_reg),
      .advance_i(reg_load),
      .gnt_o    (gnt_reg),
      .gnt_idx_o(reg_hart)
  );

  // ------------------------------------------------------------------------------------------
  // AXI4 requests
  // ------------------------------------------------------------------------------------------
  always_comb begin
    ar_o           = '0;
    ar_o.id.class_ = IdClassCmpUncached;
    ar_o.id.index  = 3'(ar_hart);
    ar_o.addr      = MgrAddrW'(addr_q[ar_hart]);
    ar_o.len       = 8'd0;
    ar_o.size      = {1'b0, size_q[ar_hart]};
    ar_o.burst     = BurstIncr;
    ar_o.cache     = CacheDevice;
    ar_o.prot      = {2'b00, priv_q[ar_hart]};
  end

  always_comb begin
    wr_aw_o = '0;
    wr_aw_o.id.class_ = IdClassCmpUncached;
    wr_aw_o.id.index = 3'(wr_hart);
    wr_aw_o.addr = MgrAddrW'(addr_q[wr_hart]);
    wr_aw_o.len = 8'd0;
    wr_aw_o.size = {1'b0, size_q[wr_hart]};
    wr_aw_o.burst = BurstIncr;
    wr_aw_o.cache = CacheDevice;
    wr_aw_o.prot = {2'b00, priv_q[wr_hart]};
    wr_w_o.data = wdata_q[wr_hart];
    wr_w_o.strb = block_be(addr_q[wr_hart][2:0], size_q[wr_hart]);
    wr_w_o.last = 1'b1;
  end

  // ------------------------------------------------------------------------------------------
  // Register bus: one request in an output register, then one response
  // ------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reg_out_valid_q <= 1'b0;
      reg_wait_q      <= 1'b0;
      reg_owner_q     <= '0;
    end else begin
      if (reg_load) begin
        reg_out_valid_q <= 1'b1;
        reg_owner_q     <= reg_hart;
      end else if (reg_out_valid_q && reg_req_ready_i) begin
        reg_out_valid_q <= 1'b0;
        reg_wait_q      <= 1'b1;
      end
      if (reg_wait_q && reg_rsp_valid_i) begin
        reg_wait_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (reg_load) begin
      reg_req_o.addr     <= {addr_q[reg_hart][31:2], 2'b00};
      reg_req_o.we       <= we_q[reg_hart];
      reg_req_o.be       <= word_be(addr_q[reg_hart][1:0], size_q[reg_hart]);
      reg_req_o.wdata    <= wdata_q[reg_hart][31:0];
      reg_req_o.src.kind <= SrcHart;
      reg_req_o.src.hart <= HartIdW'(reg_hart);
    end
  end

  assign reg_req_valid_o = reg_out_valid_q;

  // ------------------------------------------------------------------------------------------
  // Slot state
  // ------------------------------------------------------------------------------------------
  logic [HartW-1:0] lk_h;
  logic             lk_ok;
  logic             slot_eq;  // the held result is of an access equal to the request's
  logic             park_eq;  // the parked result is
  logic             lk_first;  // the request stage holds a first issue of an uncached access
  logic             slot_match;  // the held result is that of the request stage's access
  logic             park_match;  // the parked result is (and the held one is not)

  logic [HartW-1:0] r_hart;
  logic [HartW-1:0] b_hart;
  logic             r_err;
  logic             b_err;

  // A single-beat read: last is always set and not needed.
  logic             unused_r_last;
  assign unused_r_last = r_i.last;

  assign r_hart        = HartW'(r_i.id.index);
  assign b_hart        = HartW'(b_i.id.index);
  assign r_err         = (r_i.resp == RespSlvErr) || (r_i.resp == RespDecErr);
  assign b_err         = (b_i.resp == RespSlvErr) || (b_i.resp == RespDecErr);

  always_comb begin
    state_d = state_q;
    for (int unsigned h = 0; h < NumHarts; h++) begin
      logic is_start;
      logic is_sent;
      logic is_rsp;
      is_start = start_i && (start_hart_i == HartIdW'(h));
      is_sent  = (ar_fire && (ar_hart == HartW'(h))) || (wr_fire && (wr_hart == HartW'(h))) ||
                 (reg_load && (reg_hart == HartW'(h)));
      is_rsp   = (r_valid_i && (r_hart == HartW'(h))) || (b_valid_i && (b_hart == HartW'(h))) ||
                 (reg_wait_q && reg_rsp_valid_i && (reg_owner_q == HartW'(h)));
      unique case (state_q[h])
        // UncIdle: free; a start captures an access.
        UncIdle: begin
          if (is_start && !cancel_i[h]) begin
            state_d[h] = UncPend;
          end
        end
        // UncPend: waiting for the AXI4 port or the register bus.
        UncPend: begin
          if (is_sent) begin
            state_d[h] = cancel_i[h] ? UncDrop : UncWait;
          end else if (cancel_i[h]) begin
            state_d[h] = UncIdle;
          end
        end
        // UncWait: sent; the response is held for the replay.
        UncWait: begin
          if (is_rsp) begin
            state_d[h] = cancel_i[h] ? UncIdle : UncHeld;
          end else if (cancel_i[h]) begin
            state_d[h] = UncDrop;
          end
        end
        // UncHeld: result waiting for the replay; the hart's next device or peripheral request
        // frees the slot: it takes the result (consume_i), or the result moves to the parked
        // register (see park_*) and a new start captures the new access. Requests to other
        // regions keep it.
        UncHeld: begin
          if (cancel_i[h]) begin
            state_d[h] = UncIdle;
          end else if (is_start) begin
            state_d[h] = UncPend;
          end else if (lk_valid_i && lk_uncached_i && (lk_hart_i == HartIdW'(h)) &&
                       !park_match) begin
            // Taken by its re-issue, moved to the parked register, or dropped by a first
            // issue of an equal access (the access it belonged to was abandoned).
            state_d[h] = UncIdle;
          end
        end
        // UncDrop: cancelled in flight; the response is dropped.
        UncDrop: begin
          if (is_rsp) begin
            state_d[h] = UncIdle;
          end
        end
        default: state_d[h] = UncIdle;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= '{default: UncIdle};
    end else begin
      state_q <= state_d;
    end
  end

  for (genvar h = 0; h < NumHarts; h++) begin : gen_slot
    logic is_start;
    logic r_here;
    logic b_here;
    logic reg_here;

    assign is_start = start_i && (start_hart_i == HartIdW'(h));
    assign r_here   = r_valid_i && (r_hart == HartW'(h));
    assign b_here   = b_valid_i && (b_hart == HartW'(h));
    assign reg_here = reg_wait_q && reg_rsp_valid_i && (reg_owner_q == HartW'(h));

    always_ff @(posedge clk_i) begin
      if (is_start) begin
        reg_q[h]   <= start_reg_i;
        we_q[h]    <= start_we_i;
        addr_q[h]  <= start_addr_i;
        size_q[h]  <= start_size_i;
        wdata_q[h] <= start_wdata_i;
        priv_q[h]  <= start_priv_i;
      end
      if (r_here) begin
        rdata_q[h]  <= r_i.data;
        err_q[h]    <= r_err;
        poison_q[h] <= r_i.user[RUserPoison];
      end else if (b_here) begin
        rdata_q[h]  <= '0;
        err_q[h]    <= b_err;
        poison_q[h] <= 1'b0;
      end else if (reg_here) begin
        rdata_q[h]  <= {2{reg_rsp_i.rdata}};
        err_q[h]    <= reg_rsp_i.err;
        poison_q[h] <= 1'b0;
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Lookup
  // ------------------------------------------------------------------------------------------

  // The index is forced to 0 for a hart number past NumHarts, and lk_ok masks the result.
  assign lk_ok = (32'(lk_hart_i) < NumHarts);
  assign lk_h  = lk_ok ? HartW'(lk_hart_i) : '0;

  // ------------------------------------------------------------------------------------------
  // Parked results: an interrupt taken between an uncached access and its replay runs its
  // handler first, whose own device or peripheral accesses use the slot; the held result of the
  // interrupted access waits here for the replay after the handler returns, so that access is
  // performed exactly once. One level: a second parked result replaces the first.
  // ------------------------------------------------------------------------------------------
  logic      [NumHarts-1:0]       park_valid_q;
  logic      [NumHarts-1:0]       park_we_q;
  logic      [NumHarts-1:0][31:0] park_addr_q;
  lsu_size_e [NumHarts-1:0]       park_size_q;
  logic      [NumHarts-1:0][63:0] park_wdata_q;
  logic      [NumHarts-1:0][63:0] park_rdata_q;
  logic      [NumHarts-1:0]       park_err_q;
  logic      [NumHarts-1:0]       park_poison_q;
  logic      [NumHarts-1:0]       park_load;  // the held result moves to the parked register

  always_comb begin
    for (int unsigned h = 0; h < NumHarts; h++) begin
      park_load[h] = lk_valid_i && lk_uncached_i && lk_ok && (lk_h == HartW'(h)) &&
                     (state_q[h] == UncHeld) && !slot_match && !park_match && !cancel_i[h] &&
                     !(lk_first && slot_eq);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      park_valid_q <= '0;
    end else begin
      for (int unsigned h = 0; h < NumHarts; h++) begin
        if (cancel_i[h]) begin
          park_valid_q[h] <= 1'b0;
        end else if (park_load[h]) begin
          park_valid_q[h] <= 1'b1;
        end else if (consume_i && park_match && (lk_h == HartW'(h))) begin
          park_valid_q[h] <= 1'b0;
        end else if (lk_first && park_eq && (lk_h == HartW'(h))) begin
          // A first issue of an access equal to the parked one: the parked result belongs to an
          // access that was abandoned (its instruction is executed anew), so it is dropped and
          // never given to this access or to its re-issue.
          park_valid_q[h] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned h = 0; h < NumHarts; h++) begin
      if (park_load[h]) begin
        park_we_q[h]     <= we_q[h];
        park_addr_q[h]   <= addr_q[h];
        park_size_q[h]   <= size_q[h];
        park_wdata_q[h]  <= wdata_q[h];
        park_rdata_q[h]  <= rdata_q[h];
        park_err_q[h]    <= err_q[h];
        park_poison_q[h] <= poison_q[h];
      end
    end
  end

  // A result belongs to one access: it is given only to a re-issue (the pipeline's statement
  // that the request repeats the instruction last answered replay) of an equal access (same
  // operation, address, size, and for a store the same data). A first issue never takes one: a
  // first issue of an equal access drops it instead, so the result of an abandoned access is
  // never returned to a later one.
  assign slot_eq = lk_ok && (state_q[lk_h] == UncHeld) && (we_q[lk_h] == lk_we_i) &&
                   (addr_q[lk_h] == lk_addr_i) && (size_q[lk_h] == lk_size_i) &&
                   (!lk_we_i || (wdata_q[lk_h] == lk_wdata_i));
  assign park_eq = lk_ok && park_valid_q[lk_h] && (park_we_q[lk_h] == lk_we_i) &&
                   (park_addr_q[lk_h] == lk_addr_i) && (park_size_q[lk_h] == lk_size_i) &&
                   (!lk_we_i || (park_wdata_q[lk_h] == lk_wdata_i));
  assign lk_first = lk_valid_i && lk_uncached_i && lk_ok && !lk_reissue_i && !cancel_i[lk_h];
  assign slot_match = slot_eq && lk_reissue_i;
  assign park_match = park_eq && !slot_match && lk_reissue_i;

  logic [63:0] lk_block;

  assign lk_held_match_o = slot_match || park_match;
  assign lk_busy_o = lk_ok && (state_q[lk_h] != UncIdle) && (state_q[lk_h] != UncHeld);
  assign lk_block = slot_match ? rdata_q[lk_h] : park_rdata_q[lk_h];
  assign lk_rdata_o = lk_addr_i[2] ? lk_block[63:32] : lk_block[31:0];
  assign lk_rdata_hi_o = lk_block[63:32];
  assign lk_err_o = slot_match ? err_q[lk_h] : park_err_q[lk_h];
  assign lk_poison_o = slot_match ? poison_q[lk_h] : park_poison_q[lk_h];

  // ------------------------------------------------------------------------------------------
  // Status
  // ------------------------------------------------------------------------------------------

  always_comb begin
    for (int unsigned h = 0; h < NumHarts; h++) begin
      ready_o[h]  = (state_q[h] == UncIdle) || (state_q[h] == UncHeld);
      busy_o[h]   = !ready_o[h];
      orphan_o[h] = (state_q[h] == UncDrop);
      held_o[h]   = (state_q[h] == UncHeld);
    end
  end

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
  `IDSCP_ASSERT(ConsumeHartInRange, consume_i |-> (lk_ok && lk_valid_i && lk_held_match_o))
  logic start_slot_free;
  logic r_slot_waiting;
  logic b_slot_waiting;

  assign start_slot_free = (32'(start_hart_i) < NumHarts) &&
      ((state_q[HartW'(start_hart_i)] == UncIdle) || (state_q[HartW'(start_hart_i)] == UncHeld));
  assign r_slot_waiting = (32'(r_i.id.index) < NumHarts) &&
      ((state_q[r_hart] == UncWait) || (state_q[r_hart] == UncDrop));
  assign b_slot_waiting = (32'(b_i.id.index) < NumHarts) &&
      ((state_q[b_hart] == UncWait) || (state_q[b_hart] == UncDrop));

  logic reg_stall;

  assign reg_stall = reg_req_valid_o && !reg_req_ready_i;

  `IDSCP_ASSERT(StartOnFreeSlot, start_i |-> start_slot_free)
  `IDSCP_ASSERT(RForWaitingSlot, r_valid_i |-> r_slot_waiting)
  `IDSCP_ASSERT(BForWaitingSlot, b_valid_i |-> b_slot_waiting)
  `IDSCP_ASSERT(RegRspOnlyWaiting, reg_rsp_valid_i |-> reg_wait_q)
  `IDSCP_ASSERT(RegReqStable, reg_stall |=> (reg_req_valid_o && $stable(reg_req_o)))
  `IDSCP_ASSERT(ArGrantOneHot, $onehot0(gnt_ar))
  `IDSCP_ASSERT(WrGrantOneHot, $onehot0(gnt_wr))
  `IDSCP_ASSERT(RegGrantOneHot, $onehot0(gnt_reg))
  `IDSCP_ASSERT_KNOWN(RegReqValidKnown, reg_req_valid_o)
  `IDSCP_ASSERT_KNOWN_IF(RegReqKnown, reg_req_o, reg_req_valid_o)
  `IDSCP_ASSERT_KNOWN(ArValidKnown, ar_valid_o)
  `IDSCP_ASSERT_KNOWN(WrValidKnown, wr_valid_o)
  `IDSCP_ASSERT_KNOWN(ReadyKnown, ready_o)

endmodule
