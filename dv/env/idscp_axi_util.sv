// AXI4 burst arithmetic from the AXI4 specification (beat addresses of FIXED, INCR and WRAP
// bursts, byte lanes of narrow transfers, the legality rules), shared by the agents, monitors
// and scoreboards.
class idscp_axi_util;

  static function longint unsigned beat_bytes(bit [2:0] size);
    return longint'(1) << size;
  endfunction

  // Address of beat 'beat' of a burst (the first beat keeps an unaligned start address).
  static function bit [63:0] beat_addr(bit [63:0] addr, bit [2:0] size, bit [7:0] len,
                                       bit [1:0] burst, int unsigned beat);
    bit [63:0] nbytes;
    bit [63:0] aligned;
    bit [63:0] total;
    bit [63:0] lower;
    bit [63:0] a;
    nbytes  = 64'(beat_bytes(size));
    aligned = addr & ~(nbytes - 1);
    if (beat == 0 || burst == 2'b00) return addr;
    if (burst == 2'b10) begin
      total = nbytes * (64'(len) + 1);
      lower = addr & ~(total - 1);
      a = aligned + 64'(beat) * nbytes;
      if (a >= lower + total) a = a - total;
      return a;
    end
    return aligned + 64'(beat) * nbytes;
  endfunction

  // Byte lanes of the data bus that a beat at beat_address with the given size carries.
  static function bit [7:0] lane_mask(bit [63:0] beat_address, bit [2:0] size,
                                      int unsigned data_bytes);
    bit [ 7:0] mask = '0;
    bit [63:0] nbytes = 64'(beat_bytes(size));
    bit [63:0] container = beat_address & ~(nbytes - 1);
    for (bit [63:0] a = beat_address; a < container + nbytes; a++) begin
      mask[3'(a%64'(data_bytes))] = 1'b1;
    end
    return mask;
  endfunction

  // Address of the bus word (data_bytes aligned) that holds a beat.
  static function bit [63:0] bus_word(bit [63:0] beat_address, int unsigned data_bytes);
    return beat_address & ~(64'(data_bytes) - 1);
  endfunction

  // Lowest byte address and one past the highest that a burst touches.
  static function void txn_range(bit [63:0] addr, bit [2:0] size, bit [7:0] len, bit [1:0] burst,
                                 output bit [63:0] lo, output bit [63:0] hi);
    bit [63:0] nbytes = 64'(beat_bytes(size));
    lo = '1;
    hi = '0;
    for (int unsigned i = 0; i <= int'(len); i++) begin
      bit [63:0] a = beat_addr(addr, size, len, burst, i) & ~(nbytes - 1);
      if (a < lo) lo = a;
      if (a + nbytes > hi) hi = a + nbytes;
    end
  endfunction

  static function bit crosses_4k(bit [63:0] addr, bit [2:0] size, bit [7:0] len);
    bit [63:0] nbytes = 64'(beat_bytes(size));
    bit [63:0] first = addr & ~(nbytes - 1);
    bit [63:0] last = first + nbytes * (64'(len) + 1) - 1;
    return (first >> 12) != (last >> 12);
  endfunction

  // Empty string for a legal request, otherwise the rule it breaks.
  static function string illegal_reason(bit [63:0] addr, bit [2:0] size, bit [7:0] len,
                                        bit [1:0] burst, int unsigned data_bytes);
    if (burst == 2'b11) return "reserved burst type";
    if (beat_bytes(size) > longint'(data_bytes)) return "size wider than the data bus";
    if (burst == 2'b10) begin
      if (!(len == 1 || len == 3 || len == 7 || len == 15)) return "WRAP length not 2/4/8/16";
      if ((addr & (64'(beat_bytes(size)) - 1)) != 0) return "WRAP address not aligned";
    end
    if (burst == 2'b00 && len > 15) return "FIXED length over 16";
    if (burst == 2'b01 && crosses_4k(addr, size, len)) return "INCR burst crosses 4 KB";
    return "";
  endfunction

endclass
