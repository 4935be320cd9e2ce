Error management unit
=====================

Status: specified, not built.

The error management unit (``rtl/emu``, top module ``idscp_emu``) is where every error event of
the complex ends: it logs events into record banks, counts correctable errors with threshold
interrupts, raises the firmware-first interrupt to the control core (``idscp_irq_t.ferr``,
cause 16), drives the uncorrectable and fatal outputs to the SoC error aggregator, and holds
one error-injection register per protected array. It refines "Error events" and "Error handling" of ``doc/architecture.rst`` and
the register block of ``doc/registers.rst``, section "Error management unit (0x4000)". It
replaces the "one marked place" where the top level gathers the events until it is built.

Function and boundary
---------------------

* Input: ``NumErrIn`` event ports (``idscp_err_event_t``), one per event output of the other
  units; each carries at most one event per cycle.
* Capture: one holding register per input, so that events arriving together are all seen.
* Counting: eight saturating correctable-error counters, one per group, with thresholds.
* Logging: ``ErrBanks`` record banks, one record allocated per cycle, by severity.
* Interrupt and SoC outputs: ``ferr`` to the control core, ``err_uncorrectable_o`` and
  ``err_fatal_o`` to the SoC.
* Injection: ten ``INJ_CTRL`` registers whose outputs go to the owners of the arrays, who
  perform the injection on the array's next write.

It does not correct, poison or stop anything: the units that detect an error do that
themselves (``doc/architecture.rst``, "Error handling"); the unit only records and signals.

Files (planned): ``idscp_emu_pkg.sv`` (groups, record struct, input map), ``idscp_emu_capture.sv``
(holding registers, counters), ``idscp_emu_alloc.sv`` (priority select, bank allocation),
``idscp_emu_regs.sv`` (register target, interrupts, injection), ``idscp_emu.sv`` (top).

Parameters
----------

============  ===============  ==============  ==============  ===============================
parameter     type             server-main     bringup-min     use
============  ===============  ==============  ==============  ===============================
``Cfg``       ``idscp_cfg_t``  ``ServerMain``  ``BringupMin``  checked with ``cfg_is_legal``
``ErrBanks``  (from ``Cfg``)   8               2               record banks, 1 to 8 (checked)
``NumHarts``  (from ``Cfg``)   4               2               only in the input count
``NumErrIn``  int unsigned     25              22              event inputs, 1 to 32
                                                               (checked); set by the top level
============  ===============  ==============  ==============  ===============================

Ports
-----

All in ``clk_core``. Clock and reset: ``clk_i``, ``rst_ni``.

Register target (``PeriphTgtEmu``): ``req_valid_i``, ``req_ready_o`` (constant 1), ``req_i``
(``idscp_reg_req_t``), ``rsp_valid_o`` (exactly one cycle after acceptance, from a flop),
``rsp_o`` (``idscp_reg_rsp_t``), with the rules of the other register blocks
(``doc/units/hrc.rst``, "Ports").

Events, interrupt, SoC outputs and injection

========================  ===  ==========================  ==================================
signal                    dir  type                        when it may change
========================  ===  ==========================  ==================================
``err_i[NumErrIn]``       in   ``idscp_err_event_t``       single-cycle pulses, from the
                                                           sources' flops; fields qualified
                                                           by ``valid``
``irq_o``                 out  ``idscp_irq_t``             only ``ferr`` is driven (others
                                                           zero); a level from a flop, to the
                                                           control core
``err_uncorrectable_o``   out  logic                       level from a flop: ``STATUS.UNCORR``
``err_fatal_o``           out  logic                       level from a flop: ``STATUS.FATAL``
``inj_o[10]``             out  ``idscp_err_inj_t``         levels from the ``INJ_CTRL``
                                                           registers; stable while ``arm``
``inj_done_i[10]``        in   logic                       one-cycle pulse from the array
                                                           owner when it performed the
                                                           injection; clears ``ARM``
========================  ===  ==========================  ==================================

``idscp_err_inj_t`` is a proposed additive type of ``idscp_pkg``: ``arm``, ``double_err``,
``bit_a[6:0]``, ``bit_b[6:0]`` (the ``INJ_CTRL`` fields).

