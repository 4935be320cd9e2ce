// Idaho-SCP AXI4 manager definitions.
//
// Error-port indices of idscp_axi_mgr, the client port of each ID class, the requester named in
// an error record for each ID class, and the hart-address windows. Used by the AXI4 manager
// modules only.
package idscp_axi_mgr_pkg;

  import idscp_pkg::*;
  import idscp_axi_pkg::*;

  localparam int unsigned AxiMgrNumErr = 2;
  localparam int unsigned AxiMgrErrRead = 0;  // ErrSrcBusRead
  localparam int unsigned AxiMgrErrWrite = 1;  // ErrSrcBusWrite

  // Client ports at the top level.
  localparam int unsigned ClientCtrl = 0;  // control core, uncached
  localparam int unsigned ClientIcache = 1;  // instruction cache refills
  localparam int unsigned ClientLsu = 2;  // load-store unit
  localparam int unsigned ClientDebug = 3;  // debug module system bus access
  localparam int unsigned ClientNone = 8;  // no client: the response is dropped

  // Client port that owns an ID class.
  function automatic int unsigned class_client(axi_id_class_e id_class);
    int unsigned client;
    unique case (id_class)
      IdClassCtrlUncached:                                      client = ClientCtrl;
      IdClassIcacheRefill:                                      client = ClientIcache;
      IdClassDcacheRefill, IdClassStoreBuf, IdClassCmpUncached: client = ClientLsu;
      IdClassDebug:                                             client = ClientDebug;
      default:                                                  client = ClientNone;
    endcase
    return client;
  endfunction

  // Requester of an error record: the hart from the ID index for the per-hart classes (the
  // store buffer writes with the ID index of the hart whose store it carries).
  function automatic idscp_src_t id_requester(axi_mgr_id_t id);
    idscp_src_t src;
    src.hart = id.index[HartIdW-1:0];
    unique case (id.class_)
      IdClassCtrlUncached:                                      src.kind = SrcCtrl;
      IdClassIcacheRefill, IdClassCmpUncached, IdClassStoreBuf: src.kind = SrcHart;
      IdClassDebug:                                             src.kind = SrcDebug;
      default:                                                  src.kind = SrcCache;
    endcase
    if (src.kind != SrcHart) begin
      src.hart = '0;
    end
    return src;
  endfunction

  // Hart-address windows: device window 0x4000_0000 - 0x7FFF_FFFF, memory window
  // 0x8000_0000 - 0xFFFF_FFFF. Anything else, or an address with bits 39:32 set, is unmapped.
  // addr_hi: address bits 39:30.
  function automatic logic addr_mapped(logic [MgrAddrW-1:30] addr_hi);
    return (addr_hi[MgrAddrW-1:32] == '0) && (addr_hi[31] || (addr_hi[31:30] == 2'b01));
  endfunction

  // addr_lo: address bits 31:0 of a mapped address.
  function automatic logic [MgrAddrW-1:0] addr_window(logic [31:0] addr_lo, idscp_win_cfg_t win);
    logic [MgrAddrW-1:0] soc_addr;
    if (addr_lo[31]) begin
      soc_addr = {win.mem_base, addr_lo[30:0]};
    end else begin
      soc_addr = {win.dev_base, addr_lo[29:0]};
    end
    return soc_addr;
  endfunction

endpackage
