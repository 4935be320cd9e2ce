// Load-store unit miss status holding registers (MSHRs) and next-line prefetcher.
//
// NumMshr MSHRs, each refilling one 32-byte line with one AXI4 read (INCR, 4 beats of 8 bytes,
// ID class IdClassDcacheRefill, index = MSHR) into its own fill buffer (eight SECDED codes,
// encoded as the beats arrive). A demand miss allocates an MSHR at the end of its cycle 1
// (alloc_i) with its victim way and the store-buffer entries of its line, whose writes its AR
// waits for (so the refill never reads memory older than a buffered store). When the last beat
// is in, the MSHR requests the cache write port (fill_req_o / fill_gnt_i) and pulses done_o
// when the line is written, or at once (with done_err_o) after a SLVERR/DECERR or RUSER poison
// beat (done_poison_o for poison) or a burst whose RLAST is early or missing (surplus beats are
// taken and dropped until RLAST; burst_err_o reports it), or without a write when a sweep started
// meanwhile. A prefetch MSHR's read has ID bit RefillIdPrefetch; when it fails it ends without
// done_err_o (its waiters miss again) and a burst error of it is correctable.
// Prefetch: per-hart streams (idscp_lsu_pf_stream, loaded by pf_req_i) probe the shadow tags
// (pf_probe_o, cycle A); in cycle B a line absent from the cache, the MSHRs and the store buffer
// gets a free MSHR and a victim way like a demand miss (invalid way, else the set's LRU way).
// The lookup (lk_*) compares the request stage's line with every MSHR from registers. AR
// requests leave in index order (ar_valid_o / ar_ready_i); beats on r_valid_i are always taken.
module idscp_lsu_mshr
  import idscp_pkg::*;
  import idscp_axi_pkg::*;
  import idscp_lsu_pkg::*;
