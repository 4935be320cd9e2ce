// Watchdog definitions: the register selects, the request and response words that cross
// between clk_core and clk_aon through the handshake cells, and the syndrome codes of the
// access events. Offsets and fields come from idscp_reg_pkg (the register map).
package idscp_wdt_pkg;

  localparam logic [31:0] WdtKickKey = 32'h4B49_434B;

  // Register performed in the always-on domain.
  typedef enum logic [2:0] {
    WdtRegCtrl      = 3'd0,
    WdtRegTimeout   = 3'd1,
    WdtRegSecond    = 3'd2,
    WdtRegWindow    = 3'd3,
    WdtRegKick      = 3'd4,
    WdtRegStatus    = 3'd5,
    WdtRegCount     = 3'd6,
    WdtRegHeartbeat = 3'd7
  } wdt_reg_e;

  // Access-event syndromes (bits 3:0; bit 6 marks an access event). Codes 1 to 3 and 7 are
  // decided in the core domain (rights check, always-on side unavailable), codes 4 to 6 by the
  // always-on domain.
  typedef enum logic [3:0] {
    WdtLogNone         = 4'd0,
    WdtLogKickRefused  = 4'd1,  // KICK: requester not the control core, bad key or bytes
    WdtLogBeatRefused  = 4'd2,  // HEARTBEAT: requester not the hart that owns it
    WdtLogOtherRefused = 4'd3,  // other register: requester not allowed, read-only, unmapped
    WdtLogLocked       = 4'd4,  // configuration write while CTRL.LOCK
    WdtLogStage1       = 4'd5,  // CTRL write while STATUS.STAGE1
    WdtLogEarlyKick    = 4'd6,  // kick before the window opened (CTRL.WIN_EN)
    WdtLogNoAnswer     = 4'd7   // always-on side in reset or not answering: not performed,
                                // or performed with its answer lost
  } wdt_log_e;

  // Core cycles the register interface waits for the always-on side (an answer, or the request
  // handshake's return to idle) before it gives up: about three times the longest wait at the
  // specified 4:1 clock ratio.
  localparam int unsigned WdtAonTimeout = 64;
  localparam int unsigned WdtAonTimeoutW = $clog2(WdtAonTimeout);

  localparam logic [7:0] WdtSyndAccess = 8'h40;
  localparam logic [7:0] WdtSyndStage1 = 8'h80;

  // Request from the core-domain register interface to the always-on registers.
  typedef struct packed {
    wdt_reg_e    sel;
    logic        we;
    logic [1:0]  hart;   // heartbeat index
    logic [3:0]  be;
    logic [31:0] wdata;
  } wdt_aon_req_t;

  // Response from the always-on registers.
  typedef struct packed {
    logic        err;
    wdt_log_e    log;
    logic [31:0] rdata;
  } wdt_aon_rsp_t;

  localparam int unsigned WdtAonReqW = $bits(wdt_aon_req_t);
  localparam int unsigned WdtAonRspW = $bits(wdt_aon_rsp_t);

  // System stage.
  typedef enum logic [1:0] {
    WdtStOff     = 2'd0,  // CTRL.EN clear: counter held
    WdtStFirst   = 2'd1,  // counting TIMEOUT
    WdtStSecond  = 2'd2,  // counting SECOND_STAGE
    WdtStExpired = 2'd3   // second stage over
  } wdt_state_e;

endpackage
