// Idaho-SCP AXI4 subordinate definitions.
//
// The target of a burst, the W-stream alignment states of the write engine, and the single-beat
// request that the subordinate's read and write engines hand to the shared TCM and register
// ports (idscp_axi_sub).
package idscp_axi_sub_pkg;

  // Where the beats of a burst go.
  typedef enum logic [1:0] {
    SubTgtTcm = 2'd0,  // ITCM or DTCM, through the TCM subsystem's sub port
    SubTgtReg = 2'd1,  // peripheral region, through the register bus
    SubTgtErr = 2'd2   // unmapped or malformed: answered by the subordinate itself
  } sub_tgt_e;

  // Alignment of the W beats with the write burst in progress (idscp_axi_sub_wr).
  typedef enum logic [1:0] {
    WSyncAligned = 2'd0,  // each beat takes the next W beat; WLAST expected on the last one
    WSyncSkip    = 2'd1,  // WLAST came early: the burst's remaining beats take no W beat
    WSyncDrain   = 2'd2   // WLAST missing on the last beat: W beats discarded up to WLAST
  } sub_wsync_e;

  // One beat, laid out for the 64-bit TCM lane; the register port takes the half that addr[2]
  // selects.
  typedef struct packed {
    logic [31:0] addr;   // byte address of the beat
    logic        we;
    logic [7:0]  be;     // byte enables in the 64-bit lane
    logic [63:0] wdata;  // write data in the 64-bit lane
  } sub_beat_t;

  // Depths of the channel FIFOs.
  localparam int unsigned SubAxDepth = 2;  // AW and AR
  localparam int unsigned SubWDepth = 2;
  localparam int unsigned SubBDepth = 2;
  localparam int unsigned SubRDepth = 4;

endpackage
