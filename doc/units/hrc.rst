Hart run controller
===================

``rtl/hrc/idscp_hrc.sv`` is the register block (offset 0x1000) through which the control core
holds, releases, gates, quiesces and restarts each compute hart. It implements the restart
sequence of the watchdog's recovery path (:doc:`wdt`, "Recovery"): quiesce the hart, reset it
with its memory-side state cancelled, and release it at a restart address or hold it for a
register-load hand-over of the context transfer queue (:doc:`ctq`, "Use in the hart restart
sequence"). Its register accesses go through the shared register-target front end
(``idscp_reg_target``). The register layout is in :doc:`../registers`.

Parameters
----------

============  ===================  ================  ==========================================
parameter     type                 default           meaning
============  ===================  ================  ==========================================
``Cfg``       ``idscp_cfg_t``      ``ServerMain``    configuration (checked legal)
``NumHarts``  ``int unsigned``     ``Cfg.NumHarts``  derived; checked equal, at most 4
============  ===================  ================  ==========================================

Ports
-----

=======================  =========  ==========================================================
signal                   direction  meaning
=======================  =========  ==========================================================
``clk_i``                in         core clock
``rst_ni``               in         asynchronous active-low reset
``req_valid_i``          in         register request from the crossbar
``req_ready_o``          out        constant 1
``req_i``                in         ``idscp_reg_req_t``
``rsp_valid_o``          out        one cycle after every accepted request
``rsp_o``                out        read data (zero for writes and errors) and err
``hart_ctrl_o[h]``       out        ``idscp_hart_ctrl_t`` per hart: ``rst_req``, ``fetch_en``,
                                    ``quiesce_req``, ``boot_pc``; from flops (``boot_pc``
                                    through a 2:1 multiplexer whose select is a flop)
``hart_status_i[h]``     in         ``idscp_hart_status_t`` per hart from the compute core:
                                    ``running``, ``sleeping``, ``quiesced`` (issue stopped,
                                    nothing of the hart in the pipeline or the front end, and
                                    the load-store unit's idle as the core sees it),
                                    ``halted``
``hart_cancel_o[h]``     out        level, from a flop, equal to ``hart_ctrl_o[h].rst_req``:
                                    while high the instruction cache, the load-store unit and
                                    the AXI4 manager drop the hart's state, refuse its new
                                    requests and orphan its outstanding AXI4 transactions,
                                    whose late responses they drop by ID; an ID is not reused
                                    for the hart until its late response has returned
``ic_hart_idle_i[h]``    in         the instruction cache holds nothing of the hart: no refill
                                    for it outstanding or pending (orphaned transactions
                                    excepted)
``lsu_hart_idle_i[h]``   in         the load-store unit holds nothing of the hart (the same
                                    rule)
``tmr_mismatch_o``       out        level: some copy of the triplicated state disagrees in
                                    this cycle (`Triplicated state`_); the top level turns each
                                    rising edge into one error event
=======================  =========  ==========================================================

Registers
---------

Per hart *h* at 0x10 * *h* (four slots, 0x000 to 0x03F), then one block register:

* ``HART_CTRL`` (+0x0): ``RST`` (bit 0, reset 1: held in reset), ``FETCH_EN`` (bit 1, reset
  0), ``QUIESCE`` (bit 2, reset 0), ``RESTART`` (bit 3, write 1 starts the restart sequence,
  reads 0), ``RESTART_HOLD`` (bit 4, reset 0). Drives ``rst_req``, ``fetch_en`` and
  ``quiesce_req`` together with the sequence (see below).
* ``HART_BOOT_PC`` (+0x4): bits 31:1, reset 0x8000_0000; bit 0 reads zero. The pc the hart
  takes when it leaves reset through ``RST``.
* ``HART_STATUS`` (+0x8): read only. ``RUNNING``, ``SLEEPING``, ``HALTED`` (bits 0, 1, 3) from
  ``hart_status_i`` in the accepting cycle; ``QUIESCED`` (bit 2) =
  ``hart_status_i.quiesced && ic_hart_idle_i && lsu_hart_idle_i``; ``STATE`` (bits 5:4) the
  restart sequence (0 ``IDLE``, 1 ``QUIESCE``, 2 ``RESET``, 3 ``HELD``); ``QUIESCE_TIMEOUT``
  (bit 6) the last restart's quiesce phase timed out; ``CANCEL_TIMEOUT`` (bit 7) the last
  restart left its reset phase on the time-out. Both flags clear when a restart starts.
* ``HART_RESTART_PC`` (+0xC): bits 31:1, reset 0x8000_0000; bit 0 reads zero. The pc the hart
  takes when the restart sequence releases it.
* ``RESTART_TIMEOUT`` (0x040): ``CYCLES`` (bits 15:0, reset 256), the time-out of the quiesce
  and reset phases of every hart's sequence.

Access rules
------------

* Only ``SrcCtrl``, ``SrcAxiSub`` and ``SrcDebug`` (``HrcSrcMask``) may access; a compute hart
  (or any other kind) gets err and changes nothing (the crossbar raises an ``ErrSrcPeriph``
  event).
* An offset at or past 0x044, a misaligned offset, or an offset other than 0x040 between 0x040
  and 0xFFF gets err; so does a write to ``HART_STATUS``.
* Slots of harts past ``Cfg.NumHarts`` (harts 2 and 3 in bringup-min) read as zero and ignore
  writes (``RESTART`` included), without err.
* Byte enables select the bytes written; ``RESTART`` and ``RESTART_HOLD`` are in byte 0.

Restart sequence
----------------

One sequence per hart, independent of the others: the other harts keep running through it.

============  =================================================================================
state         behaviour
============  =================================================================================
``IDLE``      Outputs follow ``HART_CTRL``. A ``RESTART`` write starts the sequence: the two
              time-out flags clear, the phase timer loads ``RESTART_TIMEOUT``, and the sequence
              goes to ``QUIESCE``, or straight to ``RESET`` when ``RST`` is already 1 (the hart
              is held in reset, there is nothing to quiesce).
``QUIESCE``   ``quiesce_req`` high: the hart stops issue, its front end stops fetching and its
              in-flight fetch completes, its pipeline drains. The phase ends in the cycle
              ``QUIESCED`` is high, or at the latest in its (``CYCLES`` + 1)-th cycle; in the
              second case ``QUIESCE_TIMEOUT`` is set and the cancellation of the reset phase is
              forced on whatever is still outstanding.
``RESET``     ``rst_req`` and ``hart_cancel`` high, ``boot_pc`` = ``HART_RESTART_PC``. The hart's
              instructions and division are killed, its architectural state re-initialised;
              the memory side drops the hart's state. The phase lasts at least two cycles
              (cancel is seen for at least one full cycle before the idle inputs are used),
              then ends in the first cycle ``ic_hart_idle`` and ``lsu_hart_idle`` are both high,
              or at the latest in its (``CYCLES`` + 1)-th cycle (``CANCEL_TIMEOUT`` set). It
              then goes to ``HELD`` if ``RESTART_HOLD`` is 1, else releases the hart.
``HELD``      ``rst_req``, ``hart_cancel`` and the restart ``boot_pc`` stay. Writing
              ``RESTART_HOLD`` = 0 releases the hart; a ``RESTART`` write runs the reset phase
              again (timer reloaded, flags cleared).
============  =================================================================================

Release: at the end of the cycle that leaves ``RESET`` or ``HELD``, ``HART_CTRL.RST`` and
``QUIESCE`` are cleared and ``FETCH_EN`` is set (a ``HART_CTRL`` write accepted in the same
cycle is applied after this update). ``rst_req`` falls in the next cycle, and so does the
``boot_pc`` select, back to ``HART_BOOT_PC``; the hart starts at ``HART_RESTART_PC``, which the
compute core registered with each cycle of ``rst_req`` (:doc:`cmp_pipeline`: the core's last
reset cycle is one cycle after the fall and takes the pc of the controller's last reset
cycle). The same holds for every release from reset: the hart starts at the pc that
``boot_pc`` showed in the controller's last cycle of ``rst_req``. The outputs during the
sequence are ``rst_req`` = ``RST`` or ``RESET`` or ``HELD``, ``quiesce_req`` = ``QUIESCE`` or
``QUIESCE`` phase, ``fetch_en`` = ``FETCH_EN``.

Restart with a context (register-load hand-over): write ``HART_CTRL`` with ``RESTART``,
``RESTART_HOLD`` and ``FETCH_EN``; wait for ``STATE`` = ``HELD``; write the context into its
DTCM buffer, completely (the queue page, "Source reader": no word of it may be written after
the next step until the hand-over ends); write the context transfer queue's ``CONFIG`` for the
hart (its loader raises ``halt_req`` through the reset); write ``HART_CTRL`` with
``RESTART_HOLD`` = 0 and ``FETCH_EN`` = 1. The hart leaves reset with
``halt_req`` high and halts before its first instruction (:doc:`cmp_pipeline`, "Hart control
and debug"); the loader writes x1 to x31 and the pc and resumes it. The hand-over must start
while the hart is held: a hand-over running when the hart enters reset is left by that hart
(the queue page, "Register loader"). Without a context, ``RESTART`` alone releases the hart at
``HART_RESTART_PC`` with its registers reset.

Defined corner cases (none can hang: every phase is bounded by the time-out, and ``HELD`` is
left only by firmware, which asked for it):

* **Restart of a hart in debug halt.** A halted hart has nothing in flight, so ``QUIESCED``
  rises as soon as its memory side is idle and the quiesce phase ends at once. The reset ends
  the debug halt. The hart runs from ``HART_RESTART_PC``, unless the debug module still holds
  ``halt_req``, in which case it halts before its first instruction (the debug module page:
  a halt request stays pending through a reset).
* **Restart of a hart already held in reset** (``RST`` = 1): no quiesce phase; the reset phase
  runs (at least two cycles, cancel high) and the release clears ``RST``.
* **Restarts back to back.** A ``RESTART`` written while the sequence is in ``QUIESCE`` or
  ``RESET`` is ignored (answered without err; the running sequence already restarts the
  hart). A ``RESTART`` in ``HELD`` runs the reset phase again. A ``RESTART`` in the cycle
  after a release starts a new sequence from ``IDLE``.
* **A hart that never quiesces** (a load waiting on an AXI4 response that does not come):
  the quiesce phase times out and the reset phase cancels the access; ``QUIESCE_TIMEOUT``.
* **A memory side that never reports idle**: the reset phase times out and releases the hart
  anyway with ``CANCEL_TIMEOUT`` set, so that firmware sees the fault; a later restart can hold
  the hart instead (``RESTART_HOLD``).
* **``RST`` written during a sequence**: the bit is stored and holds the hart in reset; the
  release clears it. ``QUIESCE`` written 1 during a sequence is cleared by the release too.
* **``RESTART_TIMEOUT`` = 0**: each phase ends in its first cycle it may (the quiesce phase in
  its first cycle, the reset phase in its second).

Triplicated state
-----------------

The controller is on the supervisory path: its state decides when a hart is reset, where it
restarts and whether it runs. Every flop of it is triplicated and voted (``idscp_tmr_reg``, the
common cells page): per hart one register holding ``HART_CTRL``, the sequence state, the phase
timer, the first-cycle and both time-out flags, the four output flops (``rst_req``,
``quiesce_req``, ``fetch_en``, the boot-pc select), ``HART_BOOT_PC`` and ``HART_RESTART_PC``;
and the shared ``RESTART_TIMEOUT``. Each register loads every cycle the next state computed from
its voted value, so a single upset of one copy never reaches an output, a read or the next
state, and is overwritten at the next edge. The outputs are the voters' outputs behind the
flops (one majority gate more than before on each output path). ``tmr_mismatch_o`` is the OR of
the registers' disagreement outputs; the top level registers it and raises one
``ErrSrcCtrlVoter`` event per rising edge (the error management unit page, "Input map", the
supervisory voter input). The three copies of each register are targets of the SEU campaign.

Timing
------

=======  ========================================================================================
cycle    a write of ``HART_CTRL.FETCH_EN`` through the crossbar
=======  ========================================================================================
0        the crossbar accepts the request from the control core
1        the crossbar's slot presents it; the controller accepts it; the register loads at the
         edge ending this cycle
2        ``hart_ctrl_o[h].fetch_en`` is high at the hart (the cycle after the register write);
         the controller's response reaches the control core
3        the front end's first fetch of hart *h* (its thread select takes the hart in the
         cycle after it sees ``fetch_en``: the one-cycle wake)
=======  ========================================================================================

A ``RESTART`` accepted in cycle *n* raises ``quiesce_req`` (or ``rst_req`` and ``hart_cancel``
for a hart in reset) in cycle *n* + 1. A hart that is already quiesced leaves the quiesce
phase in its first cycle, so ``rst_req`` rises in *n* + 2 and, with an idle memory side, falls
in *n* + 4; the hart fetches ``HART_RESTART_PC`` in *n* + 4 (in *n* + 5 when ``FETCH_EN`` was 0,
since the release sets it).

The controller's latency is one cycle from acceptance to output and to response. Longest
paths: the 12-bit offset decode with the 4:1 slot and 5:1 register multiplexers into the
response flops; the byte-masked write into the register flops; the sequence's next state from
``hart_status_i.quiesced`` and the idle inputs (an AND and a 2:1 choice) and the 16-bit timer
decrement with its zero test into the state, timer and output flops; all well under half the
2.5 ns cycle. The idle and status inputs should come from flops in their units.

Assertions
----------

Response exactly one cycle after each request (in ``idscp_reg_target``); per hart, the reset
phase and ``HELD`` hold ``rst_req``, the quiesce phase holds ``quiesce_req``, entering the reset
phase marks its first cycle and that cycle never leaves it, a release sets ``FETCH_EN`` unless
a write of the same cycle clears it; known-value checks on ``hart_ctrl_o``, ``hart_cancel_o``
and the idle inputs at all times out of reset.

Verification status
-------------------

Run: ``verilator --lint-only -Wall``, ``slang``, Verible format and lint, and Yosys
``read_slang -D SYNTHESIS; hierarchy -check; proc; check -assert`` of the controller through a
configuration wrapper, in both configurations: clean.

``dv/tb/hrc`` (``python3 dv/run_tests.py --tb hrc``, both configurations, all pass) drives the
register port and stands in for each hart and its memory side (a programmable quiesce delay,
debug halt, and a memory side busy for a number of cycles or until cancelled). Its reference
model, written from this page, is stepped every cycle and every output and response is
compared with it in every cycle: ``hrc_access`` (reset values, byte enables, read-only and
unmapped offsets, refused requesters, unbuilt slots, the time-out register's width),
``hrc_restart`` (on each hart while the others run: a running hart, a hart in debug halt, a hart
held in reset, ``RESTART_HOLD`` with a ``RESTART`` while held, two ``RESTART`` writes back to back
and one right after a release, a memory side busy until cancelled), ``hrc_timeout`` (a hart that
never quiesces, a memory side that never goes idle, time-out 0, flags cleared by the next
restart), ``hrc_upset`` (one bit of one copy of a hart's state register inverted for one
cycle, over every bit and every copy, at points spread over the restart phases, and every bit of
one copy of the time-out register: outputs and reads stay equal to the model's, and the voter
output rises exactly once per upset), ``hrc_random`` (3,000 random accesses of every requester kind at random offsets with
random byte enables and random hart behaviour, then every sequence must end).

The compute-core side of the sequence (quiesce, reset while other harts run, halt at reset
release, abstract register writes) is tested in ``dv/tb/cmp_core`` (:doc:`cmp_pipeline`). At the
top level ``hart_cancel_o`` and the idle inputs connect to the instruction cache and the
load-store unit, and the restart tests of the top-level testbench (``top_rst_*``, see the test
plan) run the sequence under other harts' traffic, with and without a register-load hand-over,
with random restarts, and in the watchdog recovery; ``top_rst_pc`` checks, with
``HART_BOOT_PC`` and ``HART_RESTART_PC`` different, the first fetch and the code run after a
release through ``RST``, a ``RESTART``, a release from ``HELD`` and a restart of a hart held in
reset, in both configurations.