Input map
~~~~~~~~~

Inputs are ordered by the allocation priority within a severity (index 0 first). The top level
fills them in this order (counts for server-main; bringup-min has two watchdog hart inputs, so
its first-stage input is index 22):

=======  ==============================================  ==================================
index    source unit and output                          sources carried
=======  ==============================================  ==================================
0-4      TCM subsystem ``err_o[0..4]``                   ITCM, DTCM banks, firewall
5        control core ``err_o``                          control-core voter
6        context transfer queue ``err_o``                queue voter
7        compute pipeline ``err_o``                      register parity
8        instruction cache ``err_o``                     tag and data parity
9-11     load-store unit ``err_o[0..2]``                 D-cache data, tag, write-through
                                                         bus error
12-13    AXI4 manager ``err_o[0..1]``                    bus read, bus write
14-15    AXI4 subordinate read and write errors          subordinate access errors
16-19    peripheral crossbar ``err_event_o[0..3]``       register access errors
20-23    watchdog ``err_o[h]``                           per-hart timeout
24       watchdog ``err_stage1_o``                       first-stage expiry
=======  ==============================================  ==================================

Registers
---------

The layout is ``doc/registers.rst``, section "Error management unit (0x4000)". Access: the
control core, the AXI4 subordinate and the debug module (``SrcCtrl``, ``SrcAxiSub``,
``SrcDebug``) for every register; a compute hart gets err. Banks past ``ErrBanks`` read zero
and ignore writes. Behaviour the tables cannot state:

* ``STATUS.VALID[b]`` is ``REC_SOURCE[b].VALID``. ``STATUS.UNCORR`` and ``STATUS.FATAL`` are
  the OR over the valid banks of severity ``SevUncorrectable`` and ``SevFatal``, registered;
  they fall in the cycle after the last such bank is cleared.
* ``REC_CLEAR`` write 1 frees the bank at the end of the accepting cycle; the record registers
  then read zero. If an overflow count of the same bank is updated in that cycle, the clear
  wins and ``STATUS.OVERFLOW`` is set, so the event is not lost silently.
* ``CORR_COUNT`` write sets the count; if a correctable event of the group is counted in the
  same cycle, the write wins. ``CORR_THRESH`` = 0 disables the threshold.
* ``IRQ_STATUS`` bits are set by hardware in the cycle after capture (`Pipeline timing`_) and
  cleared by writing 1; if a set and a clear of one bit meet in a cycle, the set wins.
* ``INJ_CTRL`` write with ``ARM`` = 1 while already armed replaces the fields; ``ARM`` = 0
  disarms. The owner samples the fields on the write it injects into and pulses
  ``inj_done_i``; ``ARM`` then reads 0.

Capture and counting
--------------------

Each input has a holding register (valid plus the event fields). An event on input *i* is
loaded into it at the end of its arrival cycle; the hold is freed when its event is allocated.
An event that arrives while the hold of its input is still occupied cannot be logged: it sets
``STATUS.OVERFLOW`` and ``IRQ_STATUS.OVERFLOW`` (and, if it is correctable, is still counted).

Counters count at arrival, from the inputs directly, not from the holds, so no correctable
event is ever uncounted. Each event of severity ``SevCorrectable`` adds one to the counter of
its group; a group that receives several events in one cycle adds their number (at most four).
Counters saturate at 0xFFFF. ``IRQ_STATUS.CORR_THR`` is set when a counter steps from below its
non-zero threshold to at or above it.

=====  ================================  ================================================
group  name                              event sources
=====  ================================  ================================================
0      ITCM                              ``ErrSrcItcm``
1      DTCM                              ``ErrSrcDtcm``
2      instruction cache                 ``ErrSrcIcacheTag``, ``ErrSrcIcacheData``
3      data cache                        ``ErrSrcDcacheTag``, ``ErrSrcDcacheData``
4      register file                     ``ErrSrcRegfile``
5      control-core voter                ``ErrSrcCtrlVoter``
6      context queue voter               ``ErrSrcCtqVoter``
7      other                             ``ErrSrcBtb``, ``ErrSrcStoreBuf``, ``ErrSrcScrub``,
                                         and any other source reported as correctable
