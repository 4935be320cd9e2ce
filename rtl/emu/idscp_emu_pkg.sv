// Idaho-SCP error management unit definitions.
//
// The correctable-error counter groups and the source-to-group map, the record kept of an
// event (in the input holds, the allocation winner and the record banks), the severity used for
// allocation and the widths of the counters. The unit does not depend on which unit drives
// which input: priority comes from the severity and a round robin among the inputs.
package idscp_emu_pkg;

  import idscp_pkg::*;

  localparam int unsigned MaxErrIn = 48;  // event inputs, upper limit of NumErrIn
  localparam int unsigned MaxBanks = 8;  // record banks, upper limit of ErrBanks
  localparam int unsigned NumGroups = 8;  // correctable-error counters
  localparam int unsigned GroupW = 3;
  localparam int unsigned CountW = 16;  // counter, threshold and overflow-count width
  localparam int unsigned IncW = 6;  // correctable events of one group in one cycle (0 to 48)
  localparam int unsigned NumSev = 3;  // severities, indexed by the idscp_err_sev_e value

  localparam logic [CountW-1:0] CountMax = '1;

  // Correctable-error counter groups (CORR_COUNT / CORR_THRESH index).
  typedef enum logic [GroupW-1:0] {
    GrpItcm      = 3'd0,
    GrpDtcm      = 3'd1,
    GrpIcache    = 3'd2,
    GrpDcache    = 3'd3,
    GrpRegfile   = 3'd4,
    GrpCtrlVoter = 3'd5,
    GrpCtqVoter  = 3'd6,
    GrpOther     = 3'd7   // predictor, store buffer, scrubber and any other source
  } emu_group_e;

  // What the unit keeps of an event: 60 bits.
  typedef struct packed {
    idscp_err_src_e       src;
    idscp_err_sev_e       sev;
    logic [PhysAddrW-1:0] addr;
    logic [7:0]           syndrome;
    idscp_src_t           requester;
  } emu_rec_t;

  function automatic emu_group_e group_of(idscp_err_src_e src);
    emu_group_e grp;
    unique case (src)
      ErrSrcItcm:       grp = GrpItcm;
      ErrSrcDtcm:       grp = GrpDtcm;
      ErrSrcIcacheTag:  grp = GrpIcache;
      ErrSrcIcacheData: grp = GrpIcache;
      ErrSrcDcacheTag:  grp = GrpDcache;
      ErrSrcDcacheData: grp = GrpDcache;
      ErrSrcRegfile:    grp = GrpRegfile;
      ErrSrcCtrlVoter:  grp = GrpCtrlVoter;
      ErrSrcCtqVoter:   grp = GrpCtqVoter;
      default:          grp = GrpOther;
    endcase
    return grp;
  endfunction

  // The undefined severity encoding is treated (and recorded) as fatal, so that a faulty
  // reporter errs on the side of raising the SoC output.
  function automatic idscp_err_sev_e sev_of(idscp_err_sev_e sev);
    return (sev == SevCorrectable || sev == SevUncorrectable) ? sev : SevFatal;
  endfunction

endpackage
