Interrupt controller
====================

Status: specified, not built.

The interrupt controller (``rtl/intc``, top module ``idscp_intc``) takes the SoC's external
interrupt sources and the complex's timer and software interrupts to the five harts: the
control core and the compute harts, as contexts numbered like ``mhartid`` (context 0 the control
core, context 1 + *h* compute hart *h*). It has its own register layout, described in
``doc/registers.rst``, section "Interrupt controller (0x8000)", and refines the "Interrupts"
interface and "Hart numbering" of ``doc/architecture.rst``. Its scheme is that of a
platform-level interrupt controller (per-source priority and pending, per-context enables,
threshold and claim/complete) with a machine timer and software interrupt per hart beside it.

Function and boundary
---------------------

* ``NumIrqSrc`` external sources, asynchronous to ``clk_core``: synchronized, then handled as
  level or rising-edge sources, each with a priority 0 (never) to 7.
* ``NumCtx`` = 1 + ``NumHarts`` contexts, each with an enable per source, a priority threshold
  and a claim/complete register; ``meip`` of a context is high while an enabled pending source
  has a priority above its threshold.
* One shared 64-bit ``mtime`` counting ``clk_core`` cycles, a ``mtimecmp`` per hart (``mtip``)
  and an ``MSIP`` bit per hart (``msip``).

The controller does not drive ``ferr`` (the error management unit does) nor ``handover`` (the
context transfer queue does); the top level ORs the three units' ``idscp_irq_t`` outputs per
hart.

Files (planned): ``idscp_intc_pkg.sv``, ``idscp_intc_gateway.sv`` (synchronizer, trigger,
pending and in-service state per source), ``idscp_intc_best.sv`` (per-context best-source
selection, two stages), ``idscp_intc_timer.sv`` (``mtime``, ``mtimecmp``, ``MSIP``),
``idscp_intc_regs.sv`` (register target), ``idscp_intc.sv`` (top).

Parameters
----------

=============  ===============  ==============  ==============  ===============================
parameter      type             server-main     bringup-min     use
=============  ===============  ==============  ==============  ===============================
``Cfg``        ``idscp_cfg_t``  ``ServerMain``  ``BringupMin``  checked with ``cfg_is_legal``
``NumIrqSrc``  (from ``Cfg``)   64              16              sources, 1 to 64 (checked)
``NumHarts``   (from ``Cfg``)   4               2               compute harts
``NumCtx``     derived          5               3               1 + ``NumHarts`` contexts
=============  ===============  ==============  ==============  ===============================

Register groups past the configuration (sources past ``NumIrqSrc``, contexts past ``NumCtx``)
read zero and ignore writes, without err.

Ports
-----

All in ``clk_core`` except ``irq_src_i``. Clock and reset: ``clk_i``, ``rst_ni``.

Register target (``PeriphTgtIntc``): ``req_valid_i``, ``req_ready_o`` (constant 1), ``req_i``
(``idscp_reg_req_t``), ``rsp_valid_o`` (exactly one cycle after acceptance, from a flop),
``rsp_o`` (``idscp_reg_rsp_t``), as the other register blocks (``doc/units/hrc.rst``,
"Ports").

========================  ===  ================  =============================================
signal                    dir  type              when it may change
========================  ===  ================  =============================================
``irq_src_i[NumIrqSrc]``  in   logic             asynchronous, any time; a level source holds
                                                 its level until serviced; an edge source
                                                 holds each level for at least two
                                                 ``clk_core`` cycles (5 ns), or an edge may be
                                                 missed
``irq_o[NumCtx]``         out  ``idscp_irq_t``   ``meip``, ``mtip``, ``msip`` from flops;
                                                 ``ferr`` and ``handover`` always 0; levels
``hart_rst_i[NumHarts]``  in   logic             ``idscp_hart_ctrl_t.rst_req`` of each compute
                                                 hart, from the hart run controller
========================  ===  ================  =============================================

Registers
---------

The layout is ``doc/registers.rst``, section "Interrupt controller (0x8000)". Access rights by
requester kind, from the tables, with the own-context rule made exact: the *own* hart of
context 0 is ``SrcCtrl``, of context 1 + *h* ``SrcHart`` with ``src.hart`` = *h*.

===========================  ==========================  ============================
register                     read                        write
===========================  ==========================  ============================
``PRIORITY``, ``TRIGGER_*``  all requesters              ctrl, axi, debug
``PENDING_*``                all requesters              none (err)
``ENABLE_*``, ``THRESHOLD``  ctrl, axi, debug, own hart  the same
``CLAIM``                    own hart only (a claim)     own hart only (a completion)
``MTIME_*``                  all requesters              ctrl, axi, debug
``MTIMECMP_*``               ctrl, axi, debug, own hart  the same
``MSIP``                     all requesters              all requesters (any hart may
                                                         interrupt another)
===========================  ==========================  ============================

Here ctrl, axi and debug stand for ``SrcCtrl``, ``SrcAxiSub`` and ``SrcDebug``; all requesters
adds every ``SrcHart``.

So the control core may configure every context but claims only in context 0; the debug module
and the AXI4 subordinate never claim (a claim is a read with a side effect). Behaviour the
tables cannot state:

* ``CLAIM`` read: see `Claim and complete`_. A claim that finds nothing returns 0 (``VALID`` =
  0) without err.
* ``CLAIM`` write: completes the source in ``ID`` if it is in service and was claimed by this
  context; otherwise ignored without err.
* ``PRIORITY`` = 0: the source is never claimed and never raises ``meip``; its ``PENDING`` bit
  still shows its state.
* ``TRIGGER`` changes apply from the next cycle; a pending edge-triggered source stays pending
  when switched to level.
