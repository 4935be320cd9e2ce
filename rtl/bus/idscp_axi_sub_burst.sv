// AXI4 subordinate burst tracker: burst check and region decode, beat address and count.
//
// load_i takes ax_i as the new burst (the caller loads only when idle or while the last beat
// of the current burst is issued). At load the burst is checked: an unmapped start address gives
// DECERR, a malformed burst (size above the bus, reserved type, WRAP length or alignment, FIXED
// above 16 beats, INCR across a 4 KB page or a region end) SLVERR, and so does a burst that the
// firewall refuses (a protected window: the ITCM or the control core's private DTCM window,
// with a non-secure AxPROT, or while lock_i is set a write or an unprivileged read; the
// peripheral region with a non-secure AxPROT, or while lock_i is set a locked register window,
// see the register firewall below); any of
// these makes the burst an error burst (tgt_o = SubTgtErr) and raises err_o one cycle later.
// next_i advances to the next beat (INCR, WRAP or FIXED address rule). While cut_i is high (the
// targets are in reset) the burst in progress and every burst loaded become error bursts with
// at least SLVERR, and no event is raised. Outputs are registers.
// Longest path: at load, the 16-bit end-offset add and two region decodes of the FIFO head.
module idscp_axi_sub_burst
  import idscp_pkg::*;
  import idscp_axi_pkg::*;
  import idscp_axi_sub_pkg::*;
