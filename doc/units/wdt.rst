Watchdog
========

Status: built (RTL in ``rtl/wdt``, lint- and elaboration-clean in both configurations); its
unit testbench is written separately from this page.

The watchdog (``rtl/wdt``, top module ``idscp_wdt``) is the always-on supervisor of the
complex. It follows the core-controlled watchdog timer of *A RISC-V Fault-Tolerant
Soft-Processor Based on Full/Partial Heterogeneous Dual-Core Protection* (section III.F,
"Core-controlled watchdog timer"): only the protected core can reload (kick) it, through a port
of its own, so that a failure of the fast core cannot keep it alive; the fast core's harts can
only set their own flags; the protected core checks the flags and restarts a hart that omitted
them; and if the protected core itself stops kicking, the watchdog times out and the whole
system is reset. This page refines the watchdog rows of the architecture specification
("Clocks and resets", "Memory map") and the register block of the register map, section
"Watchdog (0x3000)".

Function and boundary
---------------------

* A system stage counter, kicked by the control core's private port only. Its first expiry
  sets ``STATUS.STAGE1`` (reported to the control core) and starts the second stage; the second
  expiry, with ``CTRL.RST_EN``, raises ``sys_reset_req_o`` to the SoC.
* An optional kick window (``CTRL.WIN_EN``, ``WINDOW``): a kick in the first stage while the
  count is still above ``WINDOW`` is early; it is refused, answered with err and logged.
* One counter per compute hart, reloaded by that hart's heartbeat write only. The heartbeat
  also sets the hart's heartbeat flag ``STATUS.BEAT[h]``. The counter's expiry sets
  ``STATUS.HART_TIMEOUT[h]``, the per-hart timeout, which interrupts the control core.
* A lock (``CTRL.LOCK``) that freezes ``CTRL``, ``TIMEOUT``, ``SECOND_STAGE`` and ``WINDOW``
  until the always-on reset.
* All counters, configuration and status live in the ``clk_aon`` domain, reset only by
  ``rst_aon_ni``, so they keep counting, and can request the system reset, while the core
  domain is stuck or in reset.
* A core-domain register interface that checks access rights, carries allowed accesses across
  to ``clk_aon`` through ``idscp_cdc_handshake`` and brings the response back through a second
  one; synchronizers that bring the status into ``clk_core`` as the interrupt and as error
  events; and an error event for every refused access.

The watchdog does not restart a hart itself: the control core's firmware does, through the hart
run controller and the context transfer queue (`Recovery`_).

Files (``rtl/wdt/wdt.f``, after the packages and common cells):

==========================  ======================================================================
file                        contents
==========================  ======================================================================
``idscp_wdt_pkg.sv``        register selects, the request and response words that cross, the
                            stage states, the kick key and the access-event syndromes
``idscp_wdt_regif.sv``      core domain: offset decode, rights check, handshake source,
                            response, access event
``idscp_wdt_aon.sv``        aon domain: registers, system counter and stage FSM, per-hart
                            counters, status, reset request
``idscp_wdt.sv``            top: the two handshakes, the interface reset (``idscp_rdc_sync``),
                            the status synchronizer, interrupt and events
==========================  ======================================================================

The crossings use the common cells ``idscp_cdc_handshake``, ``idscp_sync_2ff`` and
``idscp_rdc_sync`` (`Reset-domain crossings`_).

Parameters
----------

============  ===============  ==============  ==============  ================================
parameter     type             server-main     bringup-min     use
============  ===============  ==============  ==============  ================================
``Cfg``       ``idscp_cfg_t``  ``ServerMain``  ``BringupMin``  checked with ``cfg_is_legal``
``NumHarts``  (from ``Cfg``)   4               2               per-hart counters, heartbeat
                                                               registers, events (derived, do
                                                               not override)
============  ===============  ==============  ==============  ================================

Ports
-----

Clocks, resets and DFT
  ``clk_core_i``, ``rst_core_ni``: core clock and reset (the register interface and the
  outputs in ``clk_core``). ``clk_aon_i``, ``rst_aon_ni``: always-on clock and reset (the
  registers and counters). Both resets are asynchronous active low and released synchronously
  in their own domain by the top level (``idscp_rst_sync``); the two clocks are asynchronous.
  ``test_mode_i``: bypass of the unit's own reset synchronizer (below), as for the top level's.
  Inside, ``rst_aon_ni`` is brought into ``clk_core`` by ``idscp_rdc_sync``, asserted and
  released on ``clk_core`` edges: this interface reset resets the core-side halves of the two
  handshakes, so that a core-domain reset never cuts a four-phase transfer, and is the register
  interface's level of the always-on side (`Reset-domain crossings`_).

