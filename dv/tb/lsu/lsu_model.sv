// Reference model of the load-store unit as seen from the pipeline, written from the
// load-store unit's page and the architecture's memory map: every request answered without
// replay takes effect, in request order, when it is answered (one request per cycle gives a
// total order). The region decode and the control core's private DTCM window are decoded here
// from the memory map ("Memory map"), not with the design's functions. Memory window and device
// window bytes live in a sparse memory whose untouched bytes read as the AXI4 memory agent's
// background; the DTCM reads zero after the TCM's fill; LR/SC reservations per hart with the
// clearing rules of the specification; the expected fault of an access. 8-byte loads and stores
// (Zilsd, "Requests of 8 bytes") access both words at once: rdata_hi/wdata_hi carry the word at
// addr + 4; on the register bus they fault.
class lsu_model;

  idscp_dv_sparse_mem        mem;
  bit                 [31:0] dtcm[int unsigned];
  int unsigned               itcm_bytes;
  int unsigned               dtcm_bytes;
  bit                        resv_valid         [4];
  bit                 [31:0] resv_addr          [4];
  // Address ranges whose AXI4 reads fail (their loads fault) and whose writes fail (memory
  // contents there become unpredictable).
  bit                 [31:0] rd_err_lo;
  bit                 [31:0] rd_err_hi;
  bit                 [31:0] wr_err_lo;
  bit                 [31:0] wr_err_hi;

  function new(int unsigned itcm_bytes, int unsigned dtcm_bytes, bit [31:0] seed);
    this.itcm_bytes = itcm_bytes;
    this.dtcm_bytes = dtcm_bytes;
    mem = new(seed);
    foreach (resv_valid[i]) resv_valid[i] = 1'b0;
    rd_err_lo = '1;
    rd_err_hi = '0;
    wr_err_lo = '1;
    wr_err_hi = '0;
  endfunction

  // Memory map (architecture, "Memory map"): ITCM from 0x0000_0000 and DTCM from 0x0010_0000
  // for their configured sizes (the rest of each 1 MB reserve unmapped), the peripherals
  // 0x0200_0000 - 0x0200_FFFF, the device window 0x4000_0000 - 0x7FFF_FFFF, the memory window
  // 0x8000_0000 - 0xFFFF_FFFF; everything else unmapped.
  function idscp_pkg::idscp_region_e region(bit [31:0] a);
    if (a < 32'h0010_0000) return (a < itcm_bytes) ? idscp_pkg::RegionItcm : idscp_pkg::RegionNone;
    if (a < 32'h0020_0000) begin
      return (a - 32'h0010_0000 < dtcm_bytes) ? idscp_pkg::RegionDtcm : idscp_pkg::RegionNone;
    end
    if (a >= 32'h0200_0000 && a <= 32'h0200_FFFF) return idscp_pkg::RegionPeriph;
    if (a >= 32'h4000_0000 && a <= 32'h7FFF_FFFF) return idscp_pkg::RegionDev;
    if (a >= 32'h8000_0000) return idscp_pkg::RegionMem;
    return idscp_pkg::RegionNone;
  endfunction

  // The control core's private window: the lowest quarter of the DTCM.
  function bit in_private(bit [31:0] a);
    return region(a) == idscp_pkg::RegionDtcm && (a - 32'h0010_0000) < dtcm_bytes / 4;
  endfunction

  function int unsigned nbytes(idscp_cmp_pkg::lsu_size_e s);
    case (s)
      idscp_cmp_pkg::LsuSizeByte: return 1;
      idscp_cmp_pkg::LsuSizeHalf: return 2;
      idscp_cmp_pkg::LsuSizeWord: return 4;
      default:                    return 8;
    endcase
  endfunction

  // n bytes from a (n = 8 only at an 8-byte-aligned address).
  function bit [63:0] read64(bit [31:0] a, int unsigned n);
    bit [63:0] v = '0;
    if (region(a) == idscp_pkg::RegionDtcm) begin
      for (int unsigned i = 0; i < n; i++) begin
        bit [31:0] b = a + 32'(i);
        int unsigned k = 32'(b[31:2]);
        bit [31:0] w = dtcm.exists(k) ? dtcm[k] : '0;
        v[8*i+:8] = w[8*32'(b[1:0])+:8];
      end
      return v;
    end
    if (region(a) == idscp_pkg::RegionItcm) return '0;
    return mem.read(64'(a), n);
  endfunction

  function bit [31:0] read(bit [31:0] a, int unsigned n);
    return 32'(read64(a, n));
  endfunction

  function void write(bit [31:0] a, bit [31:0] d, int unsigned n);
    write64(a, 64'(d), n);
  endfunction

  function void write64(bit [31:0] a, bit [63:0] d, int unsigned n);
    if (region(a) == idscp_pkg::RegionDtcm) begin
      for (int unsigned i = 0; i < n; i++) begin
        bit [31:0] b = a + 32'(i);
        int unsigned k = 32'(b[31:2]);
        bit [31:0] w = dtcm.exists(k) ? dtcm[k] : '0;
        w[8*32'(b[1:0])+:8] = d[8*i+:8];
        dtcm[k] = w;
      end
      return;
    end
    mem.write(64'(a), d, 8'((16'd1 << n) - 16'd1), n);
  endfunction

  function bit in_rd_err(bit [31:0] a);
    return (a & ~32'h1F) >= rd_err_lo && (a & ~32'h1F) <= rd_err_hi;
  endfunction

  function bit in_wr_err(bit [31:0] a);
    return a >= wr_err_lo && a <= wr_err_hi;
  endfunction

  // Expected fault of an access (before its effect).
  function bit faults(idscp_cmp_pkg::lsu_req_t r);
    idscp_pkg::idscp_region_e g = region(r.addr);
    bit atomic = r.op inside {idscp_cmp_pkg::LsuLr, idscp_cmp_pkg::LsuSc, idscp_cmp_pkg::LsuAmo};
    if (r.op inside {idscp_cmp_pkg::LsuFence, idscp_cmp_pkg::LsuFenceI}) return 1'b0;
    if (g == idscp_pkg::RegionNone) return 1'b1;
    if (atomic && !(g inside {idscp_pkg::RegionDtcm, idscp_pkg::RegionMem})) return 1'b1;
    // An SC without a matching reservation fails without an access (no TCM request, no store).
    if (r.op == idscp_cmp_pkg::LsuSc &&
        !(resv_valid[r.hart] && resv_addr[r.hart][31:2] == r.addr[31:2])) begin
      return 1'b0;
    end
    if (g == idscp_pkg::RegionItcm && r.op != idscp_cmp_pkg::LsuLoad) return 1'b1;
    if (in_private(r.addr)) return 1'b1;
    // The register bus is 32 bits wide: an 8-byte access faults and performs nothing.
    if (g == idscp_pkg::RegionPeriph && r.size == idscp_cmp_pkg::LsuSizeDouble) return 1'b1;
    // tb_reg_responder answers err outside PeriphBase + 0x000-0x0FC.
    if (g == idscp_pkg::RegionPeriph && (r.addr & ~32'hFF) != idscp_pkg::PeriphBase) return 1'b1;
    if (g == idscp_pkg::RegionMem && in_rd_err(
            r.addr
        ) && !(r.op inside {idscp_cmp_pkg::LsuStore, idscp_cmp_pkg::LsuSc})) begin
      return 1'b1;
    end
    return 1'b0;
  endfunction

  function void clear_others(int h, bit [31:0] a);
    foreach (resv_valid[o]) begin
      if (o != h && resv_valid[o] && resv_addr[o][31:2] == a[31:2]) resv_valid[o] = 1'b0;
    end
  endfunction

  // Upper word of the last 8-byte load applied (rdata_hi).
  bit [31:0] res_hi;

  // Applies a request answered without replay; returns the expected rdata (loads, LR, AMO, SC)
  // and whether it is predictable; an 8-byte load leaves its upper word in res_hi.
  function bit [31:0] apply(idscp_cmp_pkg::lsu_req_t r, output bit predictable);
    int unsigned        n = nbytes(r.size);
    bit          [63:0] old;
    bit          [31:0] res = '0;
    int                 h = int'(r.hart);
    predictable = !in_wr_err(r.addr);
    res_hi = '0;
    case (r.op)
      idscp_cmp_pkg::LsuLoad: begin
        old = read64(r.addr, n);
        if (r.sign_ext && n == 1) res = {{24{old[7]}}, old[7:0]};
        else if (r.sign_ext && n == 2) res = {{16{old[15]}}, old[15:0]};
        else res = old[31:0];
        if (n == 8) res_hi = old[63:32];
      end
      idscp_cmp_pkg::LsuStore: begin
        write64(r.addr, {r.wdata_hi, r.wdata}, n);
        clear_others(h, r.addr);
        // An 8-byte store also clears reservations on the word at addr + 4.
        if (n == 8) clear_others(h, r.addr + 32'd4);
      end
      idscp_cmp_pkg::LsuLr: begin
        res = read(r.addr, 4);
        resv_valid[h] = 1'b1;
        resv_addr[h] = r.addr;
      end
      idscp_cmp_pkg::LsuSc: begin
        if (resv_valid[h] && resv_addr[h][31:2] == r.addr[31:2]) begin
          write(r.addr, r.wdata, 4);
          clear_others(h, r.addr);
          res = 32'd0;
        end else begin
          res = 32'd1;
        end
        resv_valid[h] = 1'b0;
      end
      idscp_cmp_pkg::LsuAmo: begin
        old = 64'(read(r.addr, 4));
        res = old[31:0];
        write(r.addr, amo(r.amo, old[31:0], r.wdata), 4);
        clear_others(h, r.addr);
      end
      default: predictable = 1'b0;
    endcase
    return res;
  endfunction

  function bit [31:0] amo(idscp_pkg::idscp_amo_e op, bit [31:0] old, bit [31:0] opnd);
    case (op)
      idscp_pkg::AmoSwap: return opnd;
      idscp_pkg::AmoAdd:  return old + opnd;
      idscp_pkg::AmoXor:  return old ^ opnd;
      idscp_pkg::AmoAnd:  return old & opnd;
      idscp_pkg::AmoOr:   return old | opnd;
      idscp_pkg::AmoMin:  return ($signed(old) < $signed(opnd)) ? old : opnd;
      idscp_pkg::AmoMax:  return ($signed(old) > $signed(opnd)) ? old : opnd;
      idscp_pkg::AmoMinu: return (old < opnd) ? old : opnd;
      idscp_pkg::AmoMaxu: return (old > opnd) ? old : opnd;
      default:            return old;
    endcase
  endfunction

endclass
