// Instruction cache internal definitions.
//
// Line geometry shared by the cache's submodules, the refill engine and ITCM entry states. The
// cache's external interfaces use idscp_cmp_pkg, idscp_pkg and idscp_axi_pkg.
package idscp_icache_pkg;

  localparam int unsigned LineOffW = 5;  // 32-byte lines
  localparam int unsigned WordSelW = 2;  // 8-byte word within a line
  localparam int unsigned BeatsPerLine = 4;  // 64-bit AXI4 beats per line
  localparam int unsigned DataParW = 2;  // data parity bits per 64-bit word (per 32 bits)
  localparam int unsigned DataRamW = 64 + DataParW;  // a data word with its parity (injection)
  localparam int unsigned LineParW = BeatsPerLine * DataParW;  // data parity bits of a line

  // Error-event ports of idscp_icache.
  localparam int unsigned IcacheNumErr = 3;
  localparam int unsigned IcacheErrTag = 0;  // ErrSrcIcacheTag, tag parity
  localparam int unsigned IcacheErrData = 1;  // ErrSrcIcacheData, data parity
  localparam int unsigned IcacheErrRefill = 2;  // ErrSrcBusRead, refill burst length violation

  // Error-injection inputs of idscp_icache, in the order of the Inj* indices of idscp_pkg.
  localparam int unsigned IcacheNumInj = 2;
  localparam int unsigned IcacheInjTag = 0;  // InjIcacheTag
  localparam int unsigned IcacheInjData = 1;  // InjIcacheData

  // Syndrome bits of an IcacheErrRefill event.
  localparam int unsigned RefillSynShort = 0;  // RLAST before the fourth beat
  localparam int unsigned RefillSynLong = 1;  // no RLAST on the fourth beat

  // Refill engine (one per hart).
  typedef enum logic [2:0] {
    RfIdle  = 3'd0,  // free
    RfInval = 3'd1,  // write the victim's tag invalid
    RfAddr  = 3'd2,  // waiting for the AXI4 read address register
    RfData  = 3'd3,  // receiving the four data beats
    RfValid = 3'd4,  // write the tag valid
    RfDone  = 3'd5   // one cycle in which the set still counts as busy
  } rf_state_e;

  // ITCM fetch entry (one per hart, idscp_icache_itcm).
  typedef enum logic [1:0] {
    ItIdle  = 2'd0,  // nothing held
    ItWait  = 2'd1,  // a fetch not served: its read waits for the TCM port
    ItFill  = 2'd2,  // the TCM took the read in the last cycle: the data come in this one
    ItReady = 2'd3   // the data are held for the hart's next fetch of the word
  } itcm_state_e;

endpackage
