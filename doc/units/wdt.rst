Watchdog
========

Status: specified, not built.

The watchdog (``rtl/wdt``, top module ``idscp_wdt``) is the always-on supervisor of the
complex. It follows the core-controlled watchdog timer of *A RISC-V Fault-Tolerant
Soft-Processor Based on Full/Partial Heterogeneous Dual-Core Protection* (section III.F,
"Core-controlled watchdog timer"): only the protected core can reload (kick) it, through a port
of its own, so that a failure of the fast core cannot keep it alive; the fast core's harts can
only set their own flags; the protected core checks the flags and restarts a hart that omitted
them; and if the protected core itself stops kicking, the watchdog times out and the whole
system is reset. This page refines the watchdog rows of ``doc/architecture.rst`` ("Clocks and
resets", "Memory map") and the register block of ``doc/registers.rst``, section "Watchdog
(0x3000)".

Function and boundary
---------------------

* A system stage counter, kicked by the control core's private port only. Its first expiry
  sets ``STATUS.STAGE1`` (reported to the control core) and starts the second stage; the second
  expiry, with ``CTRL.RST_EN``, raises ``sys_reset_req_o`` to the SoC.
* One counter per compute hart, reloaded by that hart's heartbeat write only. Its expiry sets
  ``STATUS.HART_TIMEOUT[h]`` (the per-hart timeout, reported to the control core).
* All counters, configuration and status live in the ``clk_aon`` domain, reset only by
  ``rst_aon_ni``, so they keep counting, and can request the system reset, while the core
  domain is stuck or in reset.
* A core-domain register interface that checks access rights, carries allowed accesses across
  to ``clk_aon`` through ``idscp_cdc_handshake`` and brings the response back through a second
  one; and synchronizers that bring the status into ``clk_core`` as error events.

The watchdog does not restart a hart itself: the control core's firmware does, through the hart
run controller and the context transfer queue (`Recovery`_).

Files (planned): ``idscp_wdt_pkg.sv`` (offsets, states), ``idscp_wdt_regif.sv`` (core domain:
access check, handshake source, response, status synchronizers and events),
``idscp_wdt_aon.sv`` (aon domain: registers, counters, stage FSM), ``idscp_wdt.sv`` (top).

Parameters
----------

============  ===============  ==============  ==============  ================================
parameter     type             server-main     bringup-min     use
============  ===============  ==============  ==============  ================================
``Cfg``       ``idscp_cfg_t``  ``ServerMain``  ``BringupMin``  checked with ``cfg_is_legal``
``NumHarts``  (from ``Cfg``)   4               2               per-hart counters, heartbeat
                                                               registers, events
============  ===============  ==============  ==============  ================================

Ports
-----

Clocks and resets
  ``clk_core_i``, ``rst_core_ni``: core clock and reset (the register interface and the event
  outputs). ``clk_aon_i``, ``rst_aon_ni``: always-on clock and reset (everything else). Both
  resets are asynchronous active low and released synchronously in their own domain by the top
  level (``idscp_rst_sync``); the two clocks are asynchronous.

Register target (``clk_core``, from the crossbar's target slot ``PeriphTgtWdt``)

=================  ===  ======================  ===============================================
signal             dir  type                    when it may change
=================  ===  ======================  ===============================================
``req_valid_i``    in   logic                   held with its payload by the crossbar's slot
                                                until ``req_ready_o``
``req_ready_o``    out  logic                   from a flop: high while no access is in
                                                progress; low from acceptance until the cycle
                                                after the response
``req_i``          in   ``idscp_reg_req_t``     stable while ``req_valid_i``
``rsp_valid_o``    out  logic                   one-cycle pulse from a flop: one cycle after a
                                                refused access, about 20 cycles after an
                                                allowed one (`Timing`_)
``rsp_o``          out  ``idscp_reg_rsp_t``     valid with ``rsp_valid_o``
=================  ===  ======================  ===============================================

Status and events (``clk_core``)

=========================  ===  ======================  =====================================
signal                     dir  type                    when it may change
=========================  ===  ======================  =====================================
``hart_timeout_o[h]``      out  logic                   ``STATUS.HART_TIMEOUT[h]``
                                                        synchronized (``idscp_sync_2ff``);
                                                        a level, two to three core edges
                                                        behind the aon flop
``stage1_o``               out  logic                   ``STATUS.STAGE1`` synchronized, the
                                                        same way
``err_o[NumHarts]``        out  ``idscp_err_event_t``   one event output per compute hart:
                                                        a single-cycle pulse from a flop, one
                                                        cycle after ``hart_timeout_o[h]``
                                                        rises
``err_stage1_o``           out  ``idscp_err_event_t``   pulse one cycle after ``stage1_o``
                                                        rises
=========================  ===  ======================  =====================================

System reset request (``clk_aon``)

=====================  ===  =====  ========================================================
signal                 dir  type   when it may change
=====================  ===  =====  ========================================================
``sys_reset_req_o``    out  logic  from an aon flop; rises at the second-stage expiry with
                                   ``CTRL.RST_EN``; stays high until ``rst_aon_ni``
=====================  ===  =====  ========================================================

Registers
---------

The layout is ``doc/registers.rst``, section "Watchdog (0x3000)". Counts are ``clk_aon``
cycles (10 ns).

Access rights by requester kind (checked in the core domain, before the crossing)
  ``KICK``: ``SrcCtrl`` only, with the key 0x4B49_434B in all four bytes (``be`` = 0xF); any
  other requester, key or byte-enable pattern is answered with err and is not a kick.
  ``HEARTBEAT[h]``: ``SrcHart`` with ``src.hart`` = *h* only; a write by another hart, the
  control core, the AXI4 subordinate or the debug module is answered with err. ``CTRL``,
  ``TIMEOUT``, ``SECOND_STAGE``, ``STATUS`` writes: ``SrcCtrl`` only. Reads of ``CTRL``,
  ``TIMEOUT``, ``SECOND_STAGE``, ``STATUS``, ``COUNT``: ``SrcCtrl``, ``SrcAxiSub``,
  ``SrcDebug``. A refused access never crosses to the aon domain; it is answered in the cycle
  after acceptance (the crossbar raises the ``ErrSrcPeriph`` event). Heartbeat registers of
  harts at or past ``NumHarts`` read zero and ignore writes.

``CTRL``
  Written while ``STATUS.STAGE1`` is clear; a write while it is set is answered with err and
  ignored. ``EN`` and ``RST_EN``, once set, are cleared only by ``rst_aon_ni`` (a write of 0 is
  ignored without err), so that firmware gone wild cannot switch the system stage off. ``EN``
  rising loads the system counter with ``TIMEOUT``; ``HART_EN[h]`` rising loads hart *h*'s
  counter with ``TIMEOUT``; ``HART_EN[h]`` low stops hart *h*'s counter.

``TIMEOUT``, ``SECOND_STAGE``
  Take effect at the next reload. A value of 0 is taken as 1.

``KICK`` (accepted)
  Loads the system counter with ``TIMEOUT``. In the second stage it also returns to the first
  stage (the control core is alive again); ``STATUS.STAGE1`` stays set until cleared.

``HEARTBEAT[h]`` write with ``BEAT`` = 1
  Loads hart *h*'s counter with ``TIMEOUT`` and sets the hart's heartbeat flag (proposed field
  ``STATUS.BEAT[h]``, bits 19:16, w1c, not in the generated tables yet). The flag is the
  heartbeat flag of the reference scheme: the control core reads it, clears it, and kicks only
  if every monitored hart's flag was set; the hardware does not tie the kick to the flags.

``STATUS``
  ``HART_TIMEOUT[h]`` and ``STAGE1`` are set by hardware only. Clearing ``HART_TIMEOUT[h]``
  (write 1, ``SrcCtrl``) also reloads hart *h*'s counter, so a restarted hart starts with a full
  period. Clearing ``STAGE1`` in the second stage is answered without err and does not leave the
  second stage (only a kick does).

``COUNT``
  The system counter, read in the aon cycle that performs the read (it is stable on the
  response handshake until the core side takes it).

Counters and stages
-------------------

Every counter is a 32-bit down counter in ``clk_aon``. Loaded with *N*, it expires on the
*N*-th edge after the load, where it would step from 1 to 0; the expiry edge is the one that
sets the status bit. A hart counter stops at 0 after its expiry until it is reloaded.

System stage FSM (``idscp_wdt_aon``): ``StOff`` (``EN`` = 0, counter held), ``StFirst``
(counting ``TIMEOUT``), ``StSecond`` (counting ``SECOND_STAGE``), ``StExpired`` (second stage
over; ``sys_reset_req_o`` high if ``RST_EN``). A kick in ``StFirst``, ``StSecond`` or
``StExpired`` goes to ``StFirst`` with the counter loaded; in ``StExpired`` with ``RST_EN`` the
reset request, once raised, stays high (the SoC resets the complex). Priority in one aon cycle,
highest first: kick, expiry, count.

Corner case: a kick and a timeout on the same always-on edge
  The kick reaches the aon logic as the registered ``dst_valid_o`` of the request handshake
  (its data stable, no metastable decision), and the counter's expiry is a compare of a
  registered count, so both are ordinary inputs of the same next-state logic. If a kick is
  performed on the edge where the counter would expire, the kick wins: the counter is
  reloaded, ``STAGE1`` is not set, no event is raised, and the kick's response is not an error.
  The same holds in the second stage (no reset request) and for a heartbeat against its hart's
  expiry (the heartbeat wins). A kick that the control core issued before the expiry but that
  reaches the aon domain one edge later is performed in the second stage: ``STAGE1`` is set and
  reported, and the kick returns the watchdog to the first stage. The ordering is therefore
  decided in one place, on one clock, and firmware sees exactly one of the two outcomes.

Timing
------

Register access, counting the crossbar's acceptance as core cycle 0 (``clk_core`` 2.5 ns,
``clk_aon`` 10 ns, ``idscp_cdc_handshake`` two to three destination edges each way):

==========================  ======================================================  =========
step                        where                                                   cycles
==========================  ======================================================  =========
accept, access check        core: offset decode, kind and key compare, into the     1
                            handshake source register
request crossing            aon: ``dst_valid_o`` after two to three aon edges       8 to 12
perform                     aon: register write or read, counter reload; response   4
                            loaded into the response handshake source
response crossing           core: two to three core edges                           2 to 3
respond                     core: response flop                                     1
==========================  ======================================================  =========

An allowed access is answered about 16 to 21 core cycles after acceptance; a refused one in
the next cycle. The request handshake must finish its four-phase return before the next access
starts, so accesses follow each other at most every 30 core cycles or so; the unit keeps
``req_ready_o`` low meanwhile and the crossbar's slot holds the next request. A timeout becomes
an event about 3 to 4 core cycles after its aon edge.

Longest paths: aon side, a 32-bit decrement and compare with the reload multiplexer (about
1.5 ns against 10 ns); core side, the 12-bit offset decode and the 32-bit key compare into the
handshake source register (under 1 ns). The handshake data buses need the max-delay constraint
of ``doc/units/common.rst`` ("idscp_cdc_handshake"); ``syn/idscp.sdc`` must name both cells.

Behaviour across a core-domain reset
------------------------------------

* Counters, ``CTRL``, ``TIMEOUT``, ``SECOND_STAGE``, ``STATUS`` and ``sys_reset_req_o`` are not
  affected; a core reset is not a kick, so firmware must kick within ``TIMEOUT`` of leaving
  reset (boot code kicks first).
* An access in flight when ``rst_core_ni`` asserts is either performed completely in the aon
  domain or not at all (the request handshake delivers the whole word or nothing); its response
  is lost. After the core-side release the register interface accepts nothing
  (``req_ready_o`` low) until the request handshake is idle again and no response is pending,
  so no stale response is ever given to a new request.
* The core-side edge detectors reset to 0: a status bit that is still set after a core reset
  raises its event once more, for the error management unit, which was reset with the core
  domain and lost its records.
* ``sys_reset_req_o`` is meant to reset both domains; it is released only by ``rst_aon_ni``.

Error events
------------

==================  =========================  ==================  ========================
output              source, severity           address, syndrome   requester
==================  =========================  ==================  ========================
``err_o[h]``        ``ErrSrcWatchdog``,        block base + 0x20   ``{SrcHart, h}``
                    ``SevUncorrectable``       + 4h; syndrome *h*
``err_stage1_o``    ``ErrSrcWatchdog``,        block base + 0x10;  ``{SrcCtrl, 0}``
                    ``SevFatal``               syndrome 0x80
==================  =========================  ==================  ========================

The watchdog has no line of its own in ``idscp_irq_t``: its interrupts to the control core are
these events, which the error management unit turns into firmware-first interrupts (``ferr``,
cause 16; uncorrectable and fatal causes are enabled at reset). A hart timeout is uncorrectable
(the hart's work is lost, the complex recovers it); a first-stage expiry is fatal (the
protected core has stopped kicking) and also drives ``err_fatal_o`` to the SoC ahead of the
reset request.

Recovery
--------

The watchdog's recovery path is a hart restart driven by the control core's firmware through
the hart run controller (``doc/units/hrc.rst``, whose restart sequencing is not built yet; the
steps below are its specification), the load-store unit's per-hart cancel and the context
transfer queue:

1. **Detect.** ``err_o[h]`` gives a firmware-first interrupt; the handler reads the record and
   ``STATUS.HART_TIMEOUT``.
2. **Quiesce.** ``HART_CTRL.QUIESCE`` = 1: the hart stops issuing and fetching and drains;
   ``HART_STATUS.QUIESCED`` rises once nothing of the hart is in flight (pipeline, divider,
   load-store unit). Firmware waits a bounded time (for example 256 cycles, longer than the
   AXI4 latency times the hart's outstanding accesses).
3. **Cancel.** ``HART_CTRL.RST`` = 1 (whether or not the hart quiesced): the hart's
   instructions and division are killed, and the hart run controller's ``rst_req`` also drives
   the load-store unit's ``hart_cancel_i[h]`` and the instruction cache's per-hart cancel: waits
   and held results are dropped, new requests of the hart are refused. TCM requests are never
   outstanding for more than a cycle, so nothing of the TCMs needs cancelling. Accepted stores
   drain; refills continue (they may serve other harts).
4. **Drop late responses by ID.** An uncached AXI4 access (class 4, index *h*) or an
   instruction refill (class 1, index *h*) already issued completes on the bus. Its response,
   recognised by its ID, is dropped by the load-store unit or the instruction cache. Because
   AXI4 keeps responses of one ID in order, the owner counts the cancelled transactions per ID
   and drops exactly that many responses before it passes any response on that ID to the
   restarted hart; the restarted hart may therefore issue at once.
5. **Reset.** ``RST`` stays high for at least one cycle: architectural state re-initialised,
   pc = ``HART_BOOT_PC``.
6. **Restart from a known-good context.** Either release with ``RST`` = 0, ``QUIESCE`` = 0 and
   ``FETCH_EN`` = 1 at ``HART_BOOT_PC`` (no context), or start a register-load hand-over of the
   context transfer queue to the hart before the release (``doc/units/ctq.rst``, "Register
   loader"): the hart leaves reset halted, gets x1 to x31 and its restart pc, and resumes there.
7. **Re-arm.** Clear ``STATUS.HART_TIMEOUT[h]`` (reloads the hart's counter) and the record.

``HART_RESTART_PC`` stays reserved: the restart pc comes with the context.

Assertions
----------

Core side: one access at a time (``req_ready_o`` low while one is in progress); a response
exactly once per accepted request; a refused access never starts the handshake; events single
cycle; known outputs. Aon side: exactly one stage state; ``sys_reset_req_o`` never falls
without reset; a kick and an expiry in the same cycle never set ``STAGE1``; counters never
below zero. The handshake cells carry their own assertions.

Not built
---------

Everything on this page. No RTL, no tests. The firmware restart routine and the cancel counts
per ID in the load-store unit and instruction cache are requirements on those units.
