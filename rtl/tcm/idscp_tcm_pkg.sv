// Idaho-SCP TCM subsystem definitions.
//
// Indices of the requester ports inside the TCM subsystem (also their priority order in the
// banks' arbiters) and of its error-event outputs, the scrubber's wait bound, the reservation
// time-out, the response target encoding and the states of the banks' sweep engines. The top
// level sizes the error-event connection with TcmNumErr.
package idscp_tcm_pkg;

  // Requester ports of idscp_tcm, in bank arbitration order (fixed group first).
  localparam int unsigned TcmNumPorts = 5;
  localparam int unsigned TcmPortCtrlD = 0;  // control-core data
  localparam int unsigned TcmPortCtrlIf = 1;  // control-core fetch
  localparam int unsigned TcmPortSub = 2;  // AXI4 subordinate
  localparam int unsigned TcmPortCmpD = 3;  // compute data (load-store unit)
  localparam int unsigned TcmPortCmpIf = 4;  // compute fetch (instruction cache bypass)

  // Error-event outputs (err_o index).
  localparam int unsigned TcmNumErr = 6;
  localparam int unsigned TcmErrItcm = 0;  // ITCM SECDED result
  localparam int unsigned TcmErrDtcm0 = 1;  // DTCM bank 0 SECDED result
  localparam int unsigned TcmErrDtcm1 = 2;  // DTCM bank 1 SECDED result
  localparam int unsigned TcmErrFwCmpD = 3;  // firewall violation on cmp_d
  localparam int unsigned TcmErrFwCmpIf = 4;  // firewall violation on cmp_if
  localparam int unsigned TcmErrVoter = 5;  // new voter disagreements of the triplicated state

  // Triplicated registers of a bank (its mismatch_o bits): pipeline control, sweep state.
  localparam int unsigned TcmBankMmW = 2;

  // Background scrubber: denied cycles after which its read goes before every requester. The
  // syndrome field of an uncorrectable event that reports an upset of a bank's held request or
  // pending-write state rather than a RAM word.
  localparam int unsigned TcmScrubMaxWait = 16;
  // Cycles in a row without a request after which a compute requester's reservation of a bank
  // is released (the load-store unit passes its TCM turn after as many idle cycles).
  localparam int unsigned TcmRsvTimeout = 64;
  localparam logic [7:0] TcmSynHeldState = 8'hFF;

  // Target of an accepted request, kept for its response.
  typedef enum logic [2:0] {
    TcmTgtNone     = 3'd0,  // answered with err, no bank
    TcmTgtItcm     = 3'd1,
    TcmTgtDtcm0    = 3'd2,
    TcmTgtDtcm1    = 3'd3,
    TcmTgtDtcmPair = 3'd4   // compute 8-byte block access: both DTCM banks
  } tcm_tgt_e;

  // State of a bank's sweep engine (idscp_tcm_sweep).
  typedef enum logic {
    ZeroFill = 1'b0,  // after reset: one zero word written per cycle, no request granted
    Serving  = 1'b1   // every word written: requests granted, the counter free for the scrubber
  } tcm_sweep_state_e;

endpackage