=====  ================================  ================================================

Allocation
----------

One record per cycle. The candidate is the held event of the highest severity (fatal, then
uncorrectable, then correctable), the lowest input index among equals. It is written:

1. into the lowest-index free bank, if there is one;
2. else, if it is uncorrectable or fatal, over the lowest-index bank holding a record of lower
   severity (the overwritten record is lost: ``STATUS.OVERFLOW`` is set);
3. else it is lost: ``STATUS.OVERFLOW`` is set and, if a held record has the same source, the
   lowest-index such record's ``REC_OVERFLOW`` count is incremented (saturating).

Rule 2 goes beyond the table text: it keeps the SoC outputs truthful when the banks are full of
correctable records. With it, an uncorrectable or fatal event is lost only when every bank
already holds a record of equal or higher severity, so ``err_uncorrectable_o`` or
``err_fatal_o`` is then already high.

The record takes the event's ``src``, ``sev``, ``addr``, ``syndrome``, ``requester.kind`` and
``requester.hart``, and ``REC_OVERFLOW`` = 0. Allocation uses priority encoders over the holds
and the bank valid bits and one compare of the 5-bit source per bank; nothing searches a RAM
(records are flops).

Mapping of the architecture's error table to records
----------------------------------------------------

=====================  =====================  =============  ========================  =====
event                  ``src``                severity       address; syndrome         group
=====================  =====================  =============  ========================  =====
TCM single bit         ``ErrSrcItcm``,        correctable    word address; syndrome    0, 1
                       ``ErrSrcDtcm``
TCM double bit         the same               uncorrectable  word address; syndrome    none
I-cache parity         ``ErrSrcIcacheTag``,   correctable    fetch address; way, bit   2
                       ``ErrSrcIcacheData``
D-cache single bit     ``ErrSrcDcacheData``   correctable    address; syndrome         3
D-cache double bit     ``ErrSrcDcacheData``   uncorrectable  address; syndrome         none
D-cache tag parity     ``ErrSrcDcacheTag``    correctable    address; way              3
register parity        ``ErrSrcRegfile``      uncorrectable  pc; hart, register        none
control-core voter     ``ErrSrcCtrlVoter``    correctable    zero                      5
context queue voter    ``ErrSrcCtqVoter``     correctable    block base; entry         6
firewall               ``ErrSrcFirewall``     uncorrectable  request address           none
AXI error, read        ``ErrSrcBusRead``      uncorrectable  SoC address; response     none
AXI error, write       ``ErrSrcBusWrite``     uncorrectable  SoC address; response     none
subordinate error      ``ErrSrcSubordinate``  uncorrectable  address                   none
register access error  ``ErrSrcPeriph``       uncorrectable  register address          none
watchdog hart timeout  ``ErrSrcWatchdog``     uncorrectable  heartbeat register; hart  none
watchdog first stage   ``ErrSrcWatchdog``     fatal          ``STATUS``; 0x80          none
scrubber write-back    ``ErrSrcScrub``        correctable    word address; syndrome    7
=====================  =====================  =============  ========================  =====

The requester of each record is the event's: the core or hart whose access saw the error,
``SrcScrub`` for the scrubber, ``SrcCache`` for refill engines. Severity is decided by the
reporting unit; the unit logs what it receives.

Pipeline timing
---------------

===============  =======================================================================
cycle            work (an event presented by its source in cycle *E*)
===============  =======================================================================
*E*              counters add the event; the hold register loads it at the end of *E*
*E* + 1          ``IRQ_STATUS`` bit of its severity set and ``ferr`` computed from the
                 holds directly, both registered at the end of *E* + 1; candidate
                 select over the holds, registered as the allocation winner
*E* + 2          bank select and record write at the end of *E* + 2; ``ferr`` high at the
                 control core
*E* + 3          record readable; ``STATUS.UNCORR``/``FATAL`` and the SoC outputs updated
===============  =======================================================================

