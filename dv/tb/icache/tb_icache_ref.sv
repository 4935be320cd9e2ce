// Reference of the instruction cache's answers, written from the architecture specification
// (memory map, instruction cache port) and the instruction cache's unit page: the region of a
// fetch address, the memory-window contents (random 8-byte words, also written into the AXI4
// memory agent's memory), the ITCM contents the TCM responder returns, and the lines on which
// the AXI4 memory agent answers a refill with an error.
class tb_icache_ref;

  typedef enum int {
    RegItcm,
    RegMem,
    RegBad    // DTCM, peripherals, device window, unmapped, ITCM past its size: access fault
  } region_e;

  int unsigned itcm_bytes;
  int unsigned dtcm_bytes;
  bit [63:0] mem_word[bit [31:0]];  // memory window, by 8-byte aligned address
  bit [63:0] itcm_word[bit [31:0]];  // ITCM, by 8-byte aligned address
  bit [1:0] err_line[bit [31:0]];  // line address -> AXI4 error answered
  idscp_dv_pkg::idscp_dv_sparse_mem axi_mem;

  function new(int unsigned itcm_bytes, int unsigned dtcm_bytes,
               idscp_dv_pkg::idscp_dv_sparse_mem axi_mem);
    this.itcm_bytes = itcm_bytes;
    this.dtcm_bytes = dtcm_bytes;
    this.axi_mem    = axi_mem;
  endfunction

  // The memory map of the hart address space (architecture specification, "Memory map").
  function region_e region(bit [31:0] addr);
    if (addr[31:20] == 12'h000) return (addr[19:0] < itcm_bytes) ? RegItcm : RegBad;
    if (addr[31] == 1'b1) return RegMem;
    return RegBad;
  endfunction

  // Fills one 32-byte memory-window line with random words, here and in the AXI4 memory.
  function void preload_line(bit [31:0] line);
    line[4:0] = '0;
    for (int unsigned w = 0; w < 4; w++) begin
      bit [63:0] d = {$urandom, $urandom};
      mem_word[line+32'(8*w)] = d;
      axi_mem.write(64'(line + 32'(8 * w)), d, 8'hFF, 8);
    end
  endfunction

  function bit [63:0] read_mem(bit [31:0] addr);
    addr[2:0] = '0;
    if (!mem_word.exists(addr)) begin
      bit [63:0] d = axi_mem.read(64'(addr), 8);
      mem_word[addr] = d;
    end
    return mem_word[addr];
  endfunction

  function bit [63:0] read_itcm(bit [31:0] addr);
    addr[2:0] = '0;
    if (!itcm_word.exists(addr)) itcm_word[addr] = {$urandom, $urandom};
    return itcm_word[addr];
  endfunction

  function bit is_err_line(bit [31:0] addr);
    addr[4:0] = '0;
    return err_line.exists(addr);
  endfunction

endclass
