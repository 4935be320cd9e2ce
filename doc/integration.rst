Integration guide
=================

This page is for the SoC integrator: everything needed to instantiate, constrain, connect,
reset and boot ``idscp_top``. The unit pages refine it; the register map is :doc:`registers`;
software is :doc:`programming`.

Parameter and configurations
----------------------------

==========  ============  =====================================================================
name        type          meaning
==========  ============  =====================================================================
Config      int unsigned  0 = server-main (default), 1 = bringup-min. Any other value fails
                          elaboration. All sizes derive from ``idscp_cfg_pkg::get_cfg(Config)``.
NumIrqSrc   localparam    ``Cfg.NumIrqSrc``: width of ``irq_src_i``
NumHarts    localparam    ``Cfg.NumHarts``: width of ``hart_halted_o`` and ``hart_sleeping_o``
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
TCM zero fill after reset     16,384 cycles    512 cycles
============================  ===============  ===============

File list: ``rtl/idscp.f`` (``+incdir+`` for ``rtl/common``, then the packages, common cells and
units). For synthesis, replace ``rtl/common/ram.f`` by ``syn/ram/ram.f`` (the asap7 RAM
wrappers; ``syn/flist.py --swap`` does it); simulation uses the behavioural RAM models of
``rtl/common``.

Instantiation templates
-----------------------