#(
    parameter idscp_cfg_pkg::idscp_cfg_t Cfg = idscp_cfg_pkg::ServerMain,
    parameter bit IsWrite = 1'b0  // the tracker of the write engine
) (
    input logic clk_i,
    input logic rst_ni,
    // The targets are in reset: the bursts are answered here
    input logic cut_i,
    // Firewall lock (system control SUB_LOCK), a level from a register
    input logic lock_i,
    // Address channel head
    input logic load_i,  // start the burst in ax_i
    input axi_sub_ax_t ax_i,
    // Beat sequencing
    input logic next_i,  // the current beat was issued
    output logic active_o,  // a burst is in progress
    output logic [31:0] addr_o,  // byte address of the current beat
    output logic last_o,  // the current beat is the burst's last
    output logic [SubIdW-1:0] id_o,
    output sub_tgt_e tgt_o,
    output axi_resp_e err_resp_o,  // response of every beat of an error burst
    output logic itcm_pair_o,  // ITCM INCR word beat at a 64-bit boundary, more
                               // beats follow (write combining candidate)
    // Burst error event (registered)
    output idscp_err_event_t err_o
);

  `include "idscp_assert.svh"

  localparam logic [2:0] MaxSize = 3'd2;  // 4 bytes: the 32-bit bus
  // AXI4 burst length rules, as len = beats - 1: a WRAP burst has 2, 4, 8 or 16 beats, a FIXED
  // burst at most 16.
  localparam logic [7:0] WrapLen2 = 8'd1;
  localparam logic [7:0] WrapLen4 = 8'd3;
  localparam logic [7:0] WrapLen8 = 8'd7;
  localparam logic [7:0] WrapLen16 = 8'd15;
  localparam logic [7:0] FixedLenMax = 8'd15;

  // AxPROT bits (AXI4): 0 privileged, 1 non-secure, 2 instruction.
  localparam int unsigned ProtPrivBit = 0;
  localparam int unsigned ProtNonSecureBit = 1;

  // Exclusive access is not supported (answered as a normal access); the memory attributes
  // and the instruction bit of AxPROT do not change how the TCMs and registers are accessed.
  logic unused_attr;
  assign unused_attr = ^{ax_i.lock, ax_i.cache, ax_i.prot[2], ax_i.qos};

  // ------------------------------------------------------------------------------------------
  // Burst check of the address channel head
  // ------------------------------------------------------------------------------------------
  logic          [ 2:0] ld_bytes;
  logic                 ld_size_bad;
  logic                 ld_burst_bad;
  logic                 ld_wrap_bad;
  logic                 ld_fixed_bad;
  logic                 ld_wrap_len_ok;
  logic          [15:0] ld_end_off;  // page offset of the last beat, aligned start + len * size
  logic          [31:0] ld_end_addr;
  idscp_region_e        ld_region;
  idscp_region_e        ld_end_region;
  logic                 ld_incr_bad;
  logic                 ld_unmapped;
  logic                 ld_malformed;
  sub_tgt_e             ld_tgt;
  axi_resp_e            ld_err_resp;
  logic          [ 5:0] ld_wrap_mask;
  logic                 ld_protected;
  logic                 ld_refused;
  logic                 ld_reg_refused;

  assign ld_size_bad = (ax_i.size > MaxSize);
  assign ld_bytes = ld_size_bad ? 3'd4 : (3'd1 << ax_i.size[1:0]);
  assign ld_burst_bad = !(ax_i.burst inside {BurstFixed, BurstIncr, BurstWrap});
  assign ld_wrap_len_ok = (ax_i.len == WrapLen2) || (ax_i.len == WrapLen4) ||
                          (ax_i.len == WrapLen8) || (ax_i.len == WrapLen16);
  assign ld_wrap_bad    = (ax_i.burst == BurstWrap) &&
                          (!ld_wrap_len_ok || ((ax_i.addr[2:0] & (ld_bytes - 3'd1)) != '0));
  assign ld_fixed_bad = (ax_i.burst == BurstFixed) && (ax_i.len > FixedLenMax);

  assign ld_end_off  = {4'h0, ax_i.addr[11:0] & ~{9'h0, ld_bytes - 3'd1}} +
                       ({8'h0, ax_i.len} << ax_i.size[1:0]);
  assign ld_end_addr = {ax_i.addr[31:12], ld_end_off[11:0]};

  assign ld_region = decode_region(ax_i.addr, Cfg.ItcmBytes, Cfg.DtcmBytes);
  assign ld_end_region = decode_region(ld_end_addr, Cfg.ItcmBytes, Cfg.DtcmBytes);
  assign ld_incr_bad   = (ax_i.burst == BurstIncr) &&
                         ((ld_end_off[15:12] != '0) || (ld_end_region != ld_region));
  assign ld_unmapped = !(ld_region inside {RegionItcm, RegionDtcm, RegionPeriph});
  assign ld_malformed = ld_size_bad || ld_burst_bad || ld_wrap_bad || ld_fixed_bad || ld_incr_bad;

  // Firewall. The protected windows are the ITCM and the control core's private DTCM window
  // (the lowest quarter of the DTCM). A burst reaches a protected window exactly when its start
  // address does: INCR bursts run upwards and stay in one region, the private window is the
  // bottom of the DTCM and ends on a 1 KB boundary, and WRAP and FIXED bursts stay inside an
  // aligned container of at most 64 bytes.
  assign ld_protected = (ld_region == RegionItcm) || in_ctrl_private_window(
      ax_i.addr, Cfg.DtcmBytes
  );
  assign ld_refused = (ld_protected && (ax_i.prot[ProtNonSecureBit] ||
                                        (lock_i && (IsWrite || !ax_i.prot[ProtPrivBit])))) ||
                      ld_reg_refused;

  // Register firewall (the register description, "Access rights"). A non-secure burst to the
  // peripheral region is refused, locked or not: compute traffic leaves the AXI4 manager
  // non-secure, so a compute access that the SoC routes back here reaches no register. While
  // lock_i is set, a burst that covers any byte of a locked window is refused: writes to the
  // hart run controller, to DEV_WIN_BASE and MEM_WIN_BASE, and to the control core's timer
  // context of the interrupt controller; any access to the control core's interrupt context
  // (its CLAIM read has an effect) and to the watchdog. The covered bytes are those of the
  // burst's container: [start, end] for INCR (one 4 KB page), the aligned wrap container for
  // WRAP, the start word for FIXED.
  logic [15:0] ld_lo;
  logic [15:0] ld_hi;
  logic        ld_reg_locked;

  function automatic bit covers(logic [15:0] lo, logic [15:0] hi, logic [15:0] base,
                                int unsigned bytes);
    return (lo <= (base + 16'(bytes - 1))) && (hi >= base);
  endfunction

  always_comb begin
    ld_lo = ax_i.addr[15:0];
    ld_hi = ld_end_addr[15:0];
    if (ax_i.burst == BurstWrap) begin
      ld_lo = ax_i.addr[15:0] & ~{10'h0, ld_wrap_mask};
      ld_hi = ax_i.addr[15:0] | {10'h0, ld_wrap_mask};
    end else if (ax_i.burst == BurstFixed) begin
      ld_hi = ax_i.addr[15:0];
    end
  end

  always_comb begin
    ld_reg_locked = covers(
      ld_lo, ld_hi, idscp_reg_pkg::WdtBase, idscp_reg_pkg::WdtSize
    ) || covers(
      ld_lo,
      ld_hi,
      idscp_reg_pkg::IntcBase + idscp_reg_pkg::IntcCtxBase,
      32'(idscp_reg_pkg::IntcCtxStride)
    );
    if (IsWrite) begin
      ld_reg_locked |= covers(
          ld_lo, ld_hi, idscp_reg_pkg::HrcBase, idscp_reg_pkg::HrcSize
      ) || covers(
          ld_lo, ld_hi, idscp_reg_pkg::SysctrlBase + idscp_reg_pkg::SysctrlDevWinBaseOffs, 4
      ) || covers(
          ld_lo, ld_hi, idscp_reg_pkg::SysctrlBase + idscp_reg_pkg::SysctrlMemWinBaseOffs, 4
      ) || covers(
          ld_lo,
          ld_hi,
          idscp_reg_pkg::IntcBase + idscp_reg_pkg::IntcTmrBase,
          32'(idscp_reg_pkg::IntcTmrStride)
      );
    end
  end

  assign ld_reg_refused = (ld_region == RegionPeriph) &&
                          (ax_i.prot[ProtNonSecureBit] || (lock_i && ld_reg_locked));

  always_comb begin
    ld_tgt      = SubTgtTcm;
    ld_err_resp = RespOkay;
    if (ld_unmapped) begin
      ld_tgt      = SubTgtErr;
      ld_err_resp = RespDecErr;
    end else if (ld_malformed || ld_refused || cut_i) begin
      ld_tgt      = SubTgtErr;
      ld_err_resp = RespSlvErr;
    end else if (ld_region == RegionPeriph) begin
      ld_tgt = SubTgtReg;
    end
  end

  // Wrap container minus one: (len + 1) * size bytes, at most 16 * 4.
  assign ld_wrap_mask = ({2'b00, ax_i.len[3:0]} << ax_i.size[1:0]) | 6'(ld_bytes - 3'd1);

  // ------------------------------------------------------------------------------------------
  // Burst state
  // ------------------------------------------------------------------------------------------
  logic                    active_q;
  logic       [       7:0] beats_left_q;  // beats after the current one
  sub_tgt_e                tgt_q;
  logic       [      31:0] addr_q;
  logic       [SubIdW-1:0] id_q;
  logic       [       2:0] bytes_q;
  axi_burst_e              burst_q;
  logic       [       5:0] wrap_mask_q;
  axi_resp_e               err_resp_q;
  logic                    itcm_q;
  logic                    word_beats_q;  // 32-bit beats

  logic                    active_d;
  logic       [       7:0] beats_left_d;
  logic       [      11:0] next_off;
  logic       [      11:0] incr_off;
  logic       [      11:0] wrap_mask12;

  // Control: a burst starts on load and ends when its last beat is issued.
  always_comb begin
    active_d     = active_q;
    beats_left_d = beats_left_q;
    if (load_i) begin
      active_d     = 1'b1;
      beats_left_d = ax_i.len;
    end else if (next_i) begin
      active_d     = (beats_left_q != '0);
      beats_left_d = beats_left_q - 8'd1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q     <= 1'b0;
      beats_left_q <= '0;
      tgt_q        <= SubTgtErr;
    end else begin
      active_q     <= active_d;
      beats_left_q <= beats_left_d;
      if (load_i) begin
        tgt_q <= ld_tgt;
      end else if (cut_i) begin
        tgt_q <= SubTgtErr;
      end
    end
  end

  // Next beat address: INCR adds the size to the aligned address, WRAP keeps the bits above
  // the container, FIXED repeats. Only the page offset changes (INCR bursts never cross a page).
  assign wrap_mask12 = {6'h0, wrap_mask_q};
  assign incr_off    = (addr_q[11:0] & ~{9'h0, bytes_q - 3'd1}) + {9'h0, bytes_q};

  always_comb begin
    unique case (burst_q)
      BurstIncr: next_off = incr_off;
      BurstWrap: next_off = (addr_q[11:0] & ~wrap_mask12) | (incr_off & wrap_mask12);
      default:   next_off = addr_q[11:0];
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (load_i) begin
      addr_q       <= ax_i.addr;
      id_q         <= ax_i.id;
      bytes_q      <= ld_bytes;
      burst_q      <= ld_burst_bad ? BurstFixed : ax_i.burst;
      wrap_mask_q  <= ld_wrap_mask;
      itcm_q       <= (ld_region == RegionItcm);
      word_beats_q <= (ax_i.size == MaxSize);
    end else if (next_i) begin
      addr_q[11:0] <= next_off;
    end
  end

  // The response of an error burst; the targets' reset turns the burst in progress into one
  // (SLVERR, or DECERR where it already had it).
  always_ff @(posedge clk_i) begin
    if (load_i) begin
      err_resp_q <= ld_err_resp;
    end else if (cut_i && active_q && (err_resp_q != RespDecErr)) begin
      err_resp_q <= RespSlvErr;
    end
  end

  assign active_o = active_q;
  assign addr_o = addr_q;
  assign last_o = (beats_left_q == '0);
  assign id_o = id_q;
  assign tgt_o = tgt_q;
  assign err_resp_o = err_resp_q;
  assign itcm_pair_o = active_q && (tgt_q == SubTgtTcm) && itcm_q && word_beats_q &&
                       (burst_q == BurstIncr) && (addr_q[2:0] == 3'b000) &&
                       (beats_left_q != '0);

  // ------------------------------------------------------------------------------------------
  // Burst error event
  // ------------------------------------------------------------------------------------------
  logic             err_valid_q;
  idscp_err_event_t err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q <= 1'b0;
    end else begin
      err_valid_q <= load_i && (ld_tgt == SubTgtErr) && !cut_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_i && (ld_tgt == SubTgtErr)) begin
      err_q.valid     <= 1'b1;
      err_q.src       <= ErrSrcSubordinate;
      err_q.sev       <= SevUncorrectable;
      err_q.addr      <= PhysAddrW'(ax_i.addr);
      err_q.syndrome  <= 8'(ld_err_resp);
      err_q.requester <= '{kind: SrcAxiSub, hart: '0};
    end
  end

  always_comb begin
    err_o       = err_q;
    err_o.valid = err_valid_q;
  end

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
  `IDSCP_ASSERT_EXPR(load_when_free_a, !load_i || !active_q || (next_i && last_o))
  `IDSCP_ASSERT_EXPR(next_when_active_a, !next_i || active_q)
  `IDSCP_ASSERT_KNOWN(active_known_a, active_o)
  `IDSCP_ASSERT_KNOWN_IF(beat_known_a, {addr_o, last_o, id_o, tgt_o}, active_o)
  `IDSCP_ASSERT_KNOWN(err_valid_known_a, err_o.valid)
  `IDSCP_ASSERT_KNOWN(lock_known_a, lock_i)
  // A refused burst never reaches a target.
  `IDSCP_ASSERT_EXPR(refused_is_error_a, !(load_i && ld_refused) || (ld_tgt == SubTgtErr))

endmodule