Register target (``clk_core``, from the crossbar's target slot ``PeriphTgtWdt``)

=================  ===  ======================  ===============================================
signal             dir  type                    when it may change
=================  ===  ======================  ===============================================
``req_valid_i``    in   logic                   held with its payload by the crossbar's slot
                                                until ``req_ready_o``
``req_ready_o``    out  logic                   from a flop: high while no access is in
                                                progress and the request handshake is idle
                                                (or the always-on side counts as
                                                unavailable); low from the accepting cycle
                                                until the cycle after the response
``req_i``          in   ``idscp_reg_req_t``     stable while ``req_valid_i``
``rsp_valid_o``    out  logic                   one-cycle pulse from a flop: one cycle after a
                                                refused access, 14 to 19 cycles after an
                                                allowed one (`Timing`_); never later than
                                                ``WdtAonTimeout`` + 2 cycles (`Behaviour
                                                across an always-on reset`_)
``rsp_o``          out  ``idscp_reg_rsp_t``     valid with ``rsp_valid_o``, from flops
=================  ===  ======================  ===============================================

Status, interrupt and events (``clk_core``)

=========================  ===  ======================  =====================================
signal                     dir  type                    when it may change
=========================  ===  ======================  =====================================
``hart_timeout_o[h]``      out  logic                   ``STATUS.HART_TIMEOUT[h]``
                                                        synchronized (``idscp_sync_2ff``);
                                                        a level, two to three core edges
                                                        behind the aon flop
``stage1_o``               out  logic                   ``STATUS.STAGE1`` synchronized, the
                                                        same way
``irq_o``                  out  ``idscp_irq_t``         only ``ferr`` is driven: a level from
                                                        a flop, the OR of ``hart_timeout_o``
                                                        and ``stage1_o`` one cycle later;
                                                        the other fields are 0
``err_o[h]``               out  ``idscp_err_event_t``   one event output per compute hart:
                                                        a single-cycle pulse from a flop, one
                                                        cycle after ``hart_timeout_o[h]``
                                                        rises
``err_stage1_o``           out  ``idscp_err_event_t``   pulse one cycle after ``stage1_o``
                                                        rises
``err_access_o``           out  ``idscp_err_event_t``   pulse from flops in the cycle of an
                                                        err response (``rsp_valid_o`` with
                                                        ``err``)
=========================  ===  ======================  =====================================

System reset request (``clk_aon``)

=====================  ===  =====  ========================================================
signal                 dir  type   when it may change
=====================  ===  =====  ========================================================
``sys_reset_req_o``    out  logic  from an aon flop; rises at the second-stage expiry with
                                   ``CTRL.RST_EN``; stays high until ``rst_aon_ni``
=====================  ===  =====  ========================================================

Top-level connection
~~~~~~~~~~~~~~~~~~~~

=========================  ==================================================================
port                       connect to
=========================  ==================================================================
``clk_core_i``             ``clk_core_i`` of the top level
``rst_core_ni``            ``rst_core_n``, the synchronized core reset (``u_glue.u_rst_sync_sys``)
``clk_aon_i``              ``clk_aon_i`` of the top level
``rst_aon_ni``             ``rst_aon_n``, the synchronized always-on reset (``u_glue.u_rst_sync_aon``)
``test_mode_i``            ``test_mode_i`` of the top level
``req_*``, ``rsp_*``       the crossbar's target port ``PeriphTgtWdt``; set that bit of the
                           crossbar's ``TargetPresent``
``irq_o``                  ORed into the control core's interrupt input with the error
                           management unit's and the interrupt controller's context-0 lines:
                           ``ctrl_irq = intc_irq[0] | emu_irq | wdt_irq`` (field by field);
                           ``ferr`` is then high while the error management unit or the
                           watchdog has a cause pending
``err_o[h]``               error management unit inputs 20 + *h* (after the crossbar's
                           events 16 to 19)
``err_stage1_o``           error management unit input 20 + ``NumHarts`` (24 in
                           server-main, 22 in bringup-min)
``err_access_o``           error management unit input 21 + ``NumHarts`` (25 in
                           server-main, 23 in bringup-min), one past the page's input map
``hart_timeout_o``,        optional status (the firmware reads ``STATUS``); leave open
``stage1_o``
``sys_reset_req_o``        ``sys_reset_req_o`` of the top level
=========================  ==================================================================

The watchdog's per-hart timeout therefore reaches the control core as an interrupt on its own
line (``ferr``, cause 16), not through the interrupt controller: the interrupt controller's
sources are the SoC's ``irq_src_i`` only. The top level ORs it with the error management unit's
``ferr`` into the control core's ``ctrl_irq.ferr``.

Registers
---------

The layout is the register map, section "Watchdog (0x3000)". Counts are ``clk_aon`` cycles
(10 ns). Every err answer of the watchdog raises ``err_access_o`` (`Error events`_); the
crossbar raises its ``ErrSrcPeriph`` event for the same answer.

Access rights by requester kind (checked in the core domain, before the crossing)
  ``KICK`` write: ``SrcCtrl`` only, with the key 0x4B49_434B in all four bytes (``be`` = 0xF);
  any other requester, key or byte-enable pattern is answered with err and is not a kick.
  ``KICK`` read: ``SrcCtrl`` reads 0; any other requester gets err. ``HEARTBEAT[h]``:
  ``SrcHart`` with ``src.hart`` = *h* only; an access by another hart, the control core, the
  AXI4 subordinate or the debug module is answered with err. Heartbeat slots of harts at or
  past ``NumHarts`` have no own hart, so every access to them is answered with err. The own
  hart's read of its heartbeat reads 0. ``CTRL``, ``TIMEOUT``, ``SECOND_STAGE``, ``WINDOW``,
  ``STATUS`` writes: ``SrcCtrl`` only. Reads of ``CTRL``, ``TIMEOUT``, ``SECOND_STAGE``,
  ``WINDOW``, ``STATUS``, ``COUNT``: ``SrcCtrl``, ``SrcAxiSub``, ``SrcDebug``. A write to
  ``COUNT`` and any access to an unmapped offset get err. A refused access and the two reads
  that read 0 never cross to the aon domain; they are answered in the cycle after acceptance.

Checks made in the aon domain, on registered state, at the edge that performs the access
  A write to ``CTRL``, ``TIMEOUT``, ``SECOND_STAGE`` or ``WINDOW`` while ``CTRL.LOCK`` is set
  is ignored and answered with err. A write to ``CTRL`` while ``STATUS.STAGE1`` is set (and
  the lock is clear) is ignored and answered with err. An early kick (below) is not a kick and
  is answered with err.

``CTRL``
  ``EN``, ``RST_EN`` and ``LOCK``, once set, are cleared only by ``rst_aon_ni`` (a write of 0
  is ignored without err), so that firmware gone wild cannot switch the system stage off or
  unlock the configuration. ``EN`` rising loads the system counter with ``TIMEOUT``;
  ``HART_EN[h]`` rising loads hart *h*'s counter with ``TIMEOUT``; ``HART_EN[h]`` low stops
  hart *h*'s counter. ``WIN_EN`` switches the kick window on and off. A write that sets
  ``LOCK`` is itself performed (the lock applies from the next access).

``TIMEOUT``, ``SECOND_STAGE``, ``WINDOW``
  Take effect at the next reload (``WINDOW`` at the next kick). A value of 0 is taken as 1.
  ``WINDOW`` resets to all ones (the window is always open).

``KICK`` (accepted)
  In the first stage with ``CTRL.WIN_EN`` set, the kick is early if ``COUNT`` > ``WINDOW`` in
  the aon cycle that performs it: it changes nothing, is answered with err and logged. Any
  other kick loads the system counter with ``TIMEOUT``; in the second stage or after the
  expiry it also returns to the first stage (the control core is alive again), and
  ``STATUS.STAGE1`` stays set until cleared. The window applies to the first stage only. A
  kick while ``CTRL.EN`` is clear changes nothing and is answered without err.

``HEARTBEAT[h]`` write with ``BEAT`` = 1 (byte 0 enabled)
  Loads hart *h*'s counter with ``TIMEOUT`` and sets the heartbeat flag ``STATUS.BEAT[h]``,
  also while ``HART_EN[h]`` is clear (the counter then stays loaded). The flag is the
  heartbeat flag of the reference scheme: the control core reads it, clears it, and kicks only
  if every monitored hart's flag was set; the hardware does not tie the kick to the flags. A
  write with ``BEAT`` = 0 changes nothing and is answered without err.

``STATUS``
  ``HART_TIMEOUT[h]`` and ``STAGE1`` are set by hardware only; ``BEAT[h]`` by the heartbeat.
  Writing 1 to ``HART_TIMEOUT[h]`` (``SrcCtrl``) clears it and reloads hart *h*'s counter,
  whether or not the bit was set, so a restarted hart starts with a full period. Clearing
  ``STAGE1`` in the second stage is answered without err and does not leave the second stage
  (only a kick does). ``STATUS`` writes are allowed while locked.

``COUNT``
  The system counter, read in the aon cycle that performs the read (it is held in the
  response handshake until the core side takes it).

Counters and stages
-------------------

Every counter is a 32-bit down counter in ``clk_aon``. Loaded with *N*, it expires on the
*N*-th edge after the load, where it would step from 1 to 0; the expiry edge is the one that
sets the status bit. A hart counter stops at 0 after its expiry until it is reloaded; a hart
counter whose ``HART_EN`` is clear holds its value.

System stage FSM (``idscp_wdt_aon``): ``WdtStOff`` (``EN`` = 0, counter held at 0),
``WdtStFirst`` (counting ``TIMEOUT``), ``WdtStSecond`` (counting ``SECOND_STAGE``),
``WdtStExpired`` (second stage over, counter 0; ``sys_reset_req_o`` high if ``RST_EN`` was set
at the expiry edge). A kick in ``WdtStFirst``, ``WdtStSecond`` or ``WdtStExpired`` goes to
``WdtStFirst`` with the counter loaded; the reset request, once raised, stays high (the SoC
resets the complex). Priority in one aon cycle, highest first: reload (kick, heartbeat,
``EN`` or ``HART_EN`` rising, ``HART_TIMEOUT`` clear), expiry, count. ``STAGE1``: a set by
the expiry wins over a clear written on the same edge. ``HART_TIMEOUT[h]``: a clear on the
expiry edge reloads the counter, so the expiry does not happen.

Corner case: a kick and a timeout on the same always-on edge
  The kick reaches the aon logic as the registered ``dst_valid_o`` of the request handshake
  (its data stable, no metastable decision), and the counter's expiry is a compare of a
  registered count with 1, so both are ordinary inputs of the same next-state logic and the
  rule is decided on one clock, in one place. If a kick is performed on the edge where the
  counter would expire, the kick wins: the counter is reloaded with ``TIMEOUT``, ``STAGE1`` is
  not set, no event or interrupt is raised, and the kick's response has no err (the count is 1
  on that edge, so the kick is inside any window). The same holds in the second stage (the
  kick returns to the first stage, no reset request) and for a heartbeat against its hart's
  expiry (the heartbeat wins, ``HART_TIMEOUT`` stays clear). A kick that the control core
  issued before the expiry but that reaches the aon domain one edge later is performed in the
  second stage: ``STAGE1`` is set and reported, and the kick returns the watchdog to the first
  stage. Firmware sees exactly one of the two outcomes, and ``STATUS`` tells which.