#(
    parameter idscp_cfg_pkg::idscp_cfg_t Cfg = idscp_cfg_pkg::ServerMain,
    // Derived, do not override
    parameter int unsigned NumMshr = Cfg.NumMshr,
    parameter int unsigned NumHarts = Cfg.NumHarts,
    parameter int unsigned Ways = Cfg.DcacheWays,
    parameter int unsigned Sets = idscp_cfg_pkg::cache_sets(
        Cfg.DcacheBytes, Cfg.DcacheWays, Cfg.LineBytes
    ),
    parameter int unsigned IdxW = $clog2(Sets),
    parameter int unsigned TagW = 32 - IdxW - LineOffW,
    parameter int unsigned MshrIdxW = (NumMshr > 1) ? $clog2(NumMshr) : 1,
    parameter int unsigned SbEntries = Cfg.StoreBufEntries
) (
    input logic clk_i,
    input logic rst_ni,
    // Lookup, cycle 1
    input logic [LineAddrW-1:0] lk_line_i,
    output logic lk_match_o,  // an MSHR holds the line
    output logic [MshrIdxW-1:0] lk_idx_o,
    output logic [Ways-1:0] lk_excl_way_o,  // victims of refills
    output logic avail_o,  // an MSHR is free
    output logic write_pend_o,  // a line waits for the port
    // Demand allocation, end of cycle 1
    input logic alloc_i,
    input logic alloc_way_i,
    input logic [SbEntries-1:0] alloc_sb_wait_i,  // store-buffer entries of the line
    output logic [MshrIdxW-1:0] alloc_idx_o,  // MSHR that alloc_i takes
    // Store-buffer entries still waiting for their B
    input logic [SbEntries-1:0] sb_valid_i,
    // Prefetch stream requests, end of cycle 1
    input logic pf_req_i,
    input logic [HartIdW-1:0] pf_hart_i,
    input logic [LineAddrW-1:0] pf_line_i,
    // Prefetch probe: cycle A read of the shadow tags, cycle B result
    output logic pf_probe_o,
    output logic [IdxW-1:0] pf_probe_set_o,
    output logic [LineAddrW-1:0] pf_line_o,  // line in cycle B
    input logic pf_probe_hit_i,
    input logic [Ways-1:0] pf_probe_way_valid_i,
    input logic pf_probe_lru_way_i,  // LRU way of the probed set
    input logic pf_set_written_i,  // a tag of that set was written in cycle A (the shadow
                                   // read is undefined)
    input logic [Ways-1:0] pf_prot_excl_i,  // protected ways of that set
    input logic pf_stbuf_hit_i,  // store buffer holds the line
                                 // or takes a store of it
    // Invalidation sweep start, hart cancel (ends the hart's prefetch stream)
    input logic sweep_start_i,
    input logic [NumHarts-1:0] cancel_i,
    // AXI4 read
    output logic ar_valid_o,
    output axi_mgr_ax_t ar_o,
    input logic ar_ready_i,
    input logic r_valid_i,  // beat of class DcacheRefill
    input axi_mgr_r_t r_i,
    // Cache line write
    output logic fill_req_o,
    output logic [IdxW-1:0] fill_set_o,
    output logic fill_way_o,
    output logic [TagW-1:0] fill_tag_o,
    output logic [LineWords*CodeW-1:0] fill_data_o,
    output logic fill_pf_o,  // a prefetched line
    input logic fill_gnt_i,
    // Events and state for the harts
    output logic [NumMshr-1:0] done_o,  // MSHR finished
    output logic [NumMshr-1:0] done_err_o,  // finished with a bus error
    output logic [NumMshr-1:0] done_poison_o,  // the error was RUSER poison
    output idscp_err_event_t burst_err_o,  // RLAST violation (ErrSrcBusRead), registered
    output logic avail_evt_o,  // an MSHR became free
    output logic [NumMshr-1:0][LineAddrW-1:0] line_o,
    output logic [NumMshr-1:0] way_o,
    output logic busy_o  // any MSHR not free
);

  `include "idscp_assert.svh"

  localparam int unsigned BeatW = 2;

  `IDSCP_PARAM_CHECK(gen_num_check, (NumMshr >= 1) && (NumMshr <= 4),
                     "idscp_lsu_mshr: NumMshr must be 1 to 4")

  lsu_mshr_state_e [NumMshr-1:0] state_q;
  lsu_mshr_state_e [NumMshr-1:0] state_d;
  logic [NumMshr-1:0][LineAddrW-1:0] line_q;
  logic [NumMshr-1:0] pf_q;  // allocated by the prefetcher
  logic [NumMshr-1:0] nofill_q;  // a sweep started meanwhile
  logic [NumMshr-1:0] nofill_d;
  logic [NumMshr-1:0] err_q;
  logic [NumMshr-1:0] err_d;
  logic [NumMshr-1:0] poison_q;  // a beat carried RUSER poison
  logic [NumMshr-1:0] poison_d;
  logic [NumMshr-1:0] drain_q;  // four beats in without RLAST: drop beats until it
  logic [NumMshr-1:0] drain_d;
  logic [NumMshr-1:0] way_q;
  logic [NumMshr-1:0][BeatW-1:0] beat_q;
  logic [NumMshr-1:0][BeatW-1:0] beat_d;
  logic [NumMshr-1:0][LineWords-1:0][CodeW-1:0] buf_q;
  // Store-buffer entries of the line that were buffered before the allocation: the refill read
  // must not overtake their writes, so the AR waits until each has its B. Later stores of the
  // line wait for the MSHR (they see it in their lookup), so the set only shrinks.
  logic [NumMshr-1:0][SbEntries-1:0] sb_wait_q;
  logic [NumMshr-1:0] sb_older;  // an older store of the line is still buffered

  // ------------------------------------------------------------------------------------------
  // Lookup
  // ------------------------------------------------------------------------------------------
  logic [NumMshr-1:0] live;  // holds a line that may still reach the cache
  logic [NumMshr-1:0] lk_hit;
  logic [NumMshr-1:0] is_free;
  logic [IdxW-1:0] lk_set;

  assign lk_set = lk_line_i[IdxW-1:0];

  always_comb begin
    lk_excl_way_o = '0;
    for (int unsigned i = 0; i < NumMshr; i++) begin
      is_free[i] = (state_q[i] == MshrFree);
      live[i]    = !is_free[i] && !nofill_q[i];
      lk_hit[i]  = live[i] && (line_q[i] == lk_line_i);
      if (live[i] && (line_q[i][IdxW-1:0] == lk_set)) begin
        lk_excl_way_o[(Ways==2)?way_q[i] : 1'b0] = 1'b1;
      end
    end
  end

  always_comb begin
    lk_idx_o    = '0;
    alloc_idx_o = '0;
    for (int i = NumMshr - 1; i >= 0; i--) begin
      if (lk_hit[i]) begin
        lk_idx_o = MshrIdxW'(i);
      end
      if (is_free[i]) begin
        alloc_idx_o = MshrIdxW'(i);
      end
    end
  end

  assign lk_match_o = |lk_hit;
  assign avail_o    = |is_free;

  // ------------------------------------------------------------------------------------------
  // Prefetch streams (cycle A): one register per hart, one examined per cycle
  // ------------------------------------------------------------------------------------------
  logic [LineAddrW-1:0] pfa_line;
  logic                 pfa_dup;
  logic                 pfa_probe;

  always_comb begin
    pfa_dup = 1'b0;
    for (int unsigned i = 0; i < NumMshr; i++) begin
      if (live[i] && (line_q[i] == pfa_line)) begin
        pfa_dup = 1'b1;
      end
    end
  end

  idscp_lsu_pf_stream #(
      .NumHarts(NumHarts)
  ) u_pf_stream (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .pf_req_i     (pf_req_i),
      .pf_hart_i    (pf_hart_i),
      .pf_line_i    (pf_line_i),
      .line_o       (pfa_line),
      .dup_i        (pfa_dup),
      .room_i       (|is_free),
      .probe_o      (pfa_probe),
      .sweep_start_i(sweep_start_i),
      .cancel_i     (cancel_i)
  );

  assign pf_probe_o     = pfa_probe;
  assign pf_probe_set_o = pfa_line[IdxW-1:0];

  // ------------------------------------------------------------------------------------------
  // Prefetch allocation (cycle B)
  // ------------------------------------------------------------------------------------------
  logic                 pfb_valid_q;
  logic [LineAddrW-1:0] pfb_line_q;
  logic                 pfb_dup;
  logic [     Ways-1:0] pfb_excl;
  logic [     Ways-1:0] pfb_cand;
  logic [     Ways-1:0] pfb_inval;
  logic                 pfb_way;
  logic                 pfb_alloc;
  logic [ MshrIdxW-1:0] pfb_idx;
  logic [  NumMshr-1:0] pfb_free;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pfb_valid_q <= 1'b0;
    end else begin
      pfb_valid_q <= pfa_probe;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pfa_probe) begin
      pfb_line_q <= pfa_line;
    end
  end

  always_comb begin
    pfb_dup  = alloc_i && (lk_line_i == pfb_line_q);
    pfb_excl = pf_prot_excl_i;
    // The demand allocation of this cycle is not yet an active MSHR: its victim is excluded
    // here, so the two refills of one set never target the same way.
    if (alloc_i && (lk_line_i[IdxW-1:0] == pfb_line_q[IdxW-1:0])) begin
      pfb_excl[(Ways==2)?alloc_way_i : 1'b0] = 1'b1;
    end
    for (int unsigned i = 0; i < NumMshr; i++) begin
      if (live[i] && (line_q[i] == pfb_line_q)) begin
        pfb_dup = 1'b1;
      end
      if (live[i] && (line_q[i][IdxW-1:0] == pfb_line_q[IdxW-1:0])) begin
        pfb_excl[(Ways==2)?way_q[i] : 1'b0] = 1'b1;
      end
    end
  end

  // Victim: an invalid way first, else the set's LRU way.
  always_comb begin
    pfb_cand  = ~pfb_excl;
    pfb_inval = pfb_cand & ~pf_probe_way_valid_i;
    if (Ways == 1) begin
      pfb_way = 1'b0;
    end else if (|pfb_inval) begin
      pfb_way = !pfb_inval[0];
    end else if (pfb_cand[(Ways==2)?pf_probe_lru_way_i : 1'b0]) begin
      pfb_way = pf_probe_lru_way_i;
    end else begin
      pfb_way = !pfb_cand[0];
    end
  end

  // A free MSHR that the demand allocation of this cycle does not take.
  assign pfb_free = is_free & ~({NumMshr{alloc_i}} & (NumMshr'(1) << alloc_idx_o));

  always_comb begin
    pfb_idx = '0;
    for (int i = NumMshr - 1; i >= 0; i--) begin
      if (pfb_free[i]) begin
        pfb_idx = MshrIdxW'(i);
      end
    end
  end

  // The probe is void if a tag of its set was written while it read (cycle A): a refill, an
  // invalidation or the sweep.
  assign pfb_alloc = pfb_valid_q && !pf_probe_hit_i && !pf_set_written_i && !pfb_dup &&
                     !pf_stbuf_hit_i && (|pfb_cand) && (|pfb_free) && !sweep_start_i;

  assign pf_line_o = pfb_line_q;

  // ------------------------------------------------------------------------------------------
  // AXI4 read address: lowest MSHR waiting for its AR
  // ------------------------------------------------------------------------------------------
  logic [ NumMshr-1:0] ar_want;
  logic [ NumMshr-1:0] ar_gnt;
  logic [MshrIdxW-1:0] ar_idx;
  logic                ar_fire;

  always_comb begin
    for (int unsigned i = 0; i < NumMshr; i++) begin
      sb_older[i] = |(sb_wait_q[i] & sb_valid_i);
      ar_want[i]  = (state_q[i] == MshrAr) && !sb_older[i];
    end
  end

  // An entry leaves the set when it retires (its valid bit falls); it cannot be allocated
  // again before the set has been registered without it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sb_wait_q <= '0;
    end else begin
      for (int unsigned i = 0; i < NumMshr; i++) begin
        if (alloc_i && (alloc_idx_o == MshrIdxW'(i))) begin
          sb_wait_q[i] <= alloc_sb_wait_i;
        end else if (pfb_alloc && (pfb_idx == MshrIdxW'(i))) begin
          sb_wait_q[i] <= '0;
        end else begin
          sb_wait_q[i] <= sb_wait_q[i] & sb_valid_i;
        end
      end
    end
  end

  idscp_arb_fixed #(
      .N(NumMshr)
  ) u_ar_arb (
      .req_i    (ar_want),
      .gnt_o    (ar_gnt),
      .gnt_idx_o(ar_idx)
  );

  assign ar_valid_o = |ar_want;
  assign ar_fire    = ar_valid_o && ar_ready_i;

  always_comb begin
    ar_o                            = '0;
    ar_o.id.class_                  = IdClassDcacheRefill;
    ar_o.id.index                   = 3'(ar_idx);
    // A prefetch's read carries the prefetch bit: its error is not an error of any access.
    ar_o.id.index[RefillIdPrefetch] = pf_q[ar_idx];
    ar_o.addr                       = MgrAddrW'({line_q[ar_idx], LineOffW'(0)});
    ar_o.len                        = 8'(LineBeats - 1);
    ar_o.size                       = AxSize8Bytes;
    ar_o.burst                      = BurstIncr;
    ar_o.cache                      = CacheWbRwAlloc;
  end

  // ------------------------------------------------------------------------------------------
  // Read data: encode the two words of a beat into the MSHR's fill buffer
  // ------------------------------------------------------------------------------------------
  logic [MshrIdxW-1:0] r_idx;
  logic                r_idx_ok;
  logic [   CodeW-1:0] r_code_lo;
  logic [   CodeW-1:0] r_code_hi;
  logic                r_err;

  assign r_idx    = r_i.id.index[MshrIdxW-1:0];
  assign r_idx_ok = (32'(r_i.id.index[RefillIdPrefetch-1:0]) < NumMshr);
  assign r_err    = (r_i.resp == RespSlvErr) || (r_i.resp == RespDecErr);

  // RLAST against the beat count of the addressed MSHR.
  logic r_short;  // RLAST before the fourth beat
  logic r_long;  // the fourth beat without RLAST
  assign r_short = r_valid_i && r_idx_ok && !drain_q[r_idx] && r_i.last &&
                   (beat_q[r_idx] != BeatW'(LineBeats - 1));
  assign r_long  = r_valid_i && r_idx_ok && !drain_q[r_idx] && !r_i.last &&
                   (beat_q[r_idx] == BeatW'(LineBeats - 1));

  idscp_err_event_t burst_err_d;

  always_comb begin
    burst_err_d                = ErrEventNone;
    burst_err_d.valid          = r_short || r_long;
    burst_err_d.src            = ErrSrcBusRead;
    // A prefetch's burst error loses no data: correctable, like the manager's record of it.
    burst_err_d.sev            = pf_q[r_idx] ? SevCorrectable : SevUncorrectable;
    burst_err_d.addr           = PhysAddrW'({line_q[r_idx], LineOffW'(0)});
    burst_err_d.syndrome       = {6'b0, r_long, r_short};
    burst_err_d.requester.kind = SrcCache;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_err_o <= ErrEventNone;
    end else begin
      burst_err_o <= burst_err_d;
    end
  end

  idscp_secded_39_32_enc u_enc_lo (
      .data_i(r_i.data[31:0]),
      .code_o(r_code_lo)
  );

  idscp_secded_39_32_enc u_enc_hi (
      .data_i(r_i.data[63:32]),
      .code_o(r_code_hi)
  );

  for (genvar i = 0; i < NumMshr; i++) begin : gen_buf
    always_ff @(posedge clk_i) begin
      if (r_valid_i && r_idx_ok && (r_idx == MshrIdxW'(i)) && !drain_q[i]) begin
        buf_q[i][{beat_q[i], 1'b0}] <= r_code_lo;
        buf_q[i][{beat_q[i], 1'b1}] <= r_code_hi;
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Cache line write: lowest MSHR with a complete line
  // ------------------------------------------------------------------------------------------
  logic [ NumMshr-1:0] wr_want;
  logic [ NumMshr-1:0] wr_gnt;
  logic [MshrIdxW-1:0] wr_idx;

  always_comb begin
    for (int unsigned i = 0; i < NumMshr; i++) begin
      wr_want[i] = (state_q[i] == MshrWrite);
    end
  end

  idscp_arb_fixed #(
      .N(NumMshr)
  ) u_wr_arb (
      .req_i    (wr_want),
      .gnt_o    (wr_gnt),
      .gnt_idx_o(wr_idx)
  );

  assign fill_req_o   = |wr_want;
  assign write_pend_o = fill_req_o;
  assign fill_set_o   = line_q[wr_idx][IdxW-1:0];
  assign fill_tag_o   = line_q[wr_idx][LineAddrW-1-:TagW];
  assign fill_way_o   = (Ways == 2) ? way_q[wr_idx] : 1'b0;
  assign fill_data_o  = buf_q[wr_idx];
  assign fill_pf_o    = pf_q[wr_idx];

  // ------------------------------------------------------------------------------------------
  // MSHR state
  // ------------------------------------------------------------------------------------------
  always_comb begin
    state_d       = state_q;
    nofill_d      = nofill_q;
    err_d         = err_q;
    poison_d      = poison_q;
    drain_d       = drain_q;
    beat_d        = beat_q;
    done_o        = '0;
    done_err_o    = '0;
    done_poison_o = '0;
    avail_evt_o   = 1'b0;
    for (int unsigned i = 0; i < NumMshr; i++) begin
      logic is_alloc;
      logic is_pf;
      logic is_beat;
      logic last_err;
      is_alloc = alloc_i && (alloc_idx_o == MshrIdxW'(i));
      is_pf    = pfb_alloc && (pfb_idx == MshrIdxW'(i));
      is_beat  = r_valid_i && r_idx_ok && (r_idx == MshrIdxW'(i));
      last_err = err_q[i] || r_err || r_i.user[RUserPoison] || r_short || r_long;
      if (sweep_start_i) begin
        nofill_d[i] = 1'b1;
      end
      unique case (state_q[i])
        // MshrFree: takes a demand miss or a prefetch.
        MshrFree: begin
          if (is_alloc || is_pf) begin
            state_d[i]  = MshrAr;
            nofill_d[i] = 1'b0;
            err_d[i]    = 1'b0;
            poison_d[i] = 1'b0;
            drain_d[i]  = 1'b0;
            beat_d[i]   = '0;
          end
        end
        // MshrAr: the refill read waits for the AXI4 port.
        MshrAr: begin
          if (ar_fire && (ar_idx == MshrIdxW'(i))) begin
            state_d[i] = MshrFill;
          end
        end
        // MshrFill: beats arrive; after the last one the line is written unless it failed.
        MshrFill: begin
          // The beat with RLAST ends the burst: early is an error, and a fourth beat without
          // it is an error whose surplus beats are dropped.
          if (is_beat) begin
            beat_d[i]   = beat_q[i] + 1'b1;
            err_d[i]    = last_err;
            poison_d[i] = poison_q[i] || r_i.user[RUserPoison];
            if ((beat_q[i] == BeatW'(LineBeats - 1)) && !r_i.last) begin
              drain_d[i] = 1'b1;
            end
            if (r_i.last) begin
              if (nofill_d[i] || last_err) begin
                state_d[i]       = MshrFree;
                done_o[i]        = 1'b1;
                // A failed prefetch drops the line: a demand access that merged into it is
                // woken without a fault, misses again and makes its own refill, which reports
                // the error as that access's (fault, uncorrectable record).
                done_err_o[i]    = last_err && !pf_q[i];
                done_poison_o[i] = poison_d[i] && !pf_q[i];
                avail_evt_o      = 1'b1;
              end else begin
                state_d[i] = MshrWrite;
              end
            end
          end
        end
        // MshrWrite: the line waits for the cache write port.
        MshrWrite: begin
          if ((fill_gnt_i && (wr_idx == MshrIdxW'(i))) || sweep_start_i) begin
            state_d[i]  = MshrFree;
            done_o[i]   = 1'b1;
            avail_evt_o = 1'b1;
          end
        end
        default: state_d[i] = MshrFree;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q  <= '{default: MshrFree};
      nofill_q <= '0;
      err_q    <= '0;
      poison_q <= '0;
      drain_q  <= '0;
      beat_q   <= '0;
    end else begin
      state_q  <= state_d;
      nofill_q <= nofill_d;
      err_q    <= err_d;
      poison_q <= poison_d;
      drain_q  <= drain_d;
      beat_q   <= beat_d;
    end
  end

  // Line address, victim way and origin: datapath, loaded on allocation.
  for (genvar i = 0; i < NumMshr; i++) begin : gen_line
    always_ff @(posedge clk_i) begin
      if (alloc_i && (alloc_idx_o == MshrIdxW'(i))) begin
        line_q[i] <= lk_line_i;
        way_q[i]  <= alloc_way_i;
        pf_q[i]   <= 1'b0;
      end else if (pfb_alloc && (pfb_idx == MshrIdxW'(i))) begin
        line_q[i] <= pfb_line_q;
        way_q[i]  <= pfb_way;
        pf_q[i]   <= 1'b1;
      end
    end
  end

  assign line_o = line_q;
  assign way_o  = way_q;
  assign busy_o = !(&is_free);

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
  `IDSCP_ASSERT(AllocNeedsFree, alloc_i |-> is_free[alloc_idx_o])
  `IDSCP_ASSERT(PrefetchNeedsFree, pfb_alloc |-> is_free[pfb_idx])
  `IDSCP_ASSERT(TwoAllocsTwoMshrs, (alloc_i && pfb_alloc) |-> (alloc_idx_o != pfb_idx))
  `IDSCP_ASSERT(NoDuplicateLine, alloc_i |-> !lk_match_o)
  // Two refills that may still write the cache never target the same way of one set.
  for (genvar gi = 0; gi < NumMshr; gi++) begin : gen_way_assert_i
    for (genvar gj = gi + 1; gj < NumMshr; gj++) begin : gen_way_assert_j
      `IDSCP_ASSERT(TwoRefillsOneWay,
                    !(live[gi] && live[gj] && (line_q[gi][IdxW-1:0] == line_q[gj][IdxW-1:0]) &&
                      (way_q[gi] == way_q[gj])))
    end
  end
  `IDSCP_ASSERT(BeatForFillingMshr, r_valid_i |-> (r_idx_ok && (state_q[r_idx] == MshrFill)))
  `IDSCP_ASSERT(ArGrantOneHot, $onehot0(ar_gnt))
  `IDSCP_ASSERT(WrGrantOneHot, $onehot0(wr_gnt))
  `IDSCP_ASSERT(FillGntNeedsReq, fill_gnt_i |-> fill_req_o)
  `IDSCP_ASSERT(AllocSbWaitValid, alloc_i |-> ((alloc_sb_wait_i & ~sb_valid_i) == '0))
  `IDSCP_ASSERT_KNOWN(ArValidKnown, ar_valid_o)
  `IDSCP_ASSERT_KNOWN_IF(ArKnown, ar_o, ar_valid_o)
  `IDSCP_ASSERT_KNOWN(FillReqKnown, fill_req_o)
  `IDSCP_ASSERT_KNOWN(DoneKnown, done_o)
  `IDSCP_ASSERT_KNOWN(ProbeKnown, pf_probe_o)

endmodule
