// Idaho-SCP load-store unit definitions.
//
// Types and helper functions shared by the modules of the load-store unit only: the wait
// reasons of a replayed hart, the error-event indices of the unit, the states of the MSHRs and
// of the per-hart uncached slots, the eviction protection time and the prefetch depth, and the
// byte-lane helpers used on every path (byte enables, store data replication,
// load alignment with sign extension).
package idscp_lsu_pkg;

  import idscp_cmp_pkg::*;

  // Error-event outputs of idscp_lsu.
  localparam int unsigned LsuNumErr = 5;
  localparam int unsigned LsuErrData = 0;  // data SECDED (ErrSrcDcacheData)
  localparam int unsigned LsuErrTag = 1;  // tag parity (ErrSrcDcacheTag)
  localparam int unsigned LsuErrBus = 2;  // write-through SLVERR/DECERR (ErrSrcBusWrite)
  localparam int unsigned LsuErrStoreBuf = 3;  // store-buffer entry parity (ErrSrcStoreBuf)
  localparam int unsigned LsuErrRefill = 4;  // refill RLAST violation (ErrSrcBusRead)

  // Error-injection inputs of idscp_lsu, in the order of the Inj* indices of idscp_pkg.
  localparam int unsigned LsuNumInj = 3;
  localparam int unsigned LsuInjTag = 0;  // InjDcacheTag
  localparam int unsigned LsuInjData = 1;  // InjDcacheData
  localparam int unsigned LsuInjStoreBuf = 2;  // InjStoreBuf

  localparam int unsigned LineOffW = 5;  // 32-byte lines
  localparam int unsigned LineWords = 8;  // 32-bit words per line
  localparam int unsigned LineBeats = 4;  // 64-bit AXI4 beats per line
  localparam int unsigned CodeW = 39;  // SECDED (39,32) code word
  localparam int unsigned LineAddrW = 32 - LineOffW;
  localparam int unsigned BlockAddrW = 29;  // store-buffer block: address bits 31:3
  localparam int unsigned BlockOffW = 3;  // byte offset within an 8-byte block
  localparam int unsigned PageOffW = 12;  // 4 KB page: a prefetch stream stays within it
  localparam int unsigned PageLineW = PageOffW - LineOffW;  // line index within a page

  // AxSIZE of a 64-bit beat (8 bytes), used by refills and store-buffer writes.
  localparam logic [2:0] AxSize8Bytes = 3'd3;
  // Byte strobes of the lower and upper 32-bit word of an 8-byte block.
  localparam logic [7:0] StrbLowerWord = 8'h0F;
  localparam logic [7:0] StrbUpperWord = 8'hF0;

  // A refilled line is protected from eviction for the hart it woke for at most this long.
  localparam int unsigned ProtectCycles = 64;
  localparam int unsigned ProtectCntW = 7;
  // TCM turn: a turn hart that presents no request to its target for this many cycles in a row
  // (it trapped, was redirected, halted or waits for something else) loses the turn.
  localparam int unsigned TcmTurnTimeout = 64;
  localparam int unsigned TcmTurnCntW = 6;
  // Lines a prefetch may run ahead of the demand line that requested it.
  localparam int unsigned PrefetchDepth = 3;

  // Why a replayed hart waits, and therefore which event pulses its wake.
  typedef enum logic [3:0] {
    WaitNext     = 4'd0,  // wake in the next cycle
    WaitMshr     = 4'd1,  // the named MSHR wrote its line or finished with an error
    WaitRetire   = 4'd2,  // any store-buffer entry retired
    WaitDrain    = 4'd3,  // the hart has no store-buffer entry left
    WaitResource = 4'd4,  // an MSHR became available or a protection ended
    WaitUnc      = 4'd5,  // the hart's uncached slot holds a result or is free
    WaitSweep    = 4'd6,  // the invalidation sweep ended
    WaitFenceI   = 4'd7   // the instruction cache invalidation engine is idle
  } lsu_wait_e;

  // Cycle-1 decision of idscp_lsu_decide: the response, the wait of a replayed hart and the
  // enables of the side effects (MSHR index in two bits: at most four MSHRs).
  typedef struct packed {
    logic        replay;
    logic        fault;
    logic        poison;
    logic [31:0] rdata;
    logic [31:0] rdata_hi;     // LsuSizeDouble loads: the upper word
    logic        hit_load;     // a memory-window hit of a load, LR or AMO completes
    logic        wait_set;
    lsu_wait_e   wait_reason;
    logic [1:0]  wait_mshr;
    logic        st_stbuf;     // the store enters the store buffer
    logic        dc_st_en;     // the store hit loads the cache write register
    logic        ms_alloc;
    logic        ms_way;       // victim way of the allocation
    logic        dc_pf_clear;
    logic        ms_pf_req;
    logic        un_start;
    logic        un_consume;
    logic        resv1_set;
    logic        resv1_clear;
    logic        resv1_write;
    logic        fi_start;
    logic        fi_clear;
    logic        amo_start;
  } lsu_dec_t;

  typedef enum logic [1:0] {
    MshrFree  = 2'd0,  // unused
    MshrAr    = 2'd1,  // read address waiting for the AXI4 port
    MshrFill  = 2'd2,  // beats arriving
    MshrWrite = 2'd3   // line complete, waiting for the cache write port
  } lsu_mshr_state_e;

  typedef enum logic [2:0] {
    UncIdle = 3'd0,  // free
    UncPend = 3'd1,  // access captured, waiting for the AXI4 port or the register bus
    UncWait = 3'd2,  // access sent, waiting for its response
    UncHeld = 3'd3,  // result held for the hart's replay
    UncDrop = 3'd4   // hart cancelled while the access was in flight: drop its response
  } lsu_unc_state_e;

  typedef enum logic [1:0] {
    FenceIIdle = 2'd0,  // no invalidation in progress
    FenceIReq  = 2'd1,  // pulse the request
    FenceIWait = 2'd2   // wait for the instruction cache to finish
  } lsu_fencei_state_e;

  // Byte enables of an access within its 8-byte block (all eight for LsuSizeDouble).
  function automatic logic [7:0] block_be(logic [2:0] offs, lsu_size_e size);
    logic [7:0] be;
    unique case (size)
      LsuSizeByte: be = 8'b0000_0001 << offs;
      LsuSizeHalf: be = 8'b0000_0011 << {offs[2:1], 1'b0};
      LsuSizeWord: be = offs[2] ? StrbUpperWord : StrbLowerWord;
      default:     be = 8'hFF;
    endcase
    return be;
  endfunction

  // Store data lane-aligned in the 8-byte block: both words of an 8-byte store, else the data
  // replicated over the lanes of its word in both words.
  function automatic logic [63:0] block_wdata(logic [31:0] wdata, logic [31:0] wdata_hi,
                                              lsu_size_e size);
    logic [31:0] lanes;
    unique case (size)
      LsuSizeByte: lanes = {4{wdata[7:0]}};
      LsuSizeHalf: lanes = {2{wdata[15:0]}};
      default:     lanes = wdata;
    endcase
    return (size == LsuSizeDouble) ? {wdata_hi, wdata} : {2{lanes}};
  endfunction

  // Byte enables of an access within its 32-bit word.
  function automatic logic [3:0] word_be(logic [1:0] offs, lsu_size_e size);
    logic [3:0] be;
    unique case (size)
      LsuSizeByte: be = 4'b0001 << offs;
      LsuSizeHalf: be = offs[1] ? 4'b1100 : 4'b0011;
      default:     be = 4'b1111;
    endcase
    return be;
  endfunction

  // Store data aligned to bit 0, replicated over the byte lanes of a 32-bit word.
  function automatic logic [31:0] word_wdata(logic [31:0] wdata, lsu_size_e size);
    logic [31:0] lanes;
    unique case (size)
      LsuSizeByte: lanes = {4{wdata[7:0]}};
      LsuSizeHalf: lanes = {2{wdata[15:0]}};
      default:     lanes = wdata;
    endcase
    return lanes;
  endfunction

  // Load result from the 32-bit word holding it: shift down, then zero- or sign-extend.
  function automatic logic [31:0] load_align(logic [31:0] word, logic [1:0] offs, lsu_size_e size,
                                             logic sign_ext);
    logic [31:0] shifted;
    logic [31:0] result;
    shifted = word >> {offs, 3'b000};
    unique case (size)
      LsuSizeByte: result = {{24{sign_ext & shifted[7]}}, shifted[7:0]};
      LsuSizeHalf: result = {{16{sign_ext & shifted[15]}}, shifted[15:0]};
      default:     result = shifted;
    endcase
    return result;
  endfunction

endpackage