Timing
------

Register access, counting the crossbar's acceptance as core cycle 0 (``clk_core`` 2.5 ns,
``clk_aon`` 10 ns, ``idscp_cdc_handshake`` two to three destination edges each way):

==========================  ======================================================  =========
step                        where                                                   cycles
==========================  ======================================================  =========
accept, access check        core: offset decode, kind and key compare, into the     1
                            handshake source register
hand-over                   core: the request rises on the next edge (its flag      1
                            reset by the core reset)
request crossing, perform   aon: two synchronizer edges, then the performing edge   8 to 12
                            (register write or read, counter reload, response
                            loaded into the response handshake source)
response crossing           core: two to three core edges                           2 to 3
confirm                     core: the result is held one cycle and given if the     1
                            always-on side is still up
respond                     core: response flop                                     1
==========================  ======================================================  =========

An allowed access is answered 14 to 19 core cycles after acceptance (measured in the unit
testbench at a 4:1 ratio with 3 % jitter: 14 to 18); a refused one in the next cycle. The request handshake
must finish its four-phase return before the next access starts (another two synchronizer
delays in each domain), so allowed accesses follow each other at most every 40 to 50 core
cycles; the unit keeps ``req_ready_o`` low meanwhile and the crossbar's slot holds the next
request. A timeout becomes an event 3 to 4 core cycles after its aon edge, and ``irq_o.ferr``
rises in the same cycle as the event.