* ``MTIME_LO``/``MTIME_HI`` writes replace that half at the end of the accepting cycle; the
  count continues from the written value (the other half keeps counting, so firmware writes
  ``MTIME_LO`` = 0 first, then ``MTIME_HI``, then ``MTIME_LO``).

Sources
-------

Synchronization
  All ``irq_src_i`` bits go through ``idscp_sync_2ff`` (``Width`` = ``NumIrqSrc``; every bit is
  an independent level, so one multi-bit instance is correct here). The synchronized level is
  two to three cycles behind the pin.

Gateway, per source *s*
  * Level: ``pending[s]`` = synchronized level and not ``in_service[s]``, registered each
    cycle, so a source that withdraws its request before it is claimed is no longer pending.
  * Edge: a rising edge of the synchronized level (against its registered copy) sets
    ``pending[s]`` if the source is not in service; an edge while in service sets
    ``deferred[s]``, which becomes ``pending[s]`` at completion (one edge is remembered; further
    edges during service are merged into it).
  * A claim of *s* clears ``pending[s]`` and sets ``in_service[s]`` with ``claimer[s]`` = the
    context. A completion clears ``in_service[s]``; a level source still high is pending again
    in the next cycle.
  * ``hart_rst_i[h]`` completes every source claimed by context 1 + *h*, so a hart restarted in
    the middle of a handler does not keep its sources in service forever.

Claim and complete
------------------

Each context has a best-source selection: among the sources with ``pending``, the context's
enable and a priority above the context's threshold, the one with the highest priority, the
lowest index on a tie. It is computed in two registered stages (`Pipeline timing`_), so its
result ``best[c]`` (valid, index) describes the state of two cycles before.

``meip`` of context *c* is ``best[c].valid``, registered.

A claim (a ``CLAIM`` read by the own hart) in cycle *t* takes ``best[c]`` and re-checks, on the
current state, that the source is still pending, enabled for *c* and above the threshold: if
so, it returns ``{VALID = 1, ID}`` and claims it at the end of cycle *t*; if not (claimed by
another context, withdrawn, disabled in the last two cycles), it returns ``VALID`` = 0 and
changes nothing. The register bus serializes accesses, so at most one claim is performed per
cycle and two contexts never claim the same source. A source that became pending in the last
two cycles with a higher priority than ``best[c]`` is returned by the next claim. ``meip``
falls at most three cycles after the claim that took the last eligible source; a handler
that returns and re-enters within those cycles gets a claim with ``VALID`` = 0.

Timer and software interrupts
-----------------------------

``mtime`` is a 64-bit counter that increments every ``clk_core`` cycle. Its increment is split
like the control core's counters: a 32-bit low half and a registered "low half is all ones"
bit, so the high half increments on the same edge as the wrap with no 64-bit carry chain in one
cycle. ``mtip`` of hart *c* is ``mtime >= mtimecmp[c]``, compared as two 32-bit halves whose
(greater, equal) results are combined, and registered: ``mtip`` follows a change of
``mtime`` or of ``mtimecmp`` one cycle later. ``MTIMECMP`` resets to all ones, so no timer
interrupt is pending after reset. ``msip`` is the ``MSIP`` bit, registered.

Pipeline timing
---------------

==========  ================================================================================
cycle       work, from a source's rising pin to its hart
==========  ================================================================================
0 to 2      two-flop synchronizer (two to three edges)
3           gateway: ``pending`` registered
4           best-source stage 1: eligibility (pending, enable, priority above threshold)
            and the winner of each group of 8 sources, registered per context
5           best-source stage 2: the winner of up to 8 groups, registered as ``best[c]``;
            ``meip`` flop loads
6           ``meip`` high at the hart; the hart registers it into ``mip``
==========  ================================================================================

About six to seven cycles from the pin to the hart's ``mip``. Longest paths (2.5 ns): a
best-source stage, three levels of (3-bit priority compare, 2:1 select of priority and index)
over eight candidates with the eligibility AND in front (about 1.2 ns); the claim re-check, a
64:1 select of the pending, enable and priority of ``best[c]`` (about 0.8 ns) into the response
and the gateway state; the 32-bit ``mtime`` increment and the two-half compare (about 1.2 ns
each). The register read multiplexer covers a 32 KB window but only five register kinds;
decoding is by offset fields, not a flat compare per register.

Corner cases
------------

* A level source deasserting between ``meip`` and the claim: the claim re-check returns
  ``VALID`` = 0; the handler returns.
* An edge source pulsing while in service: remembered in ``deferred`` and pending again at
  completion; two such pulses give one interrupt.
* An edge source pulsing shorter than two cycles: it may be missed (the pin rule above); the
  controller never produces an edge from a glitch shorter than the synchronizer sees.
* Two harts enabled for one source, both claiming: the first claim takes it, the second gets
  ``VALID`` = 0.
* Completion by a context that did not claim the source, or of a source not in service:
  ignored.
* A hart reset while in its handler: its claimed sources are completed (see `Sources`_).
* ``MTIMECMP`` written in two halves: ``mtip`` may rise for a cycle between the two writes if
  the first half makes the compare true; firmware writes ``MTIMECMP_LO`` = all ones first, then
  ``MTIMECMP_HI``, then ``MTIMECMP_LO``, as on any 32-bit hart.

Assertions
----------

A source is never both pending and in service; ``claimer`` only for a source in service; at
most one claim per cycle; a claimed source was eligible for the claiming context in the claim
cycle; ``meip`` only if some source is eligible for that context two or three cycles before;
response exactly one cycle after each request; known outputs (``irq_src_i`` is asynchronous and
is not checked before the synchronizer).

Not built
---------

Everything on this page. No RTL, no tests. The watchdog and error management unit do not
use external sources: they reach the control core through ``ferr``.
