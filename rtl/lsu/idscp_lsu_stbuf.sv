// Load-store unit merging store buffer.
//
// StoreBufEntries entries of one 8-byte block (hart, address bits 31:3, data, byte strobes, even
// parity over all of them) in allocation order, between three pointers: head (oldest), issue
// (next to send) and tail (next free). A write (st_valid_i, end of the request's cycle 1 or of an
// AMO's cycle 2) merges into the youngest entry of its block when that one is of the same hart,
// not issued nor being issued, and neither it nor the write is an SC or AMO; else it allocates
// at the tail; the caller checks can_accept_o (or free_o) in the same cycle. Entries are issued in
// order as single-beat AXI4 writes with the hart's ID (IdClassStoreBuf, index = hart): writes of
// one hart complete in order; an entry is not issued while an older issued entry of another hart
// to the same block waits for its B, so two harts' writes of one block reach memory in order. A B
// acknowledges the oldest issued entry of its hart; the head retires once acknowledged (retire_o).
// An entry is pending (valid_o, lookups, hart_pending_o) until its B. The entry's parity is
// checked at issue: a failing entry is not written (its address or data cannot be trusted), is
// acknowledged at once and raises an uncorrectable ErrSrcStoreBuf event. An armed injection
// inverts bits of the next word written (allocation or merge). A SLVERR/DECERR B raises an error
// event one cycle later. Lookups (lk_*, pf_*) compare a line address with every entry.
module idscp_lsu_stbuf
  import idscp_pkg::*;
  import idscp_axi_pkg::*;
  import idscp_lsu_pkg::*;
