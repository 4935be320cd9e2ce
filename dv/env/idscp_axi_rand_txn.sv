// Constrained-random AXI4 transaction of a legal shape: burst type, length and size are
// randomized with constraints; post_randomize() places the address in the sequence's window,
// aligns a WRAP start, keeps INCR bursts inside 4 KB and fills the write payload with random
// data and random strobes inside each beat's lanes.
class idscp_axi_rand_txn extends idscp_axi_txn;

  bit [63:0] win_lo;
  bit [63:0] win_hi;  // exclusive; the window holds the whole burst
  int unsigned max_len = 15;
  int unsigned max_id = 3;
  int unsigned strb_sparse_pct = 25;  // beats with random strobes instead of all lanes
  int force_write = -1;  // 0 or 1 overrides the random direction
  rand bit [31:0] offset;

  rand bit [1:0] len_class;  // single beat, 2-4, 5-16, up to max_len

  constraint c_burst {
    burst dist {
      2'b00 := 1,
      2'b01 := 4,
      2'b10 := 2
    };
  }
  constraint c_len {
    (burst == 2'b10) -> len inside {8'd1, 8'd3, 8'd7, 8'd15};
    (burst != 2'b10 && len_class == 2'd0) -> len == 8'd0;
    (burst != 2'b10 && len_class == 2'd1) -> len inside {[8'd1 : 8'd3]};
    (burst != 2'b10 && len_class >= 2'd2) -> len inside {[8'd4 : 8'd15]};
  }
  constraint c_size {size inside {[3'd0 : 3'd3]};}

  function new();
    super.new();
  endfunction

  function void post_randomize();
    bit [63:0] nbytes;
    bit [63:0] span;
    bit [63:0] room;
    if (force_write >= 0) is_write = (force_write != 0);
    if (idscp_axi_util::beat_bytes(size) > longint'(data_bytes)) size = 3'($clog2(data_bytes));
    if (32'(id) > max_id) id = 8'(32'(id) % (max_id + 1));
    if (len_class == 2'd3 && burst == 2'b01 && max_len > 15) len = 8'($urandom_range(max_len, 16));
    if (32'(len) > max_len && burst != 2'b10) len = 8'(max_len);
    nbytes = 64'(idscp_axi_util::beat_bytes(size));
    span   = nbytes * (64'(len) + 1);
    room   = win_hi - win_lo;
    if (span > room) begin
      len = 8'((room / nbytes) - 1);
      if (burst == 2'b10) burst = 2'b01;
      span = nbytes * (64'(len) + 1);
    end
    addr = win_lo + (64'(offset) % (room - span + 1));
    if (burst == 2'b10) begin
      addr = addr & ~(span - 1);
      if (addr < win_lo) addr = addr + span;
    end
    if (burst == 2'b01 && idscp_axi_util::crosses_4k(addr, size, len)) begin
      // Move the start back so that the burst ends at the 4 KB boundary.
      bit [63:0] first = addr & ~(nbytes - 1);
      bit [63:0] bound = (first | 64'hFFF) + 1;
      addr = bound - span;
      if (addr < win_lo) begin
        addr = first;
        len  = 8'(((bound - first) / nbytes) - 1);
      end
    end
    super.post_randomize();
    if (is_write) begin
      foreach (strb[i]) begin
        if ($urandom_range(99) < strb_sparse_pct) strb[i] = strb[i] & 8'($urandom);
      end
    end
  endfunction

endclass
