// Reference model of the TCM subsystem, written from its specification (doc/units/tcm.rst):
// address decode and access rules, firewall, the per-bank arbitration (tcm_arb_model: the
// reservation, per-requester starvation counts, the owed turn, the read-modify-write hold,
// the scrubber's slot, the block access's two-bank rule), the memory contents in acceptance order
// (read-modify-write, AMO, forwarding give the same results as applying each accepted request in
// order), the repair of an uncorrectable word by a control-core or AXI4-subordinate partial
// write, the ECC state of every word into which the testbench injected bit errors, the
// write-back of a corrected word by a read or by the background scrubber, the error injection
// of the error management unit, the DTCM write snoop, and the compute 8-byte block access of both
// DTCM banks (both words in one response; its arbitration in tcm_arb_model).
class tcm_model;

  // Port indices (idscp_tcm_pkg).
  localparam int PCtrlD = 0;
  localparam int PCtrlIf = 1;
  localparam int PSub = 2;
  localparam int PCmpD = 3;
  localparam int PCmpIf = 4;
  // Bank indices of the model: 0 ITCM, 1 DTCM bank 0, 2 DTCM bank 1, -1 none.

  int unsigned itcm_bytes;
  int unsigned dtcm_bytes;
  bit [7:0] starve_limit;
  bit [63:0] itcm[int unsigned];  // by word index
  bit [31:0] dtcm[int unsigned];  // by 32-bit word index (bank = index[0])
  bit [71:0] flips[string];  // injected bit errors by word key
  int unsigned repairs = 0;  // repairs applied (for the tests' reports)
  tcm_arb_model arb;
  idscp_secded_model ecc64;
  idscp_secded_model ecc32;

  function new(int unsigned itcm_bytes, int unsigned dtcm_bytes);
    this.itcm_bytes = itcm_bytes;
    this.dtcm_bytes = dtcm_bytes;
    ecc64 = idscp_secded_model::create(64);
    ecc32 = idscp_secded_model::create(32);
    arb = new();
    reset();
  endfunction

  function void reset();
    if (arb != null) arb.reset();
  endfunction

  // Denied cycles after which the scrubber's read goes before every other requester
  // (specification: "Background scrubber").
  localparam int unsigned ScrubMaxWait = 16;

  function bit is_cmp(int port);
    return port == PCmpD || port == PCmpIf;
  endfunction

  // Region decode, written from the memory map of the architecture page ("Memory map"), not
  // from the design's package: the ITCM from 0x0000_0000 and the DTCM from 0x0010_0000, each
  // for the configured size; the control core's private window is the lowest quarter of the
  // DTCM. Everything else reaching the subsystem is no TCM word.
  localparam bit [31:0] MapItcmBase = 32'h0000_0000;
  localparam bit [31:0] MapDtcmBase = 32'h0010_0000;

  function bit in_range(bit [31:0] a, bit [31:0] base, int unsigned bytes);
    return a >= base && (a - base) < bytes;
  endfunction

  function bit in_itcm(bit [31:0] a);
    return in_range(a, MapItcmBase, itcm_bytes);
  endfunction

  function bit in_dtcm(bit [31:0] a);
    return in_range(a, MapDtcmBase, dtcm_bytes);
  endfunction

  function bit in_private(bit [31:0] a);
    return in_range(a, MapDtcmBase, dtcm_bytes / 4);
  endfunction

  // Word indices: 64-bit ITCM words, 32-bit DTCM words (bank = index[0]).
  function int unsigned itcm_index(bit [31:0] a);
    return (a - MapItcmBase) >> 3;
  endfunction

  function int unsigned dtcm_index(bit [31:0] a);
    return (a - MapDtcmBase) >> 2;
  endfunction

  function bit firewall(int port, idscp_pkg::idscp_tcm_req_t r);
    if (!is_cmp(port)) return 1'b0;
    if (in_itcm(r.addr) && (r.we || r.amo != idscp_pkg::AmoNone)) return 1'b1;
    return in_private(r.addr);
  endfunction

  // True when the request is answered with err and touches no bank.
  function bit is_err(int port, idscp_pkg::idscp_tcm_req_t r);
    bit [7:0] half;
    if (firewall(port, r)) return 1'b1;
    if (in_itcm(r.addr)) return r.amo != idscp_pkg::AmoNone;
    if (!in_dtcm(r.addr)) return 1'b1;
    if (port == PCtrlIf || port == PCmpIf) return 1'b1;  // fetch ports reach the ITCM only
    if (is_block(port, r)) return 1'b0;
    half = r.addr[2] ? 8'hF0 : 8'h0F;
    if ((r.we || r.amo != idscp_pkg::AmoNone) && (r.be & ~half) != 0) return 1'b1;
    if (r.amo != idscp_pkg::AmoNone && r.be != half) return 1'b1;
    return 1'b0;
  endfunction

  // A compute data request to the DTCM with all eight strobes and no AMO: the block
  // addr[31:3] of both DTCM banks (the firewall and region rules as for its words).
  function bit is_block(int port, idscp_pkg::idscp_tcm_req_t r);
    return port == PCmpD && in_dtcm(r.addr) && r.be == 8'hFF && r.amo == idscp_pkg::AmoNone;
  endfunction

  // A block access that is performed (not an error request).
  function bit is_pair(int port, idscp_pkg::idscp_tcm_req_t r);
    return is_block(port, r) && !firewall(port, r);
  endfunction

  // The bank of a request (0 ITCM, 1 and 2 the DTCM banks, 3 both DTCM banks, -1 none).
  function int bank_of(int port, idscp_pkg::idscp_tcm_req_t r);
    if (is_err(port, r)) return -1;
    if (in_itcm(r.addr)) return 0;
    if (is_pair(port, r)) return 3;
    return r.addr[2] ? 2 : 1;
  endfunction

  function string key_of(bit [31:0] a);
    if (in_itcm(a)) return $sformatf("i%0d", itcm_index(a));
    return $sformatf("d%0d", dtcm_index(a));
  endfunction

  function bit known(bit [31:0] a);
    if (in_itcm(a)) return itcm.exists(itcm_index(a));
    return dtcm.exists(dtcm_index(a));
  endfunction

  function void forget(bit [31:0] a);
    if (in_itcm(a)) itcm.delete(itcm_index(a));
    else dtcm.delete(dtcm_index(a));
    if (flips.exists(key_of(a))) flips.delete(key_of(a));
  endfunction

  // The DTCM write snoop reports an accepted write or AMO to a DTCM bank by any port but cmp_d.
  function bit snooped(int port, idscp_pkg::idscp_tcm_req_t r);
    if (port == PCmpD || bank_of(port, r) < 1) return 1'b0;
    return r.we || r.amo != idscp_pkg::AmoNone;
  endfunction

  // A scrubber read of the word at a: the event it raises (0 none, 1 correctable ErrSrcScrub,
  // 2 uncorrectable with the array's source) and its syndrome. A corrected word is written
  // back clean; an uncorrectable one is left as it is.
  function int scrub_read(bit [31:0] a, output bit [7:0] syndrome);
    int st = ecc_state(a, syndrome);
    if (st == 1) flips.delete(key_of(a));
    return st;
  endfunction

  // Error injection into the next write of a word: the code word bits bit_a (and bit_b for a
  // double) are inverted; an index past the code word width inverts nothing.
  function void injected_write(bit [31:0] a, bit double_err, int unsigned bit_a,
                               int unsigned bit_b);
    bit [71:0] mask = '0;
    int unsigned width = in_itcm(a) ? 72 : 39;
    if (bit_a < width) mask[bit_a] = 1'b1;
    if (double_err && bit_b < width) mask[bit_b] = 1'b1;
    if (mask == '0) flips.delete(key_of(a));
    else flips[key_of(a)] = mask;
  endfunction

  // A pending word whose two copies disagree is written with its two highest check bits
  // inverted.
  function void held_bad_write(bit [31:0] a);
    bit [71:0] mask = '0;
    if (in_itcm(a)) mask[71:70] = 2'b11;
    else mask[38:37] = 2'b11;
    flips[key_of(a)] = mask;
  endfunction

  // The limit L: starve_limit, where 0 counts as 1.
  function int unsigned limit_eff();
    return tcm_arb_model::limit_of(starve_limit);
  endfunction

  // A request that is a read-modify-write in its bank (a partial write or an AMO): its pending
  // write makes the bank busy two cycles later.
  function bit is_rmw(int port, idscp_pkg::idscp_tcm_req_t r);
    if (bank_of(port, r) < 0 || is_pair(port, r)) return 1'b0;
    if (r.amo != idscp_pkg::AmoNone) return 1'b1;
    if (!r.we) return 1'b0;
    if (in_itcm(r.addr)) return r.be != 8'hFF;
    return r.be != (r.addr[2] ? 8'hF0 : 8'h0F);
  endfunction

  // A partial write (not an AMO) by the control core or the AXI4 subordinate repairs an
  // uncorrectable word; every other read-modify-write over one is dropped with poison.
  function bit repairs_word(idscp_pkg::idscp_tcm_req_t r);
    return r.amo == idscp_pkg::AmoNone &&
           (r.src.kind == idscp_pkg::SrcCtrl || r.src.kind == idscp_pkg::SrcAxiSub);
  endfunction

  function bit [31:0] amo_result(idscp_pkg::idscp_amo_e op, bit [31:0] old, bit [31:0] opnd);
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

  // Decode state of an injected word: 0 clean, 1 single (corrected), 2 uncorrectable; and the
  // syndrome the decoder reports.
  function int ecc_state(bit [31:0] a, output bit [7:0] syndrome);
    bit    [63:0] d;
    bit    [71:0] code;
    bit    [63:0] dd;
    bit           s;
    bit           db;
    string        k = key_of(a);
    syndrome = '0;
    if (!flips.exists(k)) return 0;
    if (in_itcm(a)) begin
      d = itcm[itcm_index(a)];
      code = ecc64.encode(d) ^ flips[k];
      ecc64.decode(code, dd, syndrome, s, db);
    end else begin
      d = 64'(dtcm[dtcm_index(a)]);
      code = ecc32.encode(d) ^ flips[k];
      ecc32.decode(code, dd, syndrome, s, db);
    end
    if (db) return 2;
    return s ? 1 : 0;
  endfunction

  // Applies one accepted block access: both words read (each with its own ECC state; a
  // corrected word is written back) or both written as full words. rdata holds bank 0's word in
  // bits 31:0; poison when either word is uncorrectable; ecc and syndrome per word.
  function void apply_pair(idscp_pkg::idscp_tcm_req_t r, output bit [63:0] rdata, output bit poison,
                           output bit data_known, output int ecc[2], output bit [7:0] syndrome[2]);
    rdata = '0;
    poison = 1'b0;
    data_known = 1'b1;
    for (int w = 0; w < 2; w++) begin
      bit          [31:0] a = {r.addr[31:3], w[0], 2'b00};
      int unsigned        idx = dtcm_index(a);
      ecc[w] = 0;
      syndrome[w] = '0;
      if (r.we) begin
        dtcm[idx] = r.wdata[32*w+:32];
        if (flips.exists(key_of(a))) flips.delete(key_of(a));
      end else begin
        if (!known(a)) begin
          data_known = 1'b0;
          continue;
        end
        ecc[w] = ecc_state(a, syndrome[w]);
        if (ecc[w] == 1) flips.delete(key_of(a));
        if (ecc[w] == 2) poison = 1'b1;
        rdata[32*w+:32] = dtcm[idx];
      end
    end
    if (r.we) rdata = '0;
  endfunction

  // Applies one accepted request to the model; returns the expected response and whether the
  // response data and poison are predictable, the ECC event expected (ecc: 0 none, 1
  // correctable, 2 uncorrectable, also raised by a repair) and whether the bank's RAM is
  // written two cycles later.
  function void apply(int port, idscp_pkg::idscp_tcm_req_t r, output bit [63:0] rdata,
                      output bit err, output bit poison, output bit data_known, output int ecc,
                      output bit [7:0] syndrome, output bit rmw_write);
    int unsigned        idx;
    bit                 half;
    bit          [31:0] old32;
    bit          [31:0] new32;
    bit          [63:0] old64;
    bit          [63:0] new64;
    bit                 repair;
    rdata = '0;
    err = 1'b0;
    poison = 1'b0;
    data_known = 1'b1;
    ecc = 0;
    syndrome = '0;
    rmw_write = 1'b0;
    if (is_err(port, r)) begin
      err = 1'b1;
      data_known = 1'b0;
      return;
    end
    data_known = known(r.addr);
    ecc = data_known ? ecc_state(r.addr, syndrome) : 0;
    // A read that corrects a single error writes the word back clean.
    if (ecc == 1 && !r.we && r.amo == idscp_pkg::AmoNone) flips.delete(key_of(r.addr));
    if (in_itcm(r.addr)) begin
      idx   = itcm_index(r.addr);
      old64 = data_known ? itcm[idx] : '0;
      if (!r.we) begin
        rdata  = old64;
        poison = (ecc == 2);
      end else if (r.be == 8'hFF) begin
        itcm[idx] = r.wdata;
        if (flips.exists(key_of(r.addr))) flips.delete(key_of(r.addr));
        ecc = 0;
        data_known = 1'b1;
      end else begin
        repair = (ecc == 2) && repairs_word(r);
        poison = (ecc == 2) && !repair;
        if (repair && data_known) repairs++;
        if (data_known && !poison) begin
          new64 = repair ? '0 : old64;
          for (int b = 0; b < 8; b++) if (r.be[b]) new64[8*b+:8] = r.wdata[8*b+:8];
          itcm[idx] = new64;
          if (flips.exists(key_of(r.addr))) flips.delete(key_of(r.addr));
          rmw_write = 1'b1;
        end
      end
      if (r.we) rdata = '0;
      return;
    end
    idx   = dtcm_index(r.addr);
    half  = r.addr[2];
    old32 = data_known ? dtcm[idx] : '0;
    if (r.amo != idscp_pkg::AmoNone) begin
      poison = (ecc == 2);
      rdata  = half ? {old32, 32'h0} : {32'h0, old32};
      if (data_known && ecc != 2) begin
        dtcm[idx] = amo_result(r.amo, old32, half ? r.wdata[63:32] : r.wdata[31:0]);
        if (flips.exists(key_of(r.addr))) flips.delete(key_of(r.addr));
        rmw_write = 1'b1;
      end
    end else if (!r.we) begin
      rdata  = half ? {old32, 32'h0} : {32'h0, old32};
      poison = (ecc == 2);
    end else if (r.be == (half ? 8'hF0 : 8'h0F)) begin
      dtcm[idx] = half ? r.wdata[63:32] : r.wdata[31:0];
      if (flips.exists(key_of(r.addr))) flips.delete(key_of(r.addr));
      ecc = 0;
      data_known = 1'b1;
    end else begin
      repair = (ecc == 2) && repairs_word(r);
      poison = (ecc == 2) && !repair;
      if (repair && data_known) repairs++;
      if (data_known && !poison) begin
        new32 = repair ? '0 : old32;
        for (int b = 0; b < 4; b++) begin
          if (r.be[b+(half?4 : 0)]) new32[8*b+:8] = r.wdata[8*(b+(half?4 : 0))+:8];
        end
        dtcm[idx] = new32;
        if (flips.exists(key_of(r.addr))) flips.delete(key_of(r.addr));
        rmw_write = 1'b1;
      end
    end
  endfunction

endclass
