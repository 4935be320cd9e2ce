// Sparse byte-addressed memory, used as the AXI4 memory agent's storage and as the reference
// memory of the scoreboards. A byte never written reads as a fixed function of its address and
// of the memory's pattern seed, so that reads of untouched memory are predictable; known()
// tells whether a byte was written.
class idscp_dv_sparse_mem;

  bit [ 7:0] bytes[longint unsigned];
  bit [31:0] pattern_seed;

  function new(bit [31:0] pattern_seed = 32'h5EED_1DA0);
    this.pattern_seed = pattern_seed;
  endfunction

  // Contents of a byte that was never written.
  function bit [7:0] background(longint unsigned addr);
    bit [31:0] h;
    h = 32'(addr) ^ 32'(addr >> 32) ^ pattern_seed;
    h = h ^ (h >> 16);
    h = h * 32'h045D_9F3B;
    h = h ^ (h >> 13);
    return h[7:0];
  endfunction

  function bit known(longint unsigned addr);
    return bytes.exists(addr);
  endfunction

  function bit [7:0] read_byte(longint unsigned addr);
    if (bytes.exists(addr)) return bytes[addr];
    return background(addr);
  endfunction

  function void write_byte(longint unsigned addr, bit [7:0] value);
    bytes[addr] = value;
  endfunction

  // Reads num_bytes (at most 8) little-endian bytes starting at addr.
  function bit [63:0] read(longint unsigned addr, int unsigned num_bytes);
    bit [63:0] value = '0;
    for (int unsigned i = 0; i < num_bytes && i < 8; i++) begin
      value[8*i+:8] = read_byte(addr + 64'(i));
    end
    return value;
  endfunction

  // Writes the bytes of data selected by strb, byte i of data at addr + i.
  function void write(longint unsigned addr, bit [63:0] data, bit [7:0] strb,
                      int unsigned num_bytes);
    for (int unsigned i = 0; i < num_bytes && i < 8; i++) begin
      if (strb[i]) bytes[addr+64'(i)] = data[8*i+:8];
    end
  endfunction

  // True when every byte of [addr, addr + num_bytes) was written.
  function bit all_known(longint unsigned addr, int unsigned num_bytes);
    for (int unsigned i = 0; i < num_bytes; i++) begin
      if (!bytes.exists(addr + 64'(i))) return 1'b0;
    end
    return 1'b1;
  endfunction

  function void forget(longint unsigned addr, int unsigned num_bytes);
    for (int unsigned i = 0; i < num_bytes; i++) begin
      if (bytes.exists(addr + 64'(i))) bytes.delete(addr + 64'(i));
    end
  endfunction

  function void clear();
    bytes.delete();
  endfunction

endclass
