// Synchronous FIFO with valid/ready on both sides.
//
// Depth entries of Width bits in flops (datapath, not reset), read and write pointers and an
// occupancy count (control, reset). A push is accepted when push_valid_i && push_ready_o,
// push_ready_o = not full; a pop when pop_valid_o && pop_ready_i. FallThrough = 0: a pushed
// entry is visible at the pop side one cycle after the push. FallThrough = 1: a push into an
// empty FIFO is visible at the pop side in the same cycle (combinational push-to-pop path), and
// is not stored if it is popped in that cycle. flush_i empties the FIFO in one cycle; a push in
// the same cycle is dropped. count_o is the number of stored entries.
module idscp_fifo_sync #(
    parameter int unsigned Width       = 8,
    parameter int unsigned Depth       = 4,
    parameter bit          FallThrough = 1'b0,
    // Derived, do not override
    parameter int unsigned CountW      = $clog2(Depth + 1)
) (
    input  logic              clk_i,
    // verilator lint_off SYNCASYNCNET
    input  logic              rst_ni,        // also sampled by the assertions' disable iff
    // verilator lint_on SYNCASYNCNET
    input  logic              flush_i,       // empty the FIFO, drop a push in this cycle
    // Push side
    input  logic              push_valid_i,
    output logic              push_ready_o,  // not full
    input  logic [ Width-1:0] push_data_i,
    // Pop side
    output logic              pop_valid_o,
    input  logic              pop_ready_i,
    output logic [ Width-1:0] pop_data_o,
    // Status
    output logic [CountW-1:0] count_o        // entries stored
);

  `include "idscp_assert.svh"

  localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1;
  localparam logic [PtrW-1:0] LastPtr = PtrW'(Depth - 1);
  localparam logic [CountW-1:0] FullCount = CountW'(Depth);

  `IDSCP_PARAM_CHECK(gen_width_check, Width >= 1, "idscp_fifo_sync: Width must be at least 1")
  `IDSCP_PARAM_CHECK(gen_depth_check, Depth >= 1, "idscp_fifo_sync: Depth must be at least 1")
  `IDSCP_PARAM_CHECK(gen_countw_check, CountW == $clog2(Depth + 1),
                     "idscp_fifo_sync: CountW is derived and must not be overridden")

  logic [ Width-1:0] mem_q     [Depth];
  logic [  PtrW-1:0] wr_ptr_q;
  logic [  PtrW-1:0] wr_ptr_d;
  logic [  PtrW-1:0] rd_ptr_q;
  logic [  PtrW-1:0] rd_ptr_d;
  logic [CountW-1:0] count_q;
  logic [CountW-1:0] count_d;
  logic              wr_ptr_ok;
  logic              rd_ptr_ok;
  logic              empty;
  logic              push_fire;
  logic              pop_fire;
  logic              bypass;
  logic              store;
  logic              unstore;

  // The pointers stay below Depth by construction; the checks guard the array index for a
  // depth that is not a power of two.
  assign wr_ptr_ok    = (32'(wr_ptr_q) < Depth);
  assign rd_ptr_ok    = (32'(rd_ptr_q) < Depth);
  assign empty        = (count_q == '0);
  assign push_ready_o = (count_q != FullCount);
  assign push_fire    = push_valid_i && push_ready_o;
  assign pop_fire     = pop_valid_o && pop_ready_i;

  // Fall-through: an empty FIFO presents the pushed word directly.
  assign bypass       = FallThrough && empty;
  assign pop_valid_o  = !empty || (FallThrough && push_valid_i);
  assign pop_data_o   = bypass ? push_data_i : mem_q[rd_ptr_q];

  // A bypassed word popped in its push cycle is neither stored nor removed from storage.
  assign store        = push_fire && !(bypass && pop_fire);
  assign unstore      = pop_fire && !bypass;

  always_comb begin
    wr_ptr_d = wr_ptr_q;
    rd_ptr_d = rd_ptr_q;
    count_d  = count_q;
    if (flush_i) begin
      wr_ptr_d = '0;
      rd_ptr_d = '0;
      count_d  = '0;
    end else begin
      if (store) begin
        wr_ptr_d = (wr_ptr_q == LastPtr) ? '0 : wr_ptr_q + 1'b1;
      end
      if (unstore) begin
        rd_ptr_d = (rd_ptr_q == LastPtr) ? '0 : rd_ptr_q + 1'b1;
      end
      if (store && !unstore) begin
        count_d = count_q + 1'b1;
      end else if (!store && unstore) begin
        count_d = count_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      wr_ptr_q <= wr_ptr_d;
      rd_ptr_q <= rd_ptr_d;
      count_q  <= count_d;
    end
  end

  // Storage: datapath flops, written only by an accepted push.
  always_ff @(posedge clk_i) begin
    if (store && !flush_i && wr_ptr_ok) begin
      mem_q[wr_ptr_q] <= push_data_i;
    end
  end

  assign count_o = count_q;

  `IDSCP_ASSERT(CountInRange, 32'(count_q) <= Depth)
  `IDSCP_ASSERT(WrPtrInRange, wr_ptr_ok)
  `IDSCP_ASSERT(RdPtrInRange, rd_ptr_ok)
  `IDSCP_ASSERT(PushDataHeld,
                (push_valid_i && !push_ready_o && !flush_i) |=> (!push_valid_i || $stable
                (push_data_i)) || flush_i)
  `IDSCP_ASSERT(PopNotEmptyOrBypass, pop_fire |-> (!empty || FallThrough))
  `IDSCP_ASSERT_KNOWN(PushValidKnown, push_valid_i)
  `IDSCP_ASSERT_KNOWN(PopReadyKnown, pop_ready_i)
  `IDSCP_ASSERT_KNOWN(FlushKnown, flush_i)
  `IDSCP_ASSERT_KNOWN(PushReadyKnown, push_ready_o)
  `IDSCP_ASSERT_KNOWN(PopValidKnown, pop_valid_o)
  `IDSCP_ASSERT_KNOWN(CountKnown, count_o)

endmodule
