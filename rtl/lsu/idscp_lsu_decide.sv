// Load-store unit cycle-1 decision.
//
// Combinational decision for the request in the request stage (cycle 1), from registered state
// and the tag compare only (never from the SECDED decode of the data words, which only reaches
// the load data and, through idscp_lsu_resp, the late double-error replay): the response
// (replay, fault, poison, load data), the wait of a replayed hart (reason and MSHR), and the
// enables of the side effects registered at the end of the cycle (store-buffer write, cache
// store write, MSHR allocation with its victim way, prefetch stream request, uncached start and
// consume, reservation updates, FENCE.I start and done clear, AMO start). Priority: a
// cancelled hart or a discarded request (the previous response to the hart replayed, faulted
// or completed a FENCE.I), FENCE/FENCE.I, then per region: the TCM response; the held uncached
// result, busy slot, store drain, the hart's halt (no uncached start); for the memory window
// the sweep, the AMO, same-set fill and scrubber-slot hazards, a pending refill or ECC fault,
// then hit, merge into an MSHR, allocation or a wait for resources. Victim: an invalid way,
// else the set's LRU way. No registers.
module idscp_lsu_decide
  import idscp_pkg::*;
  import idscp_cmp_pkg::*;
  import idscp_lsu_pkg::*;
#(
    parameter idscp_cfg_pkg::idscp_cfg_t Cfg = idscp_cfg_pkg::ServerMain,
    // Derived, do not override
    parameter int unsigned Ways = Cfg.DcacheWays,
    parameter int unsigned NumMshr = Cfg.NumMshr,
    parameter int unsigned MshrIdxW = (NumMshr > 1) ? $clog2(NumMshr) : 1
) (
    input logic clk_i,
    input logic rst_ni,
    // Request stage
    input logic rq_valid_i,
    input lsu_req_t rq_i,
    input idscp_region_e rq_region_i,
    input logic rq_cancel_i,  // the hart is cancelled (or its number is out of range)
    input logic rq_discard_i,  // the previous response to the hart replayed, faulted or
                               // completed a FENCE.I (registered)
    input logic rq_tcm_gnt_i,  // the TCM took the request in cycle 0
    input logic rq_resv_ok_i,  // DTCM SC: sent with a valid reservation
    input logic rq_resv_hazard_i,  // DTCM SC: held back behind the hart's LR or SC
    // State of the request's hart
    input logic drain_pend_i,  // the hart has store-buffer entries
    input logic resv_ok_i,  // its reservation is valid and matches the word
    input logic fault_pend_i,  // its refill of this line failed
    input logic fault_poison_i,  // that failure was RUSER poison
    input logic fi_done_i,  // its FENCE.I invalidation is complete
    input logic fi_idle_i,  // the FENCE.I engine is free
    // TCM response
    input idscp_tcm_rsp_t tcm_rsp_i,
    // Uncached slot of the hart
    input logic un_held_match_i,
    input logic un_busy_i,
    input logic un_hold_i,  // the hart halts: no uncached access may start
    input logic [31:0] un_rdata_i,
    input logic [31:0] un_rdata_hi_i,
    input logic un_err_i,
    input logic un_poison_i,
    // Data cache lookup and hazards
    input logic sweep_busy_i,
    input logic amo_busy_i,  // an AMO between its read and its write
    input logic fill_prev_hit_i,  // a line of this set was written in cycle 0
    input logic scr_slot_i,  // the scrubber's urgent read took the arrays in cycle 0
    input logic dc_hit_i,
    input logic [Ways-1:0] dc_way_valid_i,
    input logic [31:0] dc_rdata_i,
    input logic [31:0] dc_rdata_hi_i,
    input logic dc_lru_way_i,  // LRU way of the set
    input logic dc_pf_bit_i,  // the hit line was prefetched and not yet used
    // MSHRs, eviction protection and store buffer
    input logic ms_lk_match_i,
    input logic [MshrIdxW-1:0] ms_lk_idx_i,
    input logic [Ways-1:0] ms_excl_way_i,
    input logic ms_avail_i,
    input logic ms_write_pend_i,
    input logic [MshrIdxW-1:0] ms_alloc_idx_i,
    input logic [Ways-1:0] prot_excl_way_i,
    input logic sb_free_i,
    input logic sb_can_accept_i,
    // Response, wait and side-effect enables
    output lsu_dec_t dec_o
);

  `include "idscp_assert.svh"

  `IDSCP_PARAM_CHECK(gen_ways_check, (Ways == 1) || (Ways == 2),
                     "idscp_lsu_decide: DcacheWays must be 1 or 2")

  logic [Ways-1:0] victim_cand;
  logic [Ways-1:0] victim_inval;
  logic            victim_ok;
  logic            victim_way;
  logic            pf_allowed;
  logic [    31:0] tcm_word;
  logic            rq_double;

  assign tcm_word   = rq_i.addr[2] ? tcm_rsp_i.rdata[63:32] : tcm_rsp_i.rdata[31:0];
  assign rq_double  = (rq_i.size == LsuSizeDouble);
  // A prefetch stream does not leave the 4 KB page.
  assign pf_allowed = (rq_i.addr[PageOffW-1:LineOffW] != '1);

  // The hart, AMO operation, store data and privilege go to the owners of the side effects.
  logic unused_rq;
  assign unused_rq = ^{rq_i.hart, rq_i.amo, rq_i.wdata, rq_i.wdata_hi, rq_i.priv_m, rq_i.reissue};

  // Victim way: an invalid (or parity-failing) way first, else the LRU way; ways that another
  // refill of this set targets and protected ways are excluded.
  always_comb begin
    victim_cand  = ~(ms_excl_way_i | prot_excl_way_i);
    victim_inval = victim_cand & ~dc_way_valid_i;
    victim_ok    = |victim_cand;
    if (Ways == 1) begin
      victim_way = 1'b0;
    end else if (|victim_inval) begin
      victim_way = !victim_inval[0];
    end else if (victim_cand[(Ways==2)?dc_lru_way_i : 1'b0]) begin
      victim_way = dc_lru_way_i;
    end else begin
      victim_way = !victim_cand[0];
    end
  end

  // The module keeps no state.
  logic unused_clk;
  assign unused_clk = ^{clk_i, rst_ni};

  always_comb begin
    dec_o.replay      = 1'b0;
    dec_o.fault       = 1'b0;
    dec_o.poison      = 1'b0;
    dec_o.rdata       = '0;
    dec_o.rdata_hi    = '0;
    dec_o.hit_load    = 1'b0;
    dec_o.wait_set    = 1'b0;
    dec_o.wait_reason = WaitNext;
    dec_o.wait_mshr   = '0;
    dec_o.st_stbuf    = 1'b0;
    dec_o.dc_st_en    = 1'b0;
    dec_o.ms_alloc    = 1'b0;
    dec_o.ms_way      = victim_way;
    dec_o.dc_pf_clear = 1'b0;
    dec_o.ms_pf_req   = 1'b0;
    dec_o.un_start    = 1'b0;
    dec_o.un_consume  = 1'b0;
    dec_o.resv1_set   = 1'b0;
    dec_o.resv1_clear = 1'b0;
    dec_o.resv1_write = 1'b0;
    dec_o.fi_start    = 1'b0;
    dec_o.fi_clear    = 1'b0;
    dec_o.amo_start   = 1'b0;
    if (rq_valid_i) begin
      if (rq_cancel_i || rq_discard_i) begin
        // Cancelled hart, or a request the pipeline flushes: no side effect and no wake.
        dec_o.replay = 1'b1;
      end else if (rq_i.op == LsuFence) begin
        if (drain_pend_i) begin
          dec_o.replay  = 1'b1;
          dec_o.wait_set    = 1'b1;
          dec_o.wait_reason = WaitDrain;
        end
      end else if (rq_i.op == LsuFenceI) begin
        dec_o.replay   = 1'b1;
        dec_o.wait_set = 1'b1;
        if (drain_pend_i) begin
          dec_o.wait_reason = WaitDrain;
        end else if (fi_done_i) begin
          dec_o.replay   = 1'b0;
          dec_o.wait_set = 1'b0;
          dec_o.fi_clear = 1'b1;
        end else begin
          dec_o.fi_start    = fi_idle_i;
          dec_o.wait_reason = WaitFenceI;
        end
      end else begin
        unique case (rq_region_i)
          // TCM: the response of the request sent in cycle 0.
          RegionItcm, RegionDtcm: begin
            if ((rq_i.op == LsuLr || rq_i.op == LsuSc || rq_i.op == LsuAmo) &&
                (rq_region_i != RegionDtcm)) begin
              dec_o.fault = 1'b1;
            end else if ((rq_i.op == LsuSc) && rq_resv_hazard_i) begin
              dec_o.replay  = 1'b1;
              dec_o.wait_set    = 1'b1;
              dec_o.wait_reason = WaitNext;
            end else if ((rq_i.op == LsuSc) && !rq_resv_ok_i) begin
              // A failing SC makes no access (no TCM request, no firewall check).
              dec_o.rdata = 32'd1;
            end else if (!rq_tcm_gnt_i) begin
              dec_o.replay  = 1'b1;
              dec_o.wait_set    = 1'b1;
              dec_o.wait_reason = WaitNext;
            end else begin
              dec_o.fault = tcm_rsp_i.err || tcm_rsp_i.poison;
              dec_o.poison = tcm_rsp_i.poison && !tcm_rsp_i.err;
              dec_o.rdata = (rq_i.op == LsuSc) ? 32'd0 :
                  load_align(tcm_word, rq_i.addr[1:0], rq_i.size, rq_i.sign_ext);
              // An 8-byte access (ITCM word, DTCM block of both banks): both words at once.
              dec_o.rdata_hi = tcm_rsp_i.rdata[63:32];
              dec_o.resv1_set = (rq_i.op == LsuLr) && !dec_o.fault;
            end
          end
          // Device window and peripherals: once per access, result held for the replay.
          RegionPeriph, RegionDev: begin
            if (rq_i.op == LsuLr || rq_i.op == LsuSc || rq_i.op == LsuAmo) begin
              dec_o.fault = 1'b1;
            end else if (rq_double && (rq_region_i == RegionPeriph)) begin
              // The register bus is 32 bits wide: an 8-byte access performs nothing.
              dec_o.fault = 1'b1;
            end else if (un_held_match_i) begin
              dec_o.un_consume = 1'b1;
              dec_o.fault = un_err_i || un_poison_i;
              dec_o.poison = un_poison_i && !un_err_i;
              dec_o.rdata = (rq_i.op == LsuStore) ? '0 :
                  load_align(un_rdata_i, rq_i.addr[1:0], rq_i.size, rq_i.sign_ext);
              dec_o.rdata_hi = (rq_i.op == LsuStore) ? '0 : un_rdata_hi_i;
            end else if (un_busy_i) begin
              dec_o.replay  = 1'b1;
              dec_o.wait_set    = 1'b1;
              dec_o.wait_reason = WaitUnc;
            end else if (drain_pend_i) begin
              // Earlier stores of the hart reach the SoC first.
              dec_o.replay  = 1'b1;
              dec_o.wait_set    = 1'b1;
              dec_o.wait_reason = WaitDrain;
            end else if (un_hold_i) begin
              // The hart halts before this instruction: the access is not performed, so that
              // the debugger may resume the hart anywhere (the instruction did not execute).
              dec_o.replay  = 1'b1;
              dec_o.wait_set    = 1'b1;
              dec_o.wait_reason = WaitNext;
            end else begin
              dec_o.un_start    = 1'b1;
              dec_o.replay  = 1'b1;
              dec_o.wait_set    = 1'b1;
              dec_o.wait_reason = WaitUnc;
            end
          end
          // Memory window: the data cache.
          RegionMem: begin
            if (sweep_busy_i) begin
              dec_o.replay  = 1'b1;
              dec_o.wait_set    = 1'b1;
              dec_o.wait_reason = WaitSweep;
            end else if (amo_busy_i || fill_prev_hit_i || scr_slot_i) begin
              // An AMO between its read and its write, a tag read that missed a line written
              // in the same cycle, or no tag read (the scrubber's urgent slot).
              dec_o.replay  = 1'b1;
              dec_o.wait_set    = 1'b1;
              dec_o.wait_reason = WaitNext;
            end else if (fault_pend_i &&
                         (rq_i.op == LsuLoad || rq_i.op == LsuLr || rq_i.op == LsuAmo)) begin
              // The refill this access waited for failed: precise access fault, with poison
              // when the SoC marked the data poisoned.
              dec_o.fault  = 1'b1;
              dec_o.poison = fault_poison_i;
            end else if (rq_i.op == LsuLoad || rq_i.op == LsuLr || rq_i.op == LsuAmo) begin
              if (dc_hit_i) begin
                if ((rq_i.op == LsuAmo) && (!sb_free_i || ms_write_pend_i)) begin
                  dec_o.replay  = 1'b1;
                  dec_o.wait_set    = 1'b1;
                  dec_o.wait_reason = sb_free_i ? WaitNext : WaitRetire;
                end else begin
                  // A double-bit error in the word(s) replays (idscp_lsu_resp), which also
                  // cancels the reservation set, the AMO start and the reservation write.
                  dec_o.hit_load = 1'b1;
                  dec_o.rdata = load_align(dc_rdata_i, rq_i.addr[1:0], rq_i.size, rq_i.sign_ext);
                  dec_o.rdata_hi = dc_rdata_hi_i;
                  dec_o.resv1_set = (rq_i.op == LsuLr);
                  dec_o.amo_start = (rq_i.op == LsuAmo);
                  dec_o.resv1_write = (rq_i.op == LsuAmo);
                  // First use of a prefetched line: the stream runs on.
                  dec_o.dc_pf_clear = dc_pf_bit_i;
                  dec_o.ms_pf_req = dc_pf_bit_i && pf_allowed;
                end
              end else begin
                dec_o.replay   = 1'b1;
                dec_o.wait_set = 1'b1;
                if (ms_lk_match_i) begin
                  // Secondary miss (or a line being prefetched): wait for the same refill;
                  // the hart's prefetch stream continues past it.
                  dec_o.wait_reason = WaitMshr;
                  dec_o.wait_mshr   = 2'(ms_lk_idx_i);
                  dec_o.ms_pf_req   = pf_allowed;
                end else if (victim_ok && ms_avail_i) begin
                  // Buffered stores of this line reach memory before the refill reads it: the
                  // MSHR holds its AR until they retire, and later stores wait for the MSHR.
                  // Allocating at once bounds the wait even while other harts keep storing.
                  dec_o.ms_alloc    = 1'b1;
                  dec_o.ms_pf_req   = pf_allowed;
                  dec_o.wait_reason = WaitMshr;
                  dec_o.wait_mshr   = 2'(ms_alloc_idx_i);
                end else begin
                  dec_o.wait_reason = WaitResource;
                end
              end
            end else begin
              // Store or SC.
              if ((rq_i.op == LsuSc) && !resv_ok_i) begin
                dec_o.rdata = 32'd1;
                dec_o.resv1_clear = 1'b1;
              end else if (ms_lk_match_i) begin
                dec_o.replay  = 1'b1;
                dec_o.wait_set    = 1'b1;
                dec_o.wait_reason = WaitMshr;
                dec_o.wait_mshr   = 2'(ms_lk_idx_i);
              end else if (dc_hit_i && ms_write_pend_i) begin
                // A refill waits for the cache write port: let it have the next cycle.
                dec_o.replay  = 1'b1;
                dec_o.wait_set    = 1'b1;
                dec_o.wait_reason = WaitNext;
              end else if (!sb_can_accept_i) begin
                dec_o.replay  = 1'b1;
                dec_o.wait_set    = 1'b1;
                dec_o.wait_reason = WaitRetire;
              end else begin
                // A store hit loads the cache write register; the data cache drops it there when
                // the touched words have an ECC error (after the decode, into a register).
                dec_o.st_stbuf    = 1'b1;
                dec_o.dc_st_en    = dc_hit_i;
                dec_o.resv1_write = 1'b1;
                dec_o.resv1_clear = (rq_i.op == LsuSc);
              end
            end
          end
          // Unmapped.
          default: begin
            dec_o.fault = 1'b1;
          end
        endcase
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
  `IDSCP_ASSERT(ReplayXorFault, rq_valid_i |-> !(dec_o.replay && dec_o.fault))
  `IDSCP_ASSERT(PoisonIsFault, rq_valid_i |-> (!dec_o.poison || dec_o.fault))
  `IDSCP_ASSERT(WaitOnlyOnReplay, dec_o.wait_set |-> dec_o.replay)
  `IDSCP_ASSERT(AllocOnlyOnReplay, dec_o.ms_alloc |-> (dec_o.replay && ms_avail_i && victim_ok))
  `IDSCP_ASSERT_KNOWN_IF(RspKnown, {dec_o.replay, dec_o.fault, dec_o.poison}, rq_valid_i)
  `IDSCP_ASSERT_KNOWN(EnablesKnown, {dec_o.wait_set, dec_o.st_stbuf, dec_o.dc_st_en,
                                     dec_o.ms_alloc, dec_o.un_start, dec_o.amo_start})

endmodule
