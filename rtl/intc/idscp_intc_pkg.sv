// Interrupt controller definitions: widths of source indices, priorities and contexts, the
// size of a best-source group, and the candidate of the best-source selection.
package idscp_intc_pkg;

  localparam int unsigned IntcMaxSrc = 64;
  localparam int unsigned IntcSrcIdxW = 6;  // source index, as in CLAIM.ID
  localparam int unsigned IntcPrioW = 3;  // priority 0 (never) to 7
  localparam int unsigned IntcMaxCtx = 5;  // contexts in the register layout
  localparam int unsigned IntcCtxIdxW = 3;
  localparam int unsigned IntcGroupSize = 8;  // sources reduced by the first selection stage

  // A candidate of the selection: priority 0 stands for no candidate, since an eligible source
  // has a priority above the threshold and therefore at least 1.
  typedef struct packed {
    logic [IntcPrioW-1:0]   prio;
    logic [IntcSrcIdxW-1:0] idx;
  } intc_cand_t;

  // The better of two candidates; a is the one of lower index and wins a tie.
  function automatic intc_cand_t intc_better(intc_cand_t a, intc_cand_t b);
    return (b.prio > a.prio) ? b : a;
  endfunction

  // Result of the selection for one context, registered.
  typedef struct packed {
    logic                   valid;
    logic [IntcSrcIdxW-1:0] idx;
  } intc_best_t;

  // Timer and software-interrupt registers written through idscp_intc_timer's write port.
  typedef enum logic [2:0] {
    IntcTmrMtimeLo = 3'd0,
    IntcTmrMtimeHi = 3'd1,
    IntcTmrCmpLo   = 3'd2,
    IntcTmrCmpHi   = 3'd3,
    IntcTmrMsip    = 3'd4
  } intc_tmr_reg_e;

endpackage