Longest paths (2.5 ns): *E* + 1, the three-class priority select over up to 32 holds (a
32-input find-first per class and a class select, about eight gate levels) into the 32:1
AND-OR multiplexer of the winner's 60 bits; *E* + 2, the free-bank and victim priority
encoders over eight banks and the eight 5-bit source compares, in parallel, into the bank write
enables; *E*, a three-input population count and a 16-bit saturating add per counter with the
threshold compare (about 1.3 ns). All outputs come from flops.

Meeting the 6-cycle target
--------------------------

Target (server-main): an uncorrectable TCM error becomes a logged record with an interrupt
pending at the control core within 6 cycles. Counting the TCM's acceptance of the read as
cycle 0:

=======  ==============================================================================
cycle    event
=======  ==============================================================================
0        TCM accepts the read
1        RAM data, SECDED decode: uncorrectable; the response carries ``poison``; the bank
         registers the event
2        the event on the TCM's ``err_o`` (*E*); captured at the end of the cycle
3        ``IRQ_STATUS.UNCORR`` and ``ferr`` registered; candidate registered
4        record written; ``ferr`` high; the control core registers it into ``mip`` bit 16
5        record valid (``STATUS.VALID``, ``REC_*``); the interrupt pending in ``mip``
=======  ==============================================================================

Five cycles, one to spare. The interrupt path does not wait for allocation, so ``ferr`` meets
the target in every case; the record meets it unless another fatal or lower-index
uncorrectable event is held in the same cycle (each such event adds one cycle). ``ferr`` needs
``IRQ_ENABLE.UNCORR``, which is set at reset. The test plan measures from the TCM acceptance of
an access to a word injected with a double error (``INJ_CTRL[1]``) to ``mip`` bit 16 and
``REC_SOURCE.VALID``.

Error injection
---------------

==  =============================  ==================================  =========================
k   array                          owner (performs on its next write)  bits of the stored word
==  =============================  ==================================  =========================
0   ITCM                           TCM subsystem                       72 (64 data, 8 check)
1   DTCM (either bank)             TCM subsystem                       39 (32 data, 7 check)
2   instruction cache tags         instruction cache (line fill)       tag and parity bits
3   instruction cache data         instruction cache (line fill)       data and parity bits
4   data cache tags                load-store unit                     tag and parity bits
5   data cache data                load-store unit                     data and check bits
6   compute register files         compute pipeline (any hart)         33 (32 data, parity)
7   context queue, copy A          context transfer queue (push)       32
8   predictor arrays               compute front end                   entry and parity bits
9   store buffer                   load-store unit                     entry and parity bits
==  =============================  ==================================  =========================

"The next write" is the next write into the array after ``ARM`` is seen, by any requester (for
the TCMs, after the zero fill). A bit index past the word's width inverts nothing and the
injection still completes. An injection is performed once; the error appears when the word is
next read, and is then reported and logged like a natural one. Registers 8 and 9 (predictor,
store buffer) cover the arrays that the register map protects beyond the TCMs, caches,
register files and queue.

Corner cases
------------

* All inputs firing in one cycle: every event is counted at once; the holds drain one per
  cycle, fatal and uncorrectable first; none is lost unless its input fires again before its
  hold drains, which is then flagged by ``OVERFLOW``.
* A control-core voter disagreement in every cycle (an upset storm): one correctable record,
  then every further one is either a new record (while banks are free) or an overflow; the
  counter counts all; uncorrectable events still get banks by rule 2.
* An event and a ``REC_CLEAR`` of the bank it would use: the clear takes effect at the end of
  the cycle; the allocation in the same cycle sees the bank still valid and uses another.
* Core-domain reset: every record, counter and register is reset; the watchdog re-raises its
  still-set timeouts (``doc/units/wdt.rst``).

Assertions
----------

At most one bank written per cycle; a bank written only when free, overwritten only by a higher
severity, or updated only in its overflow count; ``ferr`` high only with an enabled cause;
``err_uncorrectable_o`` and ``err_fatal_o`` consistent with the valid records; counters never
wrap; response exactly one cycle after each request; known outputs.

Not built
---------

Everything on this page. No RTL, no tests. The record banks are plain flops (the unit is not
triplicated); an upset in a record corrupts one record only.
