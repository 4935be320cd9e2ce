// Load-store unit cycle-1 decision.
//
// Combinational decision for the request in the request stage (cycle 1), from registered state
// and the tag compare only: the response (replay, fault, poison, load data), the wait of a
// replayed hart (reason and MSHR), and the enables of the side effects registered at the end of
// the cycle (store-buffer write, cache store write, MSHR allocation with its victim way,
// prefetch stream request, uncached start and consume, reservation updates, FENCE.I start and
// done clear, AMO start). Priority per region: cancelled hart, FENCE/FENCE.I, then the TCM
// response; the held uncached result, busy slot, store drain; for the memory window the sweep,
// the AMO and same-set fill hazards, a pending refill fault, then hit, merge into an MSHR,
// allocation or a wait for resources. The only register is the round-robin victim bit,
// advanced at every demand allocation.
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
    input logic [31:0] un_rdata_i,
    input logic un_err_i,
    input logic un_poison_i,
    // Data cache lookup and hazards
    input logic sweep_busy_i,
    input logic amo_busy_i,  // an AMO between its read and its write
    input logic fill_prev_hit_i,  // a line of this set was written in cycle 0
    input logic dc_hit_i,
    input logic [Ways-1:0] dc_way_valid_i,
    input logic [31:0] dc_rdata_i,
    input logic dc_ecc_single_i,
    input logic dc_ecc_double_i,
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
    // Response
    output logic rsp_replay_o,
    output logic rsp_fault_o,
    output logic rsp_poison_o,
    output logic [31:0] rsp_rdata_o,
    // Wait of a replayed hart
    output logic wait_set_o,
    output lsu_wait_e wait_reason_o,
    output logic [MshrIdxW-1:0] wait_mshr_o,
    // Side effects, registered at the end of the cycle by their owners
    output logic st_stbuf_o,  // the store enters the store buffer
    output logic dc_st_en_o,  // the store hit writes the cache
    output logic ms_alloc_o,
    output logic ms_way_o,  // victim way of the allocation
    output logic dc_pf_clear_o,
    output logic ms_pf_req_o,
    output logic un_start_o,
    output logic un_consume_o,
    output logic resv1_set_o,
    output logic resv1_clear_o,
    output logic resv1_write_o,
    output logic fi_start_o,
    output logic fi_clear_o,
    output logic amo_start_o,
    output logic amo_start_nowr_o  // AMO on a corrected word: no cache write
);

  `include "idscp_assert.svh"

  `IDSCP_PARAM_CHECK(gen_ways_check, (Ways == 1) || (Ways == 2),
                     "idscp_lsu_decide: DcacheWays must be 1 or 2")

  logic [Ways-1:0] victim_cand;
  logic [Ways-1:0] victim_inval;
  logic            victim_ok;
  logic            victim_way;
  logic            rr_way_q;
  logic            pf_allowed;
  logic [    31:0] tcm_word;

  assign tcm_word   = rq_i.addr[2] ? tcm_rsp_i.rdata[63:32] : tcm_rsp_i.rdata[31:0];
  // A prefetch stream does not leave the 4 KB page.
  assign pf_allowed = (rq_i.addr[PageOffW-1:LineOffW] != '1);

  // The hart, AMO operation, store data and privilege go to the owners of the side effects.
  logic unused_rq;
  assign unused_rq = ^{rq_i.hart, rq_i.amo, rq_i.wdata, rq_i.wdata_hi, rq_i.priv_m};

  // Victim way: an invalid (or parity-failing) way first, else the round-robin way; ways that
  // another refill of this set targets and protected ways are excluded.
  always_comb begin
    victim_cand  = ~(ms_excl_way_i | prot_excl_way_i);
    victim_inval = victim_cand & ~dc_way_valid_i;
    victim_ok    = |victim_cand;
    if (Ways == 1) begin
      victim_way = 1'b0;
    end else if (|victim_inval) begin
      victim_way = !victim_inval[0];
    end else if (victim_cand[(Ways==2)?rr_way_q : 1'b0]) begin
      victim_way = rr_way_q;
    end else begin
      victim_way = !victim_cand[0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rr_way_q <= 1'b0;
    end else if (ms_alloc_o) begin
      rr_way_q <= !rr_way_q;
    end
  end

  always_comb begin
    rsp_replay_o     = 1'b0;
    rsp_fault_o      = 1'b0;
    rsp_poison_o     = 1'b0;
    rsp_rdata_o      = '0;
    wait_set_o       = 1'b0;
    wait_reason_o    = WaitNext;
    wait_mshr_o      = '0;
    st_stbuf_o       = 1'b0;
    dc_st_en_o       = 1'b0;
    ms_alloc_o       = 1'b0;
    ms_way_o         = victim_way;
    dc_pf_clear_o    = 1'b0;
    ms_pf_req_o      = 1'b0;
    un_start_o       = 1'b0;
    un_consume_o     = 1'b0;
    resv1_set_o      = 1'b0;
    resv1_clear_o    = 1'b0;
    resv1_write_o    = 1'b0;
    fi_start_o       = 1'b0;
    fi_clear_o       = 1'b0;
    amo_start_o      = 1'b0;
    amo_start_nowr_o = 1'b0;
    if (rq_valid_i) begin
      if (rq_cancel_i) begin
        // Cancelled hart: no side effect and no wake.
        rsp_replay_o = 1'b1;
      end else if (rq_i.op == LsuFence) begin
        if (drain_pend_i) begin
          rsp_replay_o  = 1'b1;
          wait_set_o    = 1'b1;
          wait_reason_o = WaitDrain;
        end
      end else if (rq_i.op == LsuFenceI) begin
        rsp_replay_o = 1'b1;
        wait_set_o   = 1'b1;
        if (drain_pend_i) begin
          wait_reason_o = WaitDrain;
        end else if (fi_done_i) begin
          rsp_replay_o = 1'b0;
          wait_set_o   = 1'b0;
          fi_clear_o   = 1'b1;
        end else begin
          fi_start_o    = fi_idle_i;
          wait_reason_o = WaitFenceI;
        end
      end else begin
        unique case (rq_region_i)
          // TCM: the response of the request sent in cycle 0.
          RegionItcm, RegionDtcm: begin
            if ((rq_i.op == LsuLr || rq_i.op == LsuSc || rq_i.op == LsuAmo) &&
                (rq_region_i != RegionDtcm)) begin
              rsp_fault_o = 1'b1;
            end else if ((rq_i.op == LsuSc) && rq_resv_hazard_i) begin
              rsp_replay_o  = 1'b1;
              wait_set_o    = 1'b1;
              wait_reason_o = WaitNext;
            end else if ((rq_i.op == LsuSc) && !rq_resv_ok_i) begin
              // A failing SC makes no access (no TCM request, no firewall check).
              rsp_rdata_o = 32'd1;
            end else if (!rq_tcm_gnt_i) begin
              rsp_replay_o  = 1'b1;
              wait_set_o    = 1'b1;
              wait_reason_o = WaitNext;
            end else begin
              rsp_fault_o = tcm_rsp_i.err || tcm_rsp_i.poison;
              rsp_poison_o = tcm_rsp_i.poison && !tcm_rsp_i.err;
              rsp_rdata_o = (rq_i.op == LsuSc) ? 32'd0 :
                  load_align(tcm_word, rq_i.addr[1:0], rq_i.size, rq_i.sign_ext);
              resv1_set_o = (rq_i.op == LsuLr) && !rsp_fault_o;
            end
          end
          // Device window and peripherals: once per access, result held for the replay.
          RegionPeriph, RegionDev: begin
            if (rq_i.op == LsuLr || rq_i.op == LsuSc || rq_i.op == LsuAmo) begin
              rsp_fault_o = 1'b1;
            end else if (un_held_match_i) begin
              un_consume_o = 1'b1;
              rsp_fault_o = un_err_i || un_poison_i;
              rsp_poison_o = un_poison_i && !un_err_i;
              rsp_rdata_o = (rq_i.op == LsuStore) ? '0 :
                  load_align(un_rdata_i, rq_i.addr[1:0], rq_i.size, rq_i.sign_ext);
            end else if (un_busy_i) begin
              rsp_replay_o  = 1'b1;
              wait_set_o    = 1'b1;
              wait_reason_o = WaitUnc;
            end else if (drain_pend_i) begin
              // Earlier stores of the hart reach the SoC first.
              rsp_replay_o  = 1'b1;
              wait_set_o    = 1'b1;
              wait_reason_o = WaitDrain;
            end else begin
              un_start_o    = 1'b1;
              rsp_replay_o  = 1'b1;
              wait_set_o    = 1'b1;
              wait_reason_o = WaitUnc;
            end
          end
          // Memory window: the data cache.
          RegionMem: begin
            if (sweep_busy_i) begin
              rsp_replay_o  = 1'b1;
              wait_set_o    = 1'b1;
              wait_reason_o = WaitSweep;
            end else if (amo_busy_i || fill_prev_hit_i) begin
              // An AMO between its read and its write, or a tag read that missed a line
              // written in the same cycle.
              rsp_replay_o  = 1'b1;
              wait_set_o    = 1'b1;
              wait_reason_o = WaitNext;
            end else if (fault_pend_i &&
                         (rq_i.op == LsuLoad || rq_i.op == LsuLr || rq_i.op == LsuAmo)) begin
              // The refill this access waited for failed: precise access fault, with poison
              // when the SoC marked the data poisoned.
              rsp_fault_o  = 1'b1;
              rsp_poison_o = fault_poison_i;
            end else if (rq_i.op == LsuLoad || rq_i.op == LsuLr || rq_i.op == LsuAmo) begin
              if (dc_hit_i) begin
                if (dc_ecc_double_i) begin
                  // The line is clean (write-through, and a refill waits for the buffered stores
                  // of its line): it is invalidated at the end of this cycle and the replay
                  // refetches it from memory.
                  rsp_replay_o  = 1'b1;
                  wait_set_o    = 1'b1;
                  wait_reason_o = WaitNext;
                end else if ((rq_i.op == LsuAmo) && (!sb_free_i || ms_write_pend_i)) begin
                  rsp_replay_o  = 1'b1;
                  wait_set_o    = 1'b1;
                  wait_reason_o = sb_free_i ? WaitNext : WaitRetire;
                end else begin
                  rsp_rdata_o = load_align(dc_rdata_i, rq_i.addr[1:0], rq_i.size, rq_i.sign_ext);
                  resv1_set_o = (rq_i.op == LsuLr);
                  amo_start_o = (rq_i.op == LsuAmo);
                  amo_start_nowr_o = dc_ecc_single_i;
                  resv1_write_o = (rq_i.op == LsuAmo);
                  // First use of a prefetched line: the stream runs on.
                  dc_pf_clear_o = dc_pf_bit_i;
                  ms_pf_req_o = dc_pf_bit_i && pf_allowed;
                end
              end else begin
                rsp_replay_o = 1'b1;
                wait_set_o   = 1'b1;
                if (ms_lk_match_i) begin
                  // Secondary miss (or a line being prefetched): wait for the same refill;
                  // the hart's prefetch stream continues past it.
                  wait_reason_o = WaitMshr;
                  wait_mshr_o   = ms_lk_idx_i;
                  ms_pf_req_o   = pf_allowed;
                end else if (victim_ok && ms_avail_i) begin
                  // Buffered stores of this line reach memory before the refill reads it: the
                  // MSHR holds its AR until they retire, and later stores wait for the MSHR.
                  // Allocating at once bounds the wait even while other harts keep storing.
                  ms_alloc_o    = 1'b1;
                  ms_pf_req_o   = pf_allowed;
                  wait_reason_o = WaitMshr;
                  wait_mshr_o   = ms_alloc_idx_i;
                end else begin
                  wait_reason_o = WaitResource;
                end
              end
            end else begin
              // Store or SC.
              if ((rq_i.op == LsuSc) && !resv_ok_i) begin
                rsp_rdata_o   = 32'd1;
                resv1_clear_o = 1'b1;
              end else if (ms_lk_match_i) begin
                rsp_replay_o  = 1'b1;
                wait_set_o    = 1'b1;
                wait_reason_o = WaitMshr;
                wait_mshr_o   = ms_lk_idx_i;
              end else if (dc_hit_i && ms_write_pend_i) begin
                // A refill waits for the cache write port: let it have the next cycle.
                rsp_replay_o  = 1'b1;
                wait_set_o    = 1'b1;
                wait_reason_o = WaitNext;
              end else if (!sb_can_accept_i) begin
                rsp_replay_o  = 1'b1;
                wait_set_o    = 1'b1;
                wait_reason_o = WaitRetire;
              end else begin
                st_stbuf_o    = 1'b1;
                dc_st_en_o    = dc_hit_i && !dc_ecc_single_i && !dc_ecc_double_i;
                resv1_write_o = 1'b1;
                resv1_clear_o = (rq_i.op == LsuSc);
              end
            end
          end
          // Unmapped.
          default: begin
            rsp_fault_o = 1'b1;
          end
        endcase
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
  `IDSCP_ASSERT(ReplayXorFault, rq_valid_i |-> !(rsp_replay_o && rsp_fault_o))
  `IDSCP_ASSERT(PoisonIsFault, rq_valid_i |-> (!rsp_poison_o || rsp_fault_o))
  `IDSCP_ASSERT(WaitOnlyOnReplay, wait_set_o |-> rsp_replay_o)
  `IDSCP_ASSERT(AllocOnlyOnReplay, ms_alloc_o |-> (rsp_replay_o && ms_avail_i && victim_ok))
  `IDSCP_ASSERT_KNOWN_IF(RspKnown, {rsp_replay_o, rsp_fault_o, rsp_poison_o}, rq_valid_i)
  `IDSCP_ASSERT_KNOWN(EnablesKnown, {wait_set_o, st_stbuf_o, dc_st_en_o, ms_alloc_o, un_start_o,
                                     amo_start_o})

endmodule