Longest paths: aon side, a 32-bit decrement, the compare with 1 and the window compare with
the reload multiplexer (about 1.5 ns against 10 ns); core side, the 12-bit offset decode and
the 32-bit key compare into the handshake source register (under 1 ns). The crossing paths are
bounded in the timing constraints (section "Clock-domain crossings" of the SDC): one
``clk_core`` period of data-path delay on every path between the two clocks, the handshake
data buses included, and no hold check between them.

Behaviour across a core-domain reset
------------------------------------

* Counters, ``CTRL``, ``TIMEOUT``, ``SECOND_STAGE``, ``WINDOW``, ``STATUS`` and
  ``sys_reset_req_o`` are not affected; a core reset is not a kick, so firmware must kick
  within ``TIMEOUT`` of leaving reset (boot code kicks first).
* The core-side halves of both handshakes are reset by the interface reset, not by
  ``rst_core_ni``. An access is handed to the request handshake on the core edge after its
  acceptance (the hand-over edge). An access already handed over therefore completes its
  four-phase transfer and is performed in the aon domain; its response arrives at the core
  side, which always takes it, and is dropped because no access waits for it. An access whose
  hand-over edge comes after the reset's assertion is withdrawn: never performed, never
  answered (the crossbar's slot is reset with the core domain). A reset asserting inside the
  setup window of the hand-over edge hands over the whole access or nothing; one asserting
  inside the setup window of the accepting edge, which can leave the held access torn,
  withdraws it (`Reset-domain crossings`_). The always-on side never performs an access that
  no firmware made.
* After the core-side release ``req_ready_o`` stays low until the request handshake is idle
  again; the late response of the old access always arrives before that (it is launched on
  the same aon edge as the acknowledge, which must still travel to the core, fall, and travel
  back), so no stale response is ever given to a new request.
* The core-side edge detectors and the status synchronizer reset with the core domain: a
  status bit that is still set after a core reset raises its event once more, for the error
  management unit, which was reset with the core domain and lost its records.
* ``rst_aon_ni`` may also be asserted alone, while the core domain runs: see the next section.

Behaviour across an always-on reset
-----------------------------------

The register interface answers every access, also when the always-on side is reset alone or
does not answer (its clock stopped), within a bounded number of core cycles:

* The interface reset also reaches the register interface as a level (``if_up``, from a flop
  of ``idscp_rdc_sync``): it falls two to three core edges after ``rst_aon_ni`` falls, on the
  same edge as the reset of the core-side halves of the handshakes, and rises four core edges
  after ``rst_aon_ni`` rises, so every always-on reset is seen, however short.
* A crossing access that waits for its answer when ``if_up`` falls is answered in the next
  cycle with err and code 7 (always-on side unavailable): its request or its answer was lost
  in the reset of the handshakes (performed and then wiped by the reset, or not performed). An
  answer that arrives is held one cycle and given only if ``if_up`` is still high; otherwise
  the access is answered with err and code 7 in its place, so an answer launched as the
  always-on reset asserts (which can arrive before ``if_up`` falls) is never given. A
  crossing access accepted while ``if_up`` is low is answered one cycle after acceptance with
  err and code 7 and does not cross; refused accesses and the two reads that read 0 are
  answered as always.
* Time-out: the interface waits at most ``WdtAonTimeout`` = 64 core cycles (about three times
  the longest wait at the specified 4:1 clock ratio) for the always-on side, counted from the
  acceptance to the answer and again from the answer to the request handshake's return to
  idle. A waiting access is then answered with err and code 7. A wait that times out while the
  request handshake is busy makes the always-on side count as unavailable: ``req_ready_o``
  rises again and crossing accesses are answered locally with err and code 7, until the
  handshake is idle again.
* A late answer is dropped: no access waits for it. A new crossing access is only handed to
  the request handshake when it is idle and the always-on side is available; by then the late
  answer of any earlier access has arrived (it is launched on the aon edge that acknowledges
  the request, ahead of the four-phase return), so no stale value is ever given to a new
  access.
* An access answered with code 7 may or may not have been performed (a kick or a write just
  before the reset is wiped by it anyway; after a time-out without a reset the access may
  still be performed later). Firmware treats code 7 as "state unknown" and reads back.
* After the release, the always-on registers hold their reset values (``CTRL.EN`` clear, the
  lock open): firmware sees the reset in ``CTRL`` and configures the watchdog again.

Reset-domain crossings
----------------------

The watchdog is where the core reset domain (``rst_core_ni``, and NDMRESET through it) and
the always-on reset domain (``rst_aon_ni``) meet; each reset asserts asynchronously while the
other domain runs. Every crossing between them goes through a common cell:

==========================  ==================================================================
crossing                    isolation
==========================  ==================================================================
always-on reset into        ``idscp_rdc_sync`` (instance ``u_rst_if``): a reset synchronizer
``clk_core``                holds the assertion, two flops take it on ``clk_core`` edges. Its
                            output, the interface reset, resets the core-side halves of both
                            handshakes (request source, response destination); the same level
                            from a twin flop is the register interface's ``if_up``. The
                            register interface's inputs from the crossings (the request
                            handshake's ready, the response handshake's valid, ``if_up``)
                            therefore change only on ``clk_core`` edges and are timed like
                            data, and the response data only while no answer is presented; no
                            always-on reset can change them inside a setup window.
