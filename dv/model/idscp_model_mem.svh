// Idaho-SCP reference model: memory and memory map.
//
// The memory image every hart model of one complex shares: a sparse byte store over the 32-bit
// hart address space (bytes never written read as zero), the region decode of the
// architecture specification (TCM sizes from the configuration), the ECC semantics of the
// TCMs and the AXI4 error injection of the testbenches.
//
// ECC: the TCMs protect words with SECDED, the ITCM 64-bit words and the DTCM 32-bit words (a
// "granule"). A granule marked poisoned holds an uncorrectable error: any read of it faults,
// a partial write of it (a read-modify-write in the TCM subsystem) faults and leaves it
// poisoned, and a write of the whole granule replaces it and clears the mark. In the memory
// window a mark stands for an uncorrectable error in the data cache's copy of a 32-bit word:
// the hart model clears it after the fault (the line is invalidated and refilled) and any
// write clears it.
// AXI4 errors: a word marked in axi_err answers SLVERR; a read faults, a write completes in
// the core (the error is an imprecise record).
// Volatile ranges (add_volatile): words that another agent may write while a hart runs, so
// that the value a load returns depends on timing the model does not hold; a load, LR or AMO
// there takes its value from the DUT (the hart model flags the record), a store still writes
// the image.
class idscp_model_mem;

  int unsigned       itcm_bytes;
  int unsigned       dtcm_bytes;

  // Sparse byte image; an address never written reads as zero.
  logic        [7:0] image[bit   [31:0]];
  // Poisoned ECC granules, keyed by the granule's base address.
  bit                poison[bit  [31:0]];
  // Words (address bits 31:2) answering an AXI4 error.
  bit                axi_err[bit [29:0]];

  function new(int unsigned itcm_bytes_i, int unsigned dtcm_bytes_i);
    itcm_bytes = itcm_bytes_i;
    dtcm_bytes = dtcm_bytes_i;
  endfunction

  // Region decode, written from the memory map of the architecture specification ("Memory
  // map") as ranges, independently of the design's package function: ITCM from 0x0000_0000 and
  // DTCM from 0x0010_0000, each mapped for its configured size only; peripherals
  // 0x0200_0000 to 0x0200_FFFF; device window 0x4000_0000 to 0x7FFF_FFFF; memory window from
  // 0x8000_0000; everything else unmapped.
  function idscp_pkg::idscp_region_e region(logic [31:0] addr);
    longint unsigned a;
    a = longint'(addr);
    if (a < longint'(itcm_bytes)) return idscp_pkg::RegionItcm;
    if (a >= 64'h0010_0000 && a < 64'h0010_0000 + longint'(dtcm_bytes)) begin
      return idscp_pkg::RegionDtcm;
    end
    if (a >= 64'h0200_0000 && a <= 64'h0200_FFFF) return idscp_pkg::RegionPeriph;
    if (a >= 64'h4000_0000 && a <= 64'h7FFF_FFFF) return idscp_pkg::RegionDev;
    if (a >= 64'h8000_0000) return idscp_pkg::RegionMem;
    return idscp_pkg::RegionNone;
  endfunction

  // The control core's private window: the lowest quarter of the configured DTCM.
  function bit in_private(logic [31:0] addr);
    longint unsigned a;
    a = longint'(addr);
    return (a >= 64'h0010_0000) && (a < 64'h0010_0000 + longint'(dtcm_bytes) / 4);
  endfunction

  // ECC granule size in bytes at addr (0: the region has no ECC in the model).
  function int unsigned granule_bytes(logic [31:0] addr);
    idscp_pkg::idscp_region_e r;
    r = region(addr);
    if (r == idscp_pkg::RegionItcm) return 8;
    if (r == idscp_pkg::RegionDtcm) return 4;
    if (r == idscp_pkg::RegionMem) return 4;
    return 0;
  endfunction

  function logic [31:0] granule_base(logic [31:0] addr);
    int unsigned g;
    g = granule_bytes(addr);
    if (g == 0) return addr;
    return addr & ~(g - 1);
  endfunction

  function logic [7:0] read_byte(logic [31:0] addr);
    if (image.exists(addr)) return image[addr];
    return 8'h00;
  endfunction

  // Little-endian read of nbytes (1, 2 or 4) from addr.
  function logic [31:0] read(logic [31:0] addr, int unsigned nbytes);
    logic [31:0] value;
    value = '0;
    for (int unsigned i = 0; i < nbytes; i++) value[8*i+:8] = read_byte(addr + i);
    return value;
  endfunction

  function void write(logic [31:0] addr, int unsigned nbytes, logic [31:0] value);
    int unsigned g;
    for (int unsigned i = 0; i < nbytes; i++) image[addr+i] = value[8*i+:8];
    // A write of a whole granule replaces the stored check bits.
    g = granule_bytes(addr);
    if ((g != 0) && ((nbytes >= g) || (region(addr) == idscp_pkg::RegionMem))) begin
      clear_poison(addr);
    end
  endfunction

  // True when any granule that the access touches is poisoned.
  function bit is_poisoned(logic [31:0] addr, int unsigned nbytes);
    if (granule_bytes(addr) == 0) return 1'b0;
    if (poison.exists(granule_base(addr))) return 1'b1;
    if (poison.exists(granule_base(addr + nbytes - 1))) return 1'b1;
    return 1'b0;
  endfunction

  // A write of nbytes that does not cover its whole granule reads the granule first.
  function bit is_partial(logic [31:0] addr, int unsigned nbytes);
    if (region(addr) == idscp_pkg::RegionMem) return 1'b0;
    return (granule_bytes(addr) != 0) && (nbytes < granule_bytes(addr));
  endfunction

  function void set_poison(logic [31:0] addr);
    if (granule_bytes(addr) != 0) poison[granule_base(addr)] = 1'b1;
  endfunction

  function void clear_poison(logic [31:0] addr);
    if (poison.exists(granule_base(addr))) poison.delete(granule_base(addr));
  endfunction

  function void set_axi_err(logic [31:0] addr);
    axi_err[addr[31:2]] = 1'b1;
  endfunction

  function bit is_axi_err(logic [31:0] addr);
    return axi_err.exists(addr[31:2]);
  endfunction

  // Volatile ranges, inclusive bounds.
  logic [31:0] vol_lo[$];
  logic [31:0] vol_hi[$];

  function void add_volatile(logic [31:0] lo, logic [31:0] hi);
    vol_lo.push_back(lo);
    vol_hi.push_back(hi);
  endfunction

  function bit is_volatile(logic [31:0] addr);
    foreach (vol_lo[i]) begin
      if ((addr >= vol_lo[i]) && (addr <= vol_hi[i])) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Loads an objcopy -O verilog file (byte addressed: "@<hex address>" lines and hex bytes).
  // Returns the number of bytes loaded, or -1 when the file cannot be opened.
  function int load_hex(string path);
    int           fd;
    int           count;
    string        line;
    logic  [31:0] addr;
    fd = $fopen(path, "r");
    if (fd == 0) return -1;
    count = 0;
    addr  = '0;
    while ($fgets(
        line, fd
    ) > 0) begin
      int pos;
      pos = 0;
      while (pos < line.len()) begin
        byte ch;
        ch = line[pos];
        if (ch == "@") begin
          int unsigned a;
          void'($sscanf(line.substr(pos + 1, line.len() - 1), "%h", a));
          addr = a;
          pos  = line.len();
        end else if (is_hex(ch) && (pos + 1 < line.len()) && is_hex(line[pos+1])) begin
          image[addr] = (hex_val(ch) << 4) | hex_val(line[pos+1]);
          addr++;
          count++;
          pos += 2;
        end else begin
          pos++;
        end
      end
    end
    $fclose(fd);
    return count;
  endfunction

  static function bit is_hex(byte ch);
    return ((ch >= "0") && (ch <= "9")) || ((ch >= "a") && (ch <= "f")) ||
           ((ch >= "A") && (ch <= "F"));
  endfunction

  static function logic [7:0] hex_val(byte ch);
    if ((ch >= "0") && (ch <= "9")) return ch - 8'h30;
    if ((ch >= "a") && (ch <= "f")) return ch - 8'h57;
    return ch - 8'h37;
  endfunction

endclass
