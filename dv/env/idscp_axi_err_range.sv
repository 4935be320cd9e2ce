// An address range in which the AXI4 memory agent answers with an error. A whole-transaction
// range gives every beat (or the B response) the error when any beat falls in it; a per-beat
// range (data-error injection) gives the error only to the read beats inside it, with their
// data inverted, and drops the write beats inside it.
class idscp_axi_err_range;

  bit [63:0] lo;
  bit [63:0] hi;  // inclusive
  bit [ 1:0] resp;  // 2'b10 SLVERR or 2'b11 DECERR
  bit        on_read;
  bit        on_write;
  bit        per_beat;

  function new(bit [63:0] lo, bit [63:0] hi, bit [1:0] resp, bit on_read, bit on_write,
               bit per_beat);
    this.lo       = lo;
    this.hi       = hi;
    this.resp     = resp;
    this.on_read  = on_read;
    this.on_write = on_write;
    this.per_beat = per_beat;
  endfunction

  function bit hit(bit [63:0] addr, bit is_write);
    return (addr >= lo) && (addr <= hi) && (is_write ? on_write : on_read);
  endfunction

endclass