core reset into the         ``idscp_cdc_handshake`` with ``SrcUserReset`` (``u_req_hs``): the
request handshake           register interface's access is captured on the accepting edge into
                            the held register (no reset), and the request rises on the next
                            edge from a flag that ``rst_core_ni`` clears. A core reset inside
                            the setup window of the accepting edge (which can tear the held
                            register) clears the flag before the next edge; one inside the
                            setup window of the hand-over edge meets a held register loaded an
                            edge earlier, and only the request flop can take either value. The
                            capture enable does not change then: the register interface's valid
                            is low in the cycle after acceptance and resets low.
always-on reset into the    ``idscp_cdc_handshake``: after its reset the destination presents
request handshake           nothing until it has seen the request low, so a request that the
                            core side has not yet dropped is never taken as a new one.
always-on reset into the    the register interface's confirm cycle
response                    (`Behaviour across an always-on reset`_)
==========================  ==================================================================

The core-side halves of the handshakes are not in the core reset domain, so a core reset
cannot cut a four-phase transfer; the only flop of the core reset domain that the crossing
reads is the request flag, one bit whose value either way hands over a whole access.

Error events
------------

==================  =========================  ==================  ========================
output              source, severity           address, syndrome   requester
==================  =========================  ==================  ========================
``err_o[h]``        ``ErrSrcWatchdog``,        block base + 0x20   ``{SrcHart, h}``
                    ``SevUncorrectable``       + 4h; syndrome *h*
