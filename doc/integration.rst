Integration guide
=================

This page is for the SoC integrator: the top-level ports of ``idscp_top``, its parameter, the
clocks and resets, the AXI4 ID assignment and the outputs toward the SoC.

Parameter
---------

==========  ============  =====================================================================
name        type          meaning
==========  ============  =====================================================================
Config      int unsigned  0 = server-main (default), 1 = bringup-min. Any other value fails
                          elaboration. All sizes derive from ``idscp_cfg_pkg::get_cfg(Config)``.
==========  ============  =====================================================================

============================  ===============  ===============
configuration field           server-main      bringup-min
============================  ===============  ===============
compute harts                 4                2
ITCM / DTCM                   64 KB / 128 KB   4 KB / 4 KB
control-core private window   32 KB            1 KB
instruction cache             16 KB, 2-way     1 KB, direct
data cache                    16 KB, 2-way     1 KB, direct
cache line                    32 bytes         32 bytes
gshare / BTB / RAS            512 / 32 / 4     128 / 8 / 4
fetch buffer per hart         2                2
context transfer queue        16 words         4 words
MSHRs / store buffer          4 / 8            2 / 8
error record banks            8                2
interrupt sources             64               16
AXI4 outstanding              8                8
============================  ===============  ===============

Instantiation template::

  idscp_top #(
    .Config (idscp_cfg_pkg::CfgServerMain)
  ) u_idscp (
    .clk_core_i        (clk_400m),
    .rst_core_ni       (rst_core_n),
    .clk_aon_i         (clk_100m_aon),
    .rst_aon_ni        (rst_aon_n),
    .test_mode_i       (dft_test_mode),
    .scan_en_i         (dft_scan_en),
    .boot_addr_i       (32'h0000_0000),
    .ctrl_fetch_en_i   (scp_fetch_en),
    .m_axi_awid_o      (scp_m_awid),
    // ... remaining m_axi_*, s_axi_*, apb_* ports by name ...
    .irq_src_i         (scp_irq_sources),
    .err_uncorrectable_o (scp_err_uc),
    .err_fatal_o       (scp_err_fatal),
    .sys_reset_req_o   (scp_sys_reset_req)
  );

Ports
-----

Clocks, resets and DFT
~~~~~~~~~~~~~~~~~~~~~~

===================  =====  =========================================================================
port                 dir    description
===================  =====  =========================================================================
clk_core_i           in     core clock, 400 MHz
rst_core_ni          in     core reset, active low, asynchronous assertion; released inside through
                            a reset synchronizer
clk_aon_i            in     always-on clock, 100 MHz, asynchronous to clk_core_i
rst_aon_ni           in     always-on reset, active low; keep it independent of rst_core_ni so the
                            watchdog survives a core reset; it may be asserted alone (a watchdog
                            register access in flight is then answered with err)
test_mode_i          in     DFT test mode: reset synchronizers pass the reset input through, clock
                            gates are forced open
scan_en_i            in     DFT scan enable (reserved for scan insertion; static 0 in function)
===================  =====  =========================================================================

Boot
~~~~

===================  =====  =========================================================================
port                 dir    description
===================  =====  =========================================================================
boot_addr_i[31:0]    in     control-core boot address (in the ITCM); static after reset
ctrl_fetch_en_i      in     the control core starts fetching once this is high (synchronized
                            inside); hold it low while the TCMs are boot-loaded over s_axi
===================  =====  =========================================================================

AXI4 manager (m_axi, clk_core domain)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

64-bit data, 40-bit addresses, 6-bit IDs. One read-channel user bit comes from the SoC:
``m_axi_ruser_i[0]`` (``RUserPoison``) marks a read beat whose data the SoC knows to be
uncorrectable; the requesting hart takes the same precise access fault as for a TCM poison,
and the AXI4 manager logs an ``ErrSrcBusRead`` record (syndrome bit 2). Tie it to 0 where the
SoC has no poison. Signals follow the AMBA
AXI4 names with the prefix ``m_axi_`` and the suffix ``_o``/``_i``: awid, awaddr, awlen,
awsize, awburst, awlock, awcache, awprot, awqos, awvalid, awready; wdata, wstrb, wlast,
wvalid, wready; bid, bresp, bvalid, bready; arid, araddr, arlen, arsize, arburst, arlock,
arcache, arprot, arqos, arvalid, arready; rid, rdata, rresp, rlast, rvalid, rready, ruser.

ID assignment (ID bits 5:3 the class, 2:0 the index):

=====  ======================================  =========================
class  client                                  index
=====  ======================================  =========================
0      control core, uncached                  0
1      instruction cache line refill           compute hart
2      data cache line refill                  MSHR
3      store buffer (write-through)            compute hart (write order per hart)
4      compute hart, uncached                  compute hart
5      debug module system bus access          0
=====  ======================================  =========================

At most 8 transactions are outstanding. Responses for different IDs may return in any order.
The manager never issues exclusive accesses (AxLOCK = 0). When a compute hart is restarted, its
outstanding transactions are orphaned: their responses are still accepted and dropped, and
their IDs are not reused for that hart until the last response has returned, so a late
response never reaches the restarted hart.

AXI4 subordinate (s_axi, clk_core domain)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

32-bit data, 32-bit addresses, 4-bit IDs; the same signal names with the prefix ``s_axi_``.
It reaches the ITCM, the DTCM and the peripheral registers at the addresses of
:doc:`architecture`; anything else answers DECERR. Firewall: the ITCM and the control core's
private DTCM window refuse a non-secure access (AxPROT[1] = 1) at any time, and, once the
control core has set ``SUB_LOCK`` after boot (cleared only by reset), also every write and every
unprivileged read; refusals answer SLVERR and are logged (``ErrSrcSubordinate``). Boot-load
with AxPROT = 0.

APB debug port (apb, clk_core domain)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

APB4: apb_psel_i, apb_penable_i, apb_pwrite_i, apb_paddr_i[11:0], apb_pwdata_i[31:0],
apb_pstrb_i[3:0], apb_pprot_i[2:0], apb_prdata_o[31:0], apb_pready_o, apb_pslverr_o. The debug
module's register map is in :doc:`registers` ("Debug port registers"); a reserved address or a
write with PSTRB zero answers PSLVERR.

Interrupts and errors
~~~~~~~~~~~~~~~~~~~~~

======================  =====  ===================================================================
port                    dir    description
======================  =====  ===================================================================
irq_src_i[N-1:0]        in     external interrupt sources, N = 64 (server-main) or 16
                               (bringup-min); asynchronous, synchronized inside
err_uncorrectable_o     out    level from a flop: a record of severity uncorrectable is held by
                               the error management unit (to the SoC aggregator); falls when
                               firmware clears the last such record
err_fatal_o             out    level from a flop: a fatal record is held (the watchdog's first
                               stage is reported as fatal)
sys_reset_req_o         out    clk_aon domain: the watchdog's second stage asks for system reset
======================  =====  ===================================================================

Interrupt routing inside the complex: the interrupt controller has one context per hart
(context 0 the control core, context 1 + *h* compute hart *h*) and drives each hart's machine
external, timer and software lines; the error management unit and the watchdog drive the
control core's firmware-first line (cause 16); the context transfer queue drives each compute
hart's hand-over line (cause 17).

Reset sequence
--------------

1. Assert both resets; release ``rst_aon_ni`` and ``rst_core_ni`` (in any order).
2. With ``ctrl_fetch_en_i`` low, boot-load the ITCM and DTCM over ``s_axi``.
3. Raise ``ctrl_fetch_en_i``: the control core fetches from ``boot_addr_i``.
4. The control core firmware sets the AXI windows and releases compute harts through the hart
   run controller (``HART_BOOT_PC``, then ``HART_CTRL``).
5. When boot is done the control core sets ``SUB_LOCK``; from then on the subordinate can no
   longer write the ITCM or the private DTCM window.

Clock constraints
-----------------

``syn/idscp.sdc`` declares both clocks, makes them asynchronous to each other, and puts input and
output delays on every port. The only paths between the domains pass through the synchronizer
cells (``idscp_sync_2ff``, ``idscp_pulse_sync``, ``idscp_cdc_handshake``, ``idscp_rst_sync``,
``idscp_rst_sync_tmr``); the SDC's clock-domain-crossing section bounds their data paths with
max-delay constraints.
