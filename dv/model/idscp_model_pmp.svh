// Idaho-SCP reference model: physical memory protection of the control core.
//
// NumRegions entries (pmpcfg0 holds the four configuration bytes, pmpaddr0-3 the addresses),
// with the address-matching modes OFF, TOR, NA4 and NAPOT and the lock bit, as in the RISC-V
// privileged specification, section "Physical Memory Protection" (granularity 4 bytes). The
// lowest-numbered matching entry decides; an access that matches an entry only in part fails.
// Machine-mode accesses that match no entry succeed, user-mode ones fail. A locked entry
// applies to machine mode too and ignores writes to its configuration and address (and, for
// TOR, to the address of the entry below). Configuration bits 6:5 read as zero; a byte
// written with W = 1 and R = 0 (reserved) keeps its old value.
class idscp_model_pmp;

  localparam int unsigned NumRegions = 4;

  localparam logic [1:0] ModeOff = 2'd0;
  localparam logic [1:0] ModeTor = 2'd1;
  localparam logic [1:0] ModeNa4 = 2'd2;
  localparam logic [1:0] ModeNapot = 2'd3;

  localparam logic [11:0] CsrPmpcfg0 = 12'h3A0;
  localparam logic [11:0] CsrPmpaddr0 = 12'h3B0;

  logic [ 7:0] cfg [NumRegions];
  logic [31:0] addr[NumRegions];

  function new();
    reset();
  endfunction

  function void reset();
    for (int i = 0; i < NumRegions; i++) begin
      cfg[i]  = 8'h00;
      addr[i] = 32'h0;
    end
  endfunction

  function bit is_pmp_csr(logic [11:0] csr);
    return (csr == CsrPmpcfg0) || ((csr >= CsrPmpaddr0) && (csr < CsrPmpaddr0 + 12'(NumRegions)));
  endfunction

  function logic [31:0] read_csr(logic [11:0] csr);
    if (csr == CsrPmpcfg0) return {cfg[3], cfg[2], cfg[1], cfg[0]};
    return addr[2'(csr-CsrPmpaddr0)];
  endfunction

  function bit locked(int i);
    return cfg[i][7];
  endfunction

  function void write_csr(logic [11:0] csr, logic [31:0] value);
    if (csr == CsrPmpcfg0) begin
      for (int i = 0; i < NumRegions; i++) begin
        // A locked byte, and a byte with W = 1 and R = 0 (reserved), is not written.
        if (!locked(i) && !(value[8*i+1] && !value[8*i])) cfg[i] = value[8*i+:8] & 8'h9F;
      end
    end else begin
      int i;
      i = int'(csr) - int'(CsrPmpaddr0);
      if (locked(i)) return;
      // The address of an entry below a locked TOR entry is locked too.
      if ((i + 1 < NumRegions) && locked(i + 1) && (cfg[i+1][4:3] == ModeTor)) return;
      addr[i] = value;
    end
  endfunction

  // Does entry i contain the byte address a? (34-bit physical space, a zero-extended)
  function bit contains(int i, logic [31:0] a);
    logic [33:0] pa;
    logic [33:0] lo;
    logic [33:0] hi;
    logic [31:0] mask;
    pa = {2'b00, a};
    unique case (cfg[i][4:3])
      ModeTor: begin
        lo = (i == 0) ? 34'h0 : {addr[i-1], 2'b00};
        hi = {addr[i], 2'b00};
        return (pa >= lo) && (pa < hi);
      end
      ModeNa4: return pa[33:2] == addr[i];
      ModeNapot: begin
        mask = addr[i] ^ (addr[i] + 32'd1);  // the trailing ones and the zero above them
        return (pa[33:2] & ~mask) == (addr[i] & ~mask);
      end
      default: return 1'b0;
    endcase
  endfunction

  // kind: 0 read, 1 write, 2 execute. Returns 1 when the access is allowed.
  function bit check(logic [31:0] a, int unsigned nbytes, int kind, bit priv_m);
    for (int i = 0; i < NumRegions; i++) begin
      bit first;
      bit last;
      first = contains(i, a);
      last  = contains(i, a + nbytes - 1);
      if (first || last) begin
        if (!(first && last)) return 1'b0;
        if (priv_m && !locked(i)) return 1'b1;
        unique case (kind)
          0: return cfg[i][0];
          1: return cfg[i][1];
          default: return cfg[i][2];
        endcase
      end
    end
    return priv_m;
  endfunction

endclass