``err_stage1_o``    ``ErrSrcWatchdog``,        block base + 0x10;  ``{SrcCtrl, 0}``
                    ``SevFatal``               syndrome 0x80
``err_access_o``    ``ErrSrcWatchdog``,        the access's        the access's requester
                    ``SevUncorrectable``       address; syndrome
                                               0x40 + code
==================  =========================  ==================  ========================

Access-event codes (``wdt_log_e``): 1 ``KICK`` refused (requester, key or byte enables), 2
``HEARTBEAT`` refused (not the own hart; a heartbeat write by the control core or by another
hart), 3 other access refused (requester not allowed, write to ``COUNT``, unmapped offset), 4
configuration write while locked, 5 ``CTRL`` write while ``STAGE1``, 6 early kick, 7 always-on
side unavailable (in reset, or not answering within the time-out: `Behaviour across an
always-on reset`_). Codes 1 to 3 are raised one cycle after acceptance, 4 to 6 with the
response of the crossing access, 7 with its err answer.

A hart timeout is uncorrectable (the hart's work is lost, the complex recovers it); a
first-stage expiry is fatal (the protected core has stopped kicking) and also drives
``err_fatal_o`` to the SoC through the error management unit, ahead of the reset request. A
refused access is uncorrectable: a hart or the control core acted outside its rights, which
firmware must see.

Interrupt to the control core
  ``irq_o.ferr`` is high while any ``STATUS.HART_TIMEOUT[h]`` or ``STATUS.STAGE1`` is set (as
  seen through the synchronizer, plus one flop). The handler for cause 16 reads the error
  management unit's records and the watchdog's ``STATUS``. After the write that clears the
  last status bit is answered, the line falls within one further core cycle (the response and
  the status take separate synchronizers); a handler that returns at once may be entered once
  more and then finds nothing set.

Recovery
--------

The watchdog's recovery path is a hart restart driven by the control core's firmware through
the hart run controller (whose restart sequencing is specified by the steps below), the
load-store unit's per-hart cancel and the context transfer queue:

1. **Detect.** ``irq_o.ferr`` (and ``err_o[h]`` through the error management unit) gives a
   firmware-first interrupt; the handler reads ``STATUS.HART_TIMEOUT`` and the record.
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
   context transfer queue to the hart before the release (its page, "Register
   loader"): the hart leaves reset halted, gets x1 to x31 and its restart pc, and resumes there.
7. **Re-arm.** Clear ``STATUS.HART_TIMEOUT[h]`` (reloads the hart's counter) and the record.

With a context the restart pc comes with it; without one the hart run controller's restart
sequence releases the hart at ``HART_RESTART_PC`` (:doc:`hrc`).

Assertions
----------

Core side (``idscp_wdt_regif``): the request handshake is idle whenever a request is handed to
it (one access at a time); ``req_ready_o`` low while an access waits or is answered; a local
answer exactly one cycle after acceptance; an arrived result answered in the next cycle; a
refused access never starts the handshake; no access crosses while the always-on side is
unavailable; a wait shorter than the time-out; the unavailable state only while the handshake
is busy; an access event exactly with each err response; known outputs. Top: events single
cycle; known status, interrupt and events. The watchdog testbench binds the handshake's
reset-domain checker (``idscp_cdc_handshake_rdc_chk``, proved in ``dv/formal/cdc_handshake``)
to the request handshake: the always-on side is presented only the access handed over last,
whole. Aon side (``idscp_wdt_aon``): known stage state and outputs;
``sys_reset_req_o`` never falls without reset; a kick in the first stage never sets ``STAGE1``
on the next edge; the counter is never 0 while counting and is 0 after the expiry; a heartbeat
access names a configured hart. The handshake and synchronizer cells carry their own
assertions.

Checks run
----------

``verilator --lint-only -Wall`` and ``slang`` on ``idscp_wdt`` in both configurations (through
a wrapper selecting ``Cfg``), Verible format and lint, and Yosys ``read_slang; hierarchy;
proc; check -assert`` with no latch, in both configurations: clean. The unit testbench
(``dv/tb/wdt``, ``make test``) runs two clocks of random phase and ratio jitter against its
model of this page; ``wdt_aon_reset`` asserts the always-on reset alone at random points of
register accesses and checks that every access is answered once, with the model's value or
with err and code 7, within the bound; ``wdt_aon_stop`` does the same with ``clk_aon`` stopped
for longer than the time-out, and checks that an access answered with code 7 before its
performing edge is performed late, on that edge, without a second answer. Every test checks
the reset-domain crossings with a timing model: the register interface's inputs from the
crossings change only on ``clk_core`` edges, and the always-on side performs exactly the
accesses made, each with its own word. ``wdt_rst_window`` asserts each reset alone between
clock edges at random points of crossing accesses, core resets also inside the setup window of
the accepting or the hand-over edge (modelled by giving each bit of the request handshake's
source flops that the edge loaded its old or its new value at random), and checks that every
access is answered exactly once and that no access is performed that firmware did not make; on
the design before the isolation it fails on both (an input of the register interface changed
between edges at an always-on reset; a ``SECOND_STAGE`` write performed with a word assembled
from two accesses). 24 tests, 12 per configuration, pass.

At the top level, ``top_xbar`` (both configurations) pauses ``clk_aon`` from the testbench
for up to 11 whole periods, at the unit's acceptance of a control-core read and after its
answer to a control-core write: all 26 paused reads of each configuration were answered without
err, 46 to 61 core cycles after acceptance, within ``WdtAonTimeout`` (the test plan, "Crossbar
tests"); ``top_wdt_race`` and ``top_rst_wdt`` pass in both configurations.

Not built
---------

The firmware restart routine and the cancel counts per ID in the load-store unit and the
instruction cache are requirements on those units. The access event ``err_access_o`` needs an
input of the error management unit one past the input map of its page.