server-main (``irq_src_i`` 64 bits, four compute harts)::

  idscp_top #(
      .Config(idscp_cfg_pkg::CfgServerMain)
  ) u_idscp (
      // Clocks, resets, DFT
      .clk_core_i         (clk_400m),
      .rst_core_ni        (scp_rst_core_n),
      .clk_aon_i          (clk_100m_aon),
      .rst_aon_ni         (scp_rst_aon_n),
      .test_mode_i        (dft_test_mode),
      .scan_en_i          (1'b0),
      .mtime_tick_i       (aon_tick_1mhz),      // clk_aon pulse, one per microsecond
      // Boot straps
      .boot_addr_i        (32'h0000_0000),
      .ctrl_fetch_en_i    (scp_fetch_en),
      // AXI4 manager: m_axi_aw*, m_axi_w*, m_axi_b*, m_axi_ar*, m_axi_r* by name
      .m_axi_awid_o       (scp_m_awid),         // [5:0]
      // ...
      .m_axi_ruser_i      (scp_m_ruser_poison), // tie 1'b0 without poison
      .m_axi_rready_o     (scp_m_rready),
      // AXI4 subordinate: s_axi_* by name
      .s_axi_awid_i       (scp_s_awid),         // [3:0]
      // ...
      .s_axi_rready_i     (scp_s_rready),
      // APB4 debug port and debug enable
      .apb_psel_i         (dap_psel_scp),
      // ... apb_penable_i, apb_pwrite_i, apb_paddr_i[11:0], apb_pwdata_i, apb_pstrb_i,
      //     apb_pprot_i, apb_prdata_o, apb_pready_o, apb_pslverr_o
      .dbg_en_i           (lcs_debug_enable),
      // Interrupt sources and error outputs
      .irq_src_i          (scp_irq_sources),    // [63:0]
      .err_uncorrectable_o(scp_err_uc),
      .err_fatal_o        (scp_err_fatal),
      .sys_reset_req_o    (scp_sys_reset_req),  // clk_aon domain
      // SoC status
      .doorbell_o         (scp_doorbell),
      .ctrl_halted_o      (scp_ctrl_halted),
      .ctrl_sleeping_o    (scp_ctrl_wfi),
      .hart_halted_o      (scp_hart_halted),    // [3:0]
      .hart_sleeping_o    (scp_hart_wfi)        // [3:0]
  );

bringup-min is the same with ``.Config(idscp_cfg_pkg::CfgBringupMin)``, ``irq_src_i[15:0]`` and
``hart_halted_o[1:0]``, ``hart_sleeping_o[1:0]``; every other port has the same width.

Ports
-----

Column "domain": the clock the port is timed against (``syn/idscp.sdc`` puts an input or output
delay of 30 % of that clock's period on it) or "async" for an input that is synchronized
inside. Column "reset": the value of an output while ``rst_core_ni`` (or ``rst_aon_ni`` for the
``clk_aon`` outputs) is asserted and until the first transfer. Every output comes from flops
(a register, or a FIFO's state for the ready outputs); the unit pages give the details.

Clocks, resets, DFT, timebase
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

=================  ===  ========  ======  ===================================================
port               dir  domain    reset   timing and meaning
=================  ===  ========  ======  ===================================================
clk_core_i         in   -         -       core clock, 400 MHz at the slow corner of asap7
rst_core_ni        in   async     -       core reset, active low, asserted asynchronously,
                                          released inside through two triplicated reset
                                          synchronizers (the debug module's, then the
                                          complex's); hold it for at least two clk_core edges
clk_aon_i          in   -         -       always-on clock, 100 MHz, asynchronous to clk_core_i
rst_aon_ni         in   async     -       always-on reset, active low; independent of
                                          rst_core_ni (see `Resets`_)
test_mode_i        in   static    -       DFT: every reset synchronizer passes its reset
                                          input through, NDMRESET is ignored; 0 in function
scan_en_i          in   static    -       reserved for scan insertion (no scan chain is
                                          built, see `Not built`_); tie 0
mtime_tick_i       in   clk_aon   -       timebase: a one-clk_aon-cycle pulse per tick from
                                          the always-on side, at a constant rate (for example
                                          1 MHz); mtime counts ticks when system control's
                                          TIMEBASE_CTRL.SEL is 1 (`Timebase`_); tie 0 if unused
=================  ===  ========  ======  ===================================================

Boot straps
~~~~~~~~~~~

=================  ===  ========  ======  ===================================================
port               dir  domain    reset   timing and meaning
=================  ===  ========  ======  ===================================================
boot_addr_i[31:0]  in   static    -       control-core boot address (in the ITCM); stable
                                          from before the release of rst_core_ni
ctrl_fetch_en_i    in   async     -       the control core starts fetching two to three
                                          clk_core edges after this is high (synchronized);
                                          hold it low while the TCMs are boot-loaded
=================  ===  ========  ======  ===================================================

AXI4 manager (m_axi, clk_core)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

64-bit data, 40-bit addresses (``MgrAddrW``), 6-bit IDs (``MgrIdW``), one RUSER bit. Signals
follow the AMBA AXI4 names with the prefix ``m_axi_`` and the suffix ``_o``/``_i``: awid, awaddr,
awlen, awsize, awburst, awlock, awcache, awprot, awqos, awvalid, awready; wdata, wstrb, wlast,
wvalid, wready; bid, bresp, bvalid, bready; arid, araddr, arlen, arsize, arburst, arlock,
arcache, arprot, arqos, arvalid, arready; rid, rdata, rresp, rlast, rvalid, ruser, rready.
Outputs are flops; ``*valid_o`` reset to 0, ``bready_o`` and ``rready_o`` may be high from
reset. Inputs are sampled at the clk_core edge. The port is reset by ``rst_core_ni`` only, not
by ``NDMRESET`` (`AXI4 ports across NDMRESET`_).

Properties:

* IDs: bits 5:3 the class, 2:0 the index (table below). Responses of different IDs may return
  in any order; responses of one ID in request order (AXI4).
* At most 8 transactions outstanding (reads and writes together).
* Bursts: INCR only. Cache line refills are 4-beat INCR bursts of 8 bytes (32-byte lines,
  aligned); uncached accesses and the store buffer's write-through are single beats of 1, 2,
  4 or 8 bytes with the strobes of the bytes. No burst crosses a 4 KB boundary.
* ``awlock`` / ``arlock`` are always 0: the complex issues no exclusive access (its LR/SC and
  AMOs are performed in the DTCM or in the data cache, never as AXI4 exclusives; see the
  load-store unit page).
* ``awcache`` / ``arcache``: 0b0000 (Device Non-bufferable) for the compute harts' uncached
  accesses and every device-window access; 0b0011 (Normal Non-cacheable Bufferable) for the
  control core's and the debugger's memory-window accesses; 0b1111 (Write-back, read and write
  allocate) for cache refills and the store buffer. ``awprot`` / ``arprot``: the control core's
  accesses 001 with machine privilege and 000 with user privilege (user mode, or machine mode
  under ``mstatus.MPRV`` with MPP = U); the debug module's 001; the compute core's unprivileged
  and non-secure, 110 for instruction refills and 010 for its data accesses (the AXI4 manager
  page, "AxPROT"). ``awqos`` / ``arqos``: 0.
* ``m_axi_ruser_i[0]`` (``RUserPoison``) marks a read beat whose data the SoC knows to be
  uncorrectable: the requesting hart takes a precise access fault and the manager logs an
  ``ErrSrcBusRead`` record (syndrome bit 2). Tie it to 0 where the SoC has no poison.
* SLVERR and DECERR are logged (``ErrSrcBusRead``, ``ErrSrcBusWrite``); a read error is a
  precise access fault on the hart, a write error an imprecise record.
* When a compute hart is restarted, its outstanding transactions are orphaned: their responses
  are still accepted and dropped, and their IDs are not reused for that hart until the last
  response has returned. ``NDMRESET`` orphans every outstanding transaction in the manager
  itself (`AXI4 ports across NDMRESET`_).
* A response that matches no outstanding transaction (an ID never issued, or one response too
  many) is accepted, dropped and logged: one ``ErrSrcBusRead`` record per R beat, one
  ``ErrSrcBusWrite`` record per B.

=====  ======================================  =========================
class  client                                  index
=====  ======================================  =========================
0      control core, uncached                  0
1      instruction cache line refill           compute hart
2      data cache line refill                  MSHR
3      store buffer (write-through)            compute hart
4      compute hart, uncached                  compute hart
5      debug module system bus access          0
=====  ======================================  =========================

Address mapping: hart addresses 0x4000_0000 to 0x7FFF_FFFF (device window, 1 GB) and
0x8000_0000 to 0xFFFF_FFFF (memory window, 2 GB) leave on m_axi with the window base of system
control (``DEV_WIN_BASE`` * 1 GB, ``MEM_WIN_BASE`` * 2 GB) in address bits 39:30 and 39:31.

AXI4 subordinate (s_axi, clk_core)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

32-bit data, 32-bit addresses, 4-bit IDs; the same signal names with the prefix ``s_axi_``
(no user signals). Outputs are flops (``bvalid_o`` and ``rvalid_o`` reset to 0). The ready
outputs are the channel FIFOs' not-full flags, held low by flops: all three are low while
``rst_core_ni`` is asserted; ``wready_o`` may first be high after the third or fourth clk_core
edge after its release, ``awready_o`` and ``arready_o`` once the whole complex has left reset,
after the sixth or seventh edge (and while ``NDMRESET`` holds the complex, they are low,
`AXI4 ports across NDMRESET`_). A transfer is taken at the first edge at which its valid and
its ready are both high: a W beat at the fourth edge after the release at the earliest, an
address at the seventh; a valid raised earlier waits. Properties:

* Reaches the ITCM, the DTCM and the peripheral registers at their hart addresses
  (:doc:`architecture`, "Memory map"); any other start address answers DECERR.
* Bursts: INCR, WRAP and FIXED, sizes 1, 2 and 4 bytes, AXI4 lengths; an INCR burst may not
  cross a 4 KB boundary or a region boundary (SLVERR). Accepted and not yet answered at a
  time: at most four write bursts (two in the AW FIFO, two holding a B entry: in the write
  engine or answered in the B FIFO); read bursts: two in the AR FIFO, one in the read engine
  and those whose beats all wait in the four-beat R FIFO (up to seven single-beat reads while
  ``rready_i`` is low). Each direction serves its bursts in order, so responses come back in
  request order.
* ``lock`` (exclusive) is not supported: an exclusive access is performed as a normal one and
  answered OKAY, which tells the manager the exclusive failed.
* Firewall: the ITCM and the control core's private DTCM window refuse a non-secure access
  (AxPROT[1] = 1) at any time, and, once the control core has set ``SUB_LOCK`` after boot
  (cleared only by a reset of the complex), every write and every unprivileged read there;
  refusals answer SLVERR and are logged (``ErrSrcSubordinate``). Boot-load with AxPROT = 0.
* During the TCM zero fill after reset (`TCM initialization`_) a TCM access waits: the
  subordinate accepts its address and data as its FIFOs allow and answers once the fill ends.
* Boot image: the TCM contents are written at their hart addresses, any burst shape; the
  programmer's guide, section "Boot image", gives the format the project's tools produce.

APB4 debug port (apb, clk_core) and debug enable
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

==================  ===  ========  ======  ===================================================
port                dir  domain    reset   timing and meaning
==================  ===  ========  ======  ===================================================
apb_psel_i          in   clk_core  -       APB4 (AMBA APB protocol, version 2.0)
apb_penable_i       in   clk_core  -
apb_pwrite_i        in   clk_core  -
apb_paddr_i[11:0]   in   clk_core  -       byte offset; bits 1:0 ignored
apb_pwdata_i[31:0]  in   clk_core  -
apb_pstrb_i[3:0]    in   clk_core  -       PSTRB 0 on a write is refused (PSLVERR)
apb_pprot_i[2:0]    in   clk_core  -       ignored
apb_prdata_o[31:0]  out  clk_core  0       valid with pready for a read, 0 otherwise
apb_pready_o        out  clk_core  0       one wait state: high in the second access cycle
apb_pslverr_o       out  clk_core  0       with pready: refused access
dbg_en_i            in   async     -       debug enable (SoC life cycle or authentication);
                                           synchronized by two clk_core flops; 0: every APB
                                           access answers PSLVERR and no hart can be halted
                                           (the debug module page, "Debug enable")
==================  ===  ========  ======  ===================================================

The APB port is in the ``clk_core`` domain. A debug access port in another clock domain
reaches it through an APB asynchronous bridge (an APB-to-APB clock-domain crossing bridge of
the SoC's interconnect library, or a synchronous APB bridge where the DAP's APB runs on a clock
derived from and synchronous to ``clk_core``). The register map is :doc:`registers`, section
"Debug port registers (APB)".

Interrupts, errors and SoC status
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

======================  ===  ========  ======  ==============================================
port                    dir  domain    reset   timing and meaning
======================  ===  ========  ======  ==============================================
irq_src_i[N-1:0]        in   async     -       external sources, N = 64 (server-main) or 16
                                               (bringup-min); level or rising edge per
                                               source (``TRIGGER_LO/HI``); synchronized by
                                               two flops, so an edge source's pulse must last
                                               at least two clk_core periods
err_uncorrectable_o     out  clk_core  0       level from a flop: an uncorrectable record is
                                               held by the error management unit; falls when
                                               firmware clears the last such record
err_fatal_o             out  clk_core  0       level from a flop: a fatal record is held (the
                                               watchdog's first-stage expiry is fatal)
sys_reset_req_o         out  clk_aon   0       level from a clk_aon flop: the watchdog's
                                               second stage asks for the system reset; held
                                               until rst_aon_ni
doorbell_o              out  clk_core  0       flop: system control ``DOORBELL.RING``, set and
                                               cleared by register writes (the control core,
                                               or the SoC through s_axi); one cycle after the
                                               write's acceptance
ctrl_halted_o           out  clk_core  0       flop: the control core is halted in debug mode;
                                               one cycle after the core's state
ctrl_sleeping_o         out  clk_core  0       flop: the control core waits in WFI
hart_halted_o[H-1:0]    out  clk_core  0       flop per compute hart: halted (debug mode or a
                                               register parity stop), H = ``NumHarts``
hart_sleeping_o[H-1:0]  out  clk_core  0       flop per compute hart: waiting in WFI
======================  ===  ========  ======  ==============================================

The status outputs are single flops, so the SoC can synchronize each into its own domain with a
two-flop synchronizer; they are levels (a short halt or sleep can be missed by a slow sampler).

Interrupt routing inside the complex: the interrupt controller has one context per hart
(context 0 the control core, context 1 + *h* compute hart *h*) and drives each hart's machine
external, timer and software lines; the error management unit and the watchdog drive the
control core's firmware-first line (cause 16); the context transfer queue drives each compute
hart's hand-over line (cause 17).

Resets
------

Three resets act on the complex:

================  ================================================================================
reset             what it clears
================  ================================================================================
``rst_core_ni``   everything in the ``clk_core`` domain: the debug module (all its registers,
                  pending halts), the control and compute cores, caches, TCMs (refilled with
                  zero), AXI4 ports, crossbar, every register block, and the watchdog's register
                  interface. Not the watchdog's always-on counters, configuration and status.
                  Every AXI4 transaction in flight is abandoned: the SoC resets its side of
                  ``m_axi`` and ``s_axi`` with it (AXI4: no transfer across a shared reset).
``NDMRESET``      (``DBG_CTRL`` of the debug module) the same as ``rst_core_ni`` except the debug
                  module and the AXI4 ports' logic: the debug module's registers, triggers and
                  pending halts (``HALT_ON_RESET``) stay; the ports finish or orphan the SoC's
                  transactions in flight (`AXI4 ports across NDMRESET`_).
``rst_aon_ni``    the watchdog's always-on side: counters, ``CTRL`` (including ``EN``, ``RST_EN``
                  and ``LOCK``, which are set-only), ``TIMEOUT``, ``SECOND_STAGE``, ``WINDOW``,
                  ``STATUS``, and ``sys_reset_req_o``. A register access of the core in flight is
                  answered with err (code 7).
================  ================================================================================

The watchdog across a core-only reset (``rst_core_ni`` or ``NDMRESET`` with ``rst_aon_ni``
high): it keeps counting. A first stage already expired stays expired (``STATUS.STAGE1``); if
the system stage was enabled, the rebooted control core must kick it within ``TIMEOUT`` (or
within ``SECOND_STAGE`` if the first stage has expired) or the second stage requests the system
reset. Per-hart monitoring continues for the harts of ``CTRL.HART_EN``: after the core reset
every compute hart is held in reset, so their heartbeats stop; the firmware reconfigures the
monitoring (``HART_EN`` can only be changed while ``LOCK`` is clear) or restarts the harts
before their counters expire. ``sys_reset_req_o`` is the SoC's signal to reset the whole die;
the SoC asserts ``rst_core_ni`` and ``rst_aon_ni`` in response.

Each reset may assert at any time, between clock edges, while the other domain runs; the two
reset domains meet only in the watchdog, through common cells (the watchdog page, "Reset-domain
crossings"). A watchdog register access in flight at a core-only reset is performed in the
always-on domain, whole, if it was handed over (the core edge after its acceptance) before the
reset asserted, and is withdrawn, never performed, otherwise; its answer is lost with the
crossbar's reset. An access in flight at an always-on reset is answered once, with err
(code 7) or, if its answer arrived and the always-on side was still up one cycle later, with
that answer. Neither reset makes the always-on side perform an access that no firmware made.
``clk_core`` must run while ``rst_aon_ni`` is low: the watchdog takes the always-on reset into
its core-side logic on ``clk_core`` edges (two to three edges after ``rst_aon_ni`` falls).

Order:

1. Assert both resets (any order, asynchronously). Release ``rst_aon_ni`` and ``rst_core_ni``
   in any order; each is released inside on its own clock (two or three edges).
2. After the release of ``rst_core_ni`` every TCM bank writes zero into all its words
   (`TCM initialization`_). Keep ``ctrl_fetch_en_i`` low.
3. Boot-load the ITCM and DTCM over ``s_axi`` (accesses during the fill wait and are answered
   afterwards).
4. Raise ``ctrl_fetch_en_i``: the control core fetches from ``boot_addr_i``.
5. The control core firmware sets the AXI windows and releases compute harts through the hart
   run controller (``HART_BOOT_PC``, then ``HART_CTRL``).
6. When boot is done the control core sets ``SUB_LOCK``; from then on the subordinate can no
   longer write the ITCM or the private DTCM window.

AXI4 ports across NDMRESET
~~~~~~~~~~~~~~~~~~~~~~~~~~

The SoC shares no reset with ``NDMRESET`` and does not see it, so the logic of both AXI4 ports
(``idscp_axi_sub``, ``idscp_axi_mgr``) is reset by ``rst_core_ni`` only (the debug module's
reset synchronizer), and each port is told that the complex behind it is in reset: from the
edge at which ``NDMRESET`` is written 1 until the complex's reset release has passed its
synchronizer, four to five clk_core edges after ``NDMRESET`` is written 0. Meanwhile every
AXI4 rule holds on both ports: no handshake that the port cannot serve, every accepted transfer
answered, no valid withdrawn, and no response given to a transaction other than its own.

``s_axi``:

* ``awready_o`` and ``arready_o`` are low: no new burst is accepted until the complex is out of
  reset; bursts accepted afterwards wait for the TCM zero fill like any other.
* Every burst accepted earlier and not yet answered in full is answered during the reset: its
  beats performed before the reset keep their response (and read data), every other beat is
  answered SLVERR without reaching a TCM or register (a write still takes all its W beats;
  ``wready_o`` stays high as the W FIFO allows, and B is SLVERR). R and B beats already in the
  response FIFOs stay valid until taken. No error record is made for them.

``m_axi``:

* No new AR or AW is granted; one already granted (held in the channel registers) is sent.
  Every AW sent or held gets all its W beats: the beats that the reset removed from the
  clients' write buffers go out with ``wstrb`` 0 (no byte written) and ``wlast`` on the
  burst's last beat.
* Every outstanding transaction keeps its entry in the outstanding table and is orphaned: its
  responses are accepted with the usual readiness, dropped, and release the entry and its
  credit, without an error record. A transaction issued after the release with the ID of an
  orphaned one is matched only to the responses after the orphaned one's (AXI4 order per
  ID), so a late response never reaches a new transaction.
* An orphaned transaction that the SoC never answers keeps its entry and credit until
  ``rst_core_ni`` (one outstanding transaction fewer for the complex), and the later
  transactions of its ID wait behind it, as AXI4 ordering requires.

Each compute hart also has a synchronous reset owned by the control core (hart run controller
``HART_CTRL.RST`` and the restart sequence); it clears the hart's pipeline state, its
outstanding requests (cancelled or orphaned) and its interrupt controller claims, not the
caches or the TCMs.

TCM initialization
------------------

After every reset of the complex (``rst_core_ni`` or ``NDMRESET``) each TCM bank writes an
all-zero word (a valid code word) into every word, one word per cycle, the ITCM and the two
DTCM banks in parallel: max(``ItcmBytes``, ``DtcmBytes``) / 8 cycles, 16,384 in server-main
(DTCM) and 512 in bringup-min, counted from the first clk_core edge after the complex's reset
release. System control's ``TCM_INIT_STATUS`` reads ``DONE`` (both memories filled) and the
measured cycle count (``CYCLES``). No request to a memory is granted before that memory's own
fill ends: the ITCM after ``ItcmBytes`` / 8 cycles (8,192 in server-main), the DTCM after
``DtcmBytes`` / 8 (16,384; 512 each in bringup-min); a request that gets an error answer waits
for both. An s_axi access waits (its AXI4 handshakes progress as the FIFOs allow) and is
answered after the fill of its memory; the control core's first fetch waits for the ITCM. The
top-level test ``top_integ`` measures the answer to the first subordinate write (the boot
load's first burst, to the ITCM: 8,212 cycles after the reset release in server-main, 532 in
bringup-min) and reads ``TCM_INIT_STATUS`` in both configurations.

Logical memories
----------------

Every RAM goes through ``idscp_ram_1p``, ``idscp_ram_2p`` or ``idscp_ram_2p_mask``. The asap7
wrappers (``syn/ram``) tile an array of more than 4,096 bits from the platform macro of least
cost (``idscp_ram_macro_pkg``) and keep smaller arrays in flops; a one-port macro has no write
mask (the TCM banks do their partial writes as read-modify-write). For another library,
replace the three wrappers (same ports and behaviour as the models in ``rtl/common``: a read
returns the word in the next cycle only; the output is undefined in any other cycle and for a
read of the word written at the same edge, as the common cells page, "RAM wrappers", states).

server-main:

================  ========  ======  ====  ==========  ========================
array             count     words   bits  ports/mask  asap7, per instance
================  ========  ======  ====  ==========  ========================
ITCM              1         8,192   72    1RW, none   8 x fakeram7_2048x39
DTCM bank         2         16,384  39    1RW, none   8 x fakeram7_2048x39
I-cache data      2 (ways)  1,024   64    1R1W, none  8 x fakeregfile_128x64
I-cache metadata  2 (ways)  256     28    1R1W, none  2 x fakeregfile_128x64
D-cache data      2 (ways)  256     312   1R1W, bit   10 x fakeregfile_128x64
D-cache tags      2 (ways)  256     21    1R1W, none  2 x fakeregfile_128x64
================  ========  ======  ====  ==========  ========================

bringup-min:

================  ========  ======  ====  ==========  ========================
array             count     words   bits  ports/mask  asap7, per instance
================  ========  ======  ====  ==========  ========================
ITCM              1         512     72    1RW, none   2 x fakeram_256x128
DTCM bank         2         512     39    1RW, none   2 x fakeram_256x64
I-cache data      1         128     64    1R1W, none  1 x fakeregfile_128x64
I-cache metadata  1         32      31    1R1W, none  flops
D-cache data      1         32      312   1R1W, bit   5 x fakeregfile_64x64
D-cache tags      1         32      24    1R1W, none  flops
================  ========  ======  ====  ==========  ========================

Instances: ``u_tcm.u_itcm.u_ram``, ``u_tcm.gen_dtcm_bank[b].u_bank.u_ram``,
``u_icache.gen_way[w].u_way.u_data_ram`` and ``.u_meta_ram``,
``u_lsu.u_mem.u_dcache.gen_way[w].u_way.u_data_ram`` and ``.u_tag_ram``.
The table was read from the elaborated wrappers of both configurations (each wrapper's macro
selection, printed at elaboration). The register files, predictor arrays, store buffer,
context queue and every other array are flops. Widths include the check bits: 72 = 64 + 8
(SECDED per 64-bit ITCM word), 39 = 32 + 7 (per DTCM word); the D-cache data word is a line
of 32 bytes with SECDED per 8 bytes plus a parity per way entry.

Clocks and the SDC
------------------

``syn/idscp.sdc`` declares ``clk_core`` (2,500 ps) and ``clk_aon`` (10,000 ps) on their ports,
puts a maximum input and output delay of 30 % of its clock's period on every port
(``rst_aon_ni``, ``mtime_tick_i`` and ``sys_reset_req_o`` against ``clk_aon``, every other port
against ``clk_core``), a minimum input delay of 0 and a minimum output delay of -50 ps (the
receiving flop's hold time and 40 ps of clock skew between the complex and its neighbour),
an asap7 ``BUFx2`` as the driving cell of every input and a 4 fF load on every output, and bounds every path between the two clocks with ``set_max_delay`` of one
clk_core period (ignoring clock latency) and no hold check: those paths end in the first flop of
a synchronizer cell (``idscp_sync_2ff``, ``idscp_pulse_sync``, ``idscp_cdc_handshake``,
``idscp_rst_sync``, ``idscp_rst_sync_tmr``, ``idscp_rdc_sync``) or are a handshake's held data
bus. The clocks are not declared as a clock group because the max-delay bounds must stay. No
exception applies to the always-on inputs: they reach clk_aon flops only (the synthesis page,
"Settings"). The asynchronous inputs
(``rst_core_ni``, ``ctrl_fetch_en_i``, ``dbg_en_i``, ``irq_src_i``) carry a clk_core input
delay and enter synchronizers only. Reset recovery and removal are not timed before clock-tree
synthesis (the flow's floorplan step cannot buffer them). There is no generated clock and no
clock gate in the design.

Clock-ratio limits:

* Verified: clk_core 400 MHz with clk_aon 100 MHz of random phase (4:1), and the watchdog's own
  testbench with ratio jitter around 4:1.
* The watchdog register interface waits at most 64 clk_core cycles for the always-on side
  (``WdtAonTimeout``); its round trip is about four clk_aon plus five clk_core cycles, so
  clk_core / clk_aon must stay below about 14 or every watchdog access is answered with err
  (code 7). Not tested beyond 4:1.
* ``mtime_tick_i``: consecutive ticks at least three clk_core cycles apart (the pulse
  synchronizer's limit) and at least two clk_aon cycles apart.
* The control core's and the register bus's latencies are in clk_core cycles; the watchdog
  counts clk_aon cycles; mtime counts clk_core cycles or timebase ticks.

Timebase
--------

``mtime_tick_i`` is a pulse of one ``clk_aon`` cycle per tick, from a constant-rate counter of
the always-on side (for example a 1 MHz tick from a divider of the always-on reference clock).
An ``idscp_pulse_sync`` turns each tick into one clk_core cycle, two to three clk_core edges
later. With system control's ``TIMEBASE_CTRL.SEL`` = 1 the interrupt controller's ``mtime``
increments once per tick, so its rate follows the tick, not clk_core (frequency changes of
clk_core do not make time drift); with ``SEL`` = 0 (reset) it counts clk_core cycles. Ticks that
arrive while the core domain is in reset are lost (the count restarts from zero anyway), and a
tick may be added or lost at the release of the core reset. Firmware chooses the timer
resolution by the tick rate it documents for the SoC (the ``time`` base of its device tree).

Not built
---------

* Scan: ``scan_en_i`` is reserved; no scan chain is inserted and ``test_mode_i`` only bypasses
  the reset synchronizers (and masks ``NDMRESET``). Memory BIST is not built (the TCMs, caches
  and register files have SECDED or parity and error injection instead).
* Clock gating: the design has no clock gate (``idscp_clk_gate`` exists as a wrapper, unused).
* Power domains: one core domain and one always-on domain; no retention, no isolation cells.
* AXI4 exclusives, a trace port, an authenticated debug module: see the known-issues list and
  the requirements' next release.