#(
    parameter idscp_cfg_pkg::idscp_cfg_t Cfg      = idscp_cfg_pkg::ServerMain,
    // Derived, do not override
    parameter int unsigned               Entries  = Cfg.StoreBufEntries,
    parameter int unsigned               NumHarts = Cfg.NumHarts
) (
    input logic clk_i,
    input logic rst_ni,
    // Write
    input logic st_valid_i,
    input logic [HartIdW-1:0] st_hart_i,
    input logic [31:0] st_addr_i,
    input logic [7:0] st_strb_i,  // byte enables within the 8-byte block
    input logic [63:0] st_data_i,  // lane-aligned data
    input logic st_nomerge_i,  // an SC or AMO result: a new entry that takes no later merge
    output logic can_accept_o,  // a store of st_hart_i/st_addr_i fits
    output logic free_o,  // an entry is free
    // Lookups
    input logic [LineAddrW-1:0] lk_line_i,
    output logic [Entries-1:0] lk_line_entries_o,  // entries that lie in the line
    output logic [Entries-1:0] valid_o,  // entries holding a store (until their B)
    input logic [LineAddrW-1:0] pf_line_i,
    output logic pf_line_hit_o,
    output logic [NumHarts-1:0] hart_pending_o,  // the hart has an entry
    output logic retire_o,  // an entry retired in this cycle
    // AXI4 write (address and data together)
    output logic wr_valid_o,
    output axi_mgr_ax_t wr_aw_o,
    output axi_mgr_w_t wr_w_o,
    input logic wr_ready_i,
    input logic b_valid_i,  // B of class StoreBuf
    input logic [HartIdW-1:0] b_hart_i,  // its ID index
    input axi_resp_e b_resp_i,
    // Error injection (InjStoreBuf)
    input idscp_err_inj_t inj_i,
    output logic inj_done_o,
    // Error events: write-through bus error, entry parity
    output idscp_err_event_t err_o,
    output idscp_err_event_t perr_o
);

  `include "idscp_assert.svh"

  localparam int unsigned PtrW = (Entries > 1) ? $clog2(Entries) : 1;
  localparam int unsigned CountW = $clog2(Entries + 1);
  localparam logic [PtrW-1:0] LastPtr = PtrW'(Entries - 1);

  `IDSCP_PARAM_CHECK(gen_entries_check, (Entries >= 2) && (Entries <= 8),
                     "idscp_lsu_stbuf: StoreBufEntries must be 2 to 8")

  logic [   Entries-1:0]                 valid_q;
  logic [   Entries-1:0]                 issued_q;
  logic [   Entries-1:0]                 acked_q;  // B received (or dropped on parity error)
  logic [   Entries-1:0]                 par_q;  // even parity of the entry
  logic [   Entries-1:0]                 closed_q;  // written by an SC or AMO: no merge
  logic [   Entries-1:0][   HartIdW-1:0] hart_q;
  logic [   Entries-1:0][BlockAddrW-1:0] block_q;
  logic [   Entries-1:0][          63:0] data_q;
  logic [   Entries-1:0][           7:0] strb_q;
  logic [      PtrW-1:0]                 head_q;
  logic [      PtrW-1:0]                 iss_q;
  logic [      PtrW-1:0]                 tail_q;
  logic [    CountW-1:0]                 count_q;

  logic [BlockAddrW-1:0]                 st_block;
  logic                                  full;
  logic                                  issue_fire;
  logic [   Entries-1:0]                 merge_hit;
  logic                                  do_merge;
  logic                                  do_alloc;
  logic                                  do_retire;
  logic [   Entries-1:0]                 pend;  // valid and not yet acknowledged
  logic [   Entries-1:0]                 b_sel;  // entry acknowledged by this cycle's B
  logic                                  iss_perr;  // the entry at the issue pointer fails
  logic                                  iss_block;  // an older write of its block is open
  logic                                  iss_drop;  // failing entry: acknowledged unsent

  function automatic logic [PtrW-1:0] ptr_inc(logic [PtrW-1:0] ptr);
    return (ptr == LastPtr) ? '0 : ptr + 1'b1;
  endfunction

  assign st_block = st_addr_i[31:3];

  // The block holds the byte lanes; the offset within it is carried by the strobes.
  logic unused_offs;
  assign unused_offs = ^st_addr_i[2:0];
  assign full        = (count_q == CountW'(Entries));
  assign pend        = valid_q & ~acked_q;
  assign wr_valid_o  = valid_q[iss_q] && !issued_q[iss_q] && !iss_perr && !iss_block;
  assign issue_fire  = wr_valid_o && wr_ready_i;
  assign iss_drop    = valid_q[iss_q] && !issued_q[iss_q] && iss_perr;
  assign do_retire   = valid_q[head_q] && acked_q[head_q];

  // Position of an entry after the head (allocation order), to find the oldest of a hart.
  function automatic logic [PtrW-1:0] age_of(logic [PtrW-1:0] ptr, logic [PtrW-1:0] head);
    return (ptr >= head) ? (ptr - head) : PtrW'(32'(ptr) + Entries - 32'(head));
  endfunction

  // The B of a hart acknowledges its oldest issued, unacknowledged entry.
  logic [Entries-1:0] b_cand;

  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) begin
      b_cand[e] = b_valid_i && pend[e] && issued_q[e] && (hart_q[e] == b_hart_i);
    end
  end

  always_comb begin
    logic [PtrW-1:0] best_age;
    b_sel    = '0;
    best_age = '1;
    for (int unsigned e = 0; e < Entries; e++) begin
      if (b_cand[e] && ((b_sel == '0) || (age_of(PtrW'(e), head_q) < best_age))) begin
        b_sel    = '0;
        b_sel[e] = 1'b1;
        best_age = age_of(PtrW'(e), head_q);
      end
    end
  end

  // An older write of the same block by another hart still open: the AXI4 IDs differ, so the
  // bus could reorder the two; the younger waits for the older's B.
  always_comb begin
    iss_block = 1'b0;
    for (int unsigned e = 0; e < Entries; e++) begin
      if (pend[e] && issued_q[e] && (block_q[e] == block_q[iss_q]) &&
          (hart_q[e] != hart_q[iss_q])) begin
        iss_block = 1'b1;
      end
    end
  end

  // Merge candidate: the youngest entry of the store's block (last_q), when it is of the same
  // hart, not issued nor leaving in this cycle, and not an SC or AMO result; an SC or AMO is
  // never merged, in either direction. Any younger entry of the block (of another hart, or of
  // this hart behind an issued or closed entry) makes the store allocate, so the writes of one
  // block reach memory in the order of the stores. The merge may move the store ahead of the
  // hart's younger entries of other blocks; a FENCE and every uncached access wait for the
  // hart's entries to drain, so such an order is only seen by another agent without a fence.
  logic [Entries-1:0] same_block;  // valid entry of the store's block
  logic [Entries-1:0] last_q;  // the youngest entry of its block

  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) begin
      same_block[e] = valid_q[e] && (block_q[e] == st_block);
      merge_hit[e]  = same_block[e] && last_q[e] && !issued_q[e] && !closed_q[e] &&
                      !st_nomerge_i && (hart_q[e] == st_hart_i) &&
                      !(issue_fire && (iss_q == PtrW'(e)));
    end
  end

  // An allocation becomes the youngest entry of its block; the older ones of the block lose the
  // bit. Retirement takes the oldest entry, which leaves the bit of the others unchanged.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_q <= '0;
    end else if (do_alloc) begin
      for (int unsigned e = 0; e < Entries; e++) begin
        if (tail_q == PtrW'(e)) begin
          last_q[e] <= 1'b1;
        end else if (same_block[e]) begin
          last_q[e] <= 1'b0;
        end
      end
    end
  end

  assign can_accept_o = (|merge_hit) || !full;
  assign free_o       = !full;
  assign do_merge     = st_valid_i && (|merge_hit);
  assign do_alloc     = st_valid_i && !(|merge_hit);

  // ------------------------------------------------------------------------------------------
  // Lookups
  // ------------------------------------------------------------------------------------------
  always_comb begin
    lk_line_entries_o = '0;
    pf_line_hit_o     = 1'b0;
    hart_pending_o    = '0;
    for (int unsigned e = 0; e < Entries; e++) begin
      if (pend[e] && (block_q[e][BlockAddrW-1:2] == lk_line_i)) begin
        lk_line_entries_o[e] = 1'b1;
      end
      if (pend[e] && (block_q[e][BlockAddrW-1:2] == pf_line_i)) begin
        pf_line_hit_o = 1'b1;
      end
      for (int unsigned h = 0; h < NumHarts; h++) begin
        if (pend[e] && (hart_q[e] == HartIdW'(h))) begin
          hart_pending_o[h] = 1'b1;
        end
      end
    end
  end

  assign retire_o = do_retire;
  assign valid_o  = pend;

  // ------------------------------------------------------------------------------------------
  // Entry state and pointers
  // ------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q  <= '0;
      issued_q <= '0;
      acked_q  <= '0;
      closed_q <= '0;
      head_q   <= '0;
      iss_q    <= '0;
      tail_q   <= '0;
      count_q  <= '0;
    end else begin
      if (do_alloc) begin
        valid_q[tail_q]  <= 1'b1;
        issued_q[tail_q] <= 1'b0;
        acked_q[tail_q]  <= 1'b0;
        closed_q[tail_q] <= st_nomerge_i;
        tail_q           <= ptr_inc(tail_q);
      end
      if (issue_fire || iss_drop) begin
        issued_q[iss_q] <= 1'b1;
        iss_q           <= ptr_inc(iss_q);
      end
      if (iss_drop) begin
        acked_q[iss_q] <= 1'b1;
      end
      for (int unsigned e = 0; e < Entries; e++) begin
        if (b_sel[e]) begin
          acked_q[e] <= 1'b1;
        end
      end
      if (do_retire) begin
        valid_q[head_q] <= 1'b0;
        head_q          <= ptr_inc(head_q);
      end
      if (do_alloc && !do_retire) begin
        count_q <= count_q + 1'b1;
      end else if (!do_alloc && do_retire) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  // Entry payload: datapath, written on allocation and merge. The stored word is
  // {parity, hart, block, strobes, data}; a merge updates the parity from the bytes it replaces,
  // so an upset of a kept byte stays visible. An armed injection inverts bit_a (and bit_b) of the
  // word written.
  localparam int unsigned WordW = 64 + 8 + BlockAddrW + HartIdW + 1;

  logic [WordW-1:0] inj_flip;
  logic             inj_fire;
  logic             inj_used_q;
  logic             inj_done_q;

  always_comb begin
    inj_flip = '0;
    for (int unsigned i = 0; i < WordW; i++) begin
      if (inj_fire && ((32'(inj_i.bit_a) == i) || (inj_i.double_err && (32'(inj_i.bit_b) == i))))
      begin
        inj_flip[i] = 1'b1;
      end
    end
  end

  assign inj_fire = inj_i.arm && !inj_used_q && st_valid_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inj_used_q <= 1'b0;
      inj_done_q <= 1'b0;
    end else begin
      inj_done_q <= inj_fire;
      if (!inj_i.arm) begin
        inj_used_q <= 1'b0;
      end else if (inj_fire) begin
        inj_used_q <= 1'b1;
      end
    end
  end

  assign inj_done_o = inj_done_q;

  for (genvar e = 0; e < Entries; e++) begin : gen_entry
    logic             alloc_here;
    logic             merge_here;
    logic [     63:0] lane_mask;
    logic [     63:0] merged_data;
    logic [      7:0] merged_strb;
    logic             merged_par;
    logic [WordW-1:0] alloc_word;
    logic [WordW-1:0] merge_word;

    assign alloc_here = do_alloc && (tail_q == PtrW'(e));
    assign merge_here = do_merge && merge_hit[e];

    always_comb begin
      for (int unsigned b = 0; b < 8; b++) begin
        lane_mask[8*b+:8] = {8{st_strb_i[b]}};
      end
    end

    assign merged_data = (data_q[e] & ~lane_mask) | (st_data_i & lane_mask);
    assign merged_strb = strb_q[e] | st_strb_i;
    assign merged_par  = par_q[e] ^ (^(data_q[e] & lane_mask)) ^ (^(st_data_i & lane_mask)) ^
                         (^strb_q[e]) ^ (^merged_strb);
    assign alloc_word  = {^{st_hart_i, st_block, st_strb_i, st_data_i}, st_hart_i, st_block,
                          st_strb_i, st_data_i} ^ inj_flip;
    assign merge_word = {merged_par, hart_q[e], block_q[e], merged_strb, merged_data} ^ inj_flip;

    always_ff @(posedge clk_i) begin
      if (alloc_here) begin
        {par_q[e], hart_q[e], block_q[e], strb_q[e], data_q[e]} <= alloc_word;
      end else if (merge_here) begin
        {par_q[e], hart_q[e], block_q[e], strb_q[e], data_q[e]} <= merge_word;
      end
    end
  end

  assign iss_perr = ^{par_q[iss_q], hart_q[iss_q], block_q[iss_q], strb_q[iss_q], data_q[iss_q]};

  // ------------------------------------------------------------------------------------------
  // AXI4 write of the entry at the issue pointer
  // ------------------------------------------------------------------------------------------
  always_comb begin
    wr_aw_o           = '0;
    wr_aw_o.id.class_ = IdClassStoreBuf;
    wr_aw_o.id.index  = 3'(hart_q[iss_q]);
    wr_aw_o.addr      = MgrAddrW'({block_q[iss_q], BlockOffW'(0)});
    wr_aw_o.len       = 8'd0;
    wr_aw_o.size      = AxSize8Bytes;
    wr_aw_o.burst     = BurstIncr;
    wr_aw_o.cache     = CacheWbRwAlloc;
    wr_w_o.data       = data_q[iss_q];
    wr_w_o.strb       = strb_q[iss_q];
    wr_w_o.last       = 1'b1;
  end

  // ------------------------------------------------------------------------------------------
  // Write error event
  // ------------------------------------------------------------------------------------------
  idscp_err_event_t err_d;

  always_comb begin
    err_d                = ErrEventNone;
    err_d.valid          = b_valid_i && ((b_resp_i == RespSlvErr) || (b_resp_i == RespDecErr));
    err_d.src            = ErrSrcBusWrite;
    err_d.sev            = SevUncorrectable;
    err_d.syndrome       = {6'b0, b_resp_i};
    err_d.requester.kind = SrcHart;
    err_d.requester.hart = b_hart_i;
    for (int unsigned e = 0; e < Entries; e++) begin
      if (b_sel[e]) begin
        err_d.addr = PhysAddrW'({block_q[e], BlockOffW'(0)});
      end
    end
  end

  // Parity error of the entry at the issue pointer: the store is lost, reported uncorrectable.
  idscp_err_event_t perr_d;

  always_comb begin
    perr_d                = ErrEventNone;
    perr_d.valid          = iss_drop;
    perr_d.src            = ErrSrcStoreBuf;
    perr_d.sev            = SevUncorrectable;
    perr_d.addr           = PhysAddrW'({block_q[iss_q], BlockOffW'(0)});
    perr_d.syndrome       = 8'(iss_q);
    perr_d.requester.kind = SrcHart;
    perr_d.requester.hart = hart_q[iss_q];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_o  <= ErrEventNone;
      perr_o <= ErrEventNone;
    end else begin
      err_o  <= err_d;
      perr_o <= perr_d;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
  `IDSCP_ASSERT(WriteFits, st_valid_i |-> can_accept_o)
  `IDSCP_ASSERT(CountInRange, count_q <= CountW'(Entries))
  `IDSCP_ASSERT(BNeedsIssued, b_valid_i |-> (b_sel != '0))
  `IDSCP_ASSERT(BSelOneHot, $onehot0(b_sel))
  `IDSCP_ASSERT(AckedWasIssued, (acked_q & valid_q & ~issued_q) == '0)
  `IDSCP_ASSERT(MergeOneHot, $onehot0(merge_hit))
  `IDSCP_ASSERT(OneYoungestPerBlock, st_valid_i |-> $onehot0(same_block & last_q))
  `IDSCP_ASSERT(CountMatchesValid, count_q == CountW'($countones(valid_q)))
  `IDSCP_ASSERT(HeadPtrInRange, 32'(head_q) < Entries)
  `IDSCP_ASSERT(TailPtrInRange, 32'(tail_q) < Entries)
  `IDSCP_ASSERT(IssPtrInRange, 32'(iss_q) < Entries)
  `IDSCP_ASSERT_KNOWN(WrValidKnown, wr_valid_o)
  `IDSCP_ASSERT_KNOWN_IF(WrPayloadKnown, {wr_aw_o, wr_w_o}, wr_valid_o)
  `IDSCP_ASSERT_KNOWN(HartPendingKnown, hart_pending_o)
  `IDSCP_ASSERT_KNOWN(ErrKnown, err_o.valid)
  `IDSCP_ASSERT_KNOWN(PerrKnown, perr_o.valid)
  `IDSCP_ASSERT_KNOWN(InjDoneKnown, inj_done_o)

endmodule
