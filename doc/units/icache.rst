Instruction cache
=================

The instruction cache (``idscp_icache``) serves the compute front end's 8-byte fetches. It
caches the memory window (``0x8000_0000`` to ``0xFFFF_FFFF``) in ``Cfg.IcacheBytes`` with
``Cfg.IcacheWays`` ways of 32-byte lines, passes fetches from the ITCM region to the TCM
subsystem uncached, and answers fetches from any other region with an instruction access
fault. Tags and data carry parity; a parity error invalidates the line, the fetch is retried
and the line refetched, and a correctable error event is raised. One refill per hart may be
outstanding, so a miss of one hart does not stop the others from hitting.

Files (``rtl/icache/icache.f``, dependency order):

=========================  ===================================================================
module                     function
=========================  ===================================================================
``idscp_icache_pkg``       line geometry, refill engine states
``idscp_icache``           request and lookup stages, response, TCM bypass, error events,
                           invalidation walk, replacement state, failed-refill records
``idscp_icache_refill``    one refill engine per hart, AXI4 read address and data channels,
                           data RAM writes
``idscp_icache_way``       one way: metadata RAM and data RAM (``idscp_ram_2p`` each) with
                           parity generation and check
``idscp_icache_inj``       error injection: the bits inverted in the next tag validation or
                           refill beat, the done pulses
``idscp_icache_scrub``     background scrubber: position, gap timer, check of a set's words,
                           its events and its waiting invalidation
``idscp_icache_wport``     per-way metadata write ports (walk, parity invalidation, scrubber,
                           engines) and the parity invalidations a lookup's or the
                           scrubber's read cannot yet see (``c1_inv_ways``)
``idscp_icache_wake``      the wake of each hart after ``hit = 0``: its wait, line and
                           blocking condition
``idscp_icache_itcm``      ITCM bypass: one fetch entry per hart, the round-robin head of
                           the waiting entries, the TCM request and the ITCM answer
=========================  ===================================================================

Parameters
----------

``Cfg`` (default ``ServerMain``): ``NumHarts`` 1 to 4, ``IcacheBytes`` a power of two,
``IcacheWays`` 1 or 2, ``LineBytes`` 32, at least 2 sets, and ``ItcmBytes``/``DtcmBytes`` for
the region decode. server-main: 16 KB, 2 ways, 256 sets, 18-bit tags; bringup-min: 1 KB, 1
way, 32 sets, 21-bit tags.

Ports
-----

=====================  =====  ======================  ==========================================
port                   dir    type                    description
=====================  =====  ======================  ==========================================
``clk_i``, ``rst_ni``  in     logic                   ``clk_core``, asynchronous reset
**front end**
``ic_req_valid_i``     in     logic                   fetch request
``ic_req_ready_o``     out    logic                   low during the invalidation walk and in
                                                      the scrubber's urgent cycle; from flops
``ic_req_i``           in     ``ic_req_t``            8-byte aligned address, hart
``ic_rsp_valid_o``     out    logic                   exactly one cycle after acceptance
``ic_rsp_o``           out    ``ic_rsp_t``            hart, hit, rdata, err
``ic_wake_o``          out    [NumHarts]              the hart may retry after ``hit = 0``
**hart control**
``hart_cancel_i``      in     [NumHarts]              level: the hart is cancelled (restart)
``hart_idle_o``        out    [NumHarts]              nothing of the hart pending (an orphaned
                                                      refill excepted)
**invalidation**
``inv_req_i``          in     logic                   pulse: invalidate every line
``inv_busy_o``         out    logic                   from the pulse to the end of the walk
**TCM requester**
``tcm_req_valid_o``    out    logic                   a waiting entry's read, or an ITCM-region
                                                      fetch in its request cycle
``tcm_req_ready_i``    in     logic                   grant
``tcm_req_o``          out    ``idscp_tcm_req_t``     read of the 64-bit lane, src SrcHart/hart
``tcm_rsp_valid_i``    in     logic                   one cycle after the grant
``tcm_rsp_i``          in     ``idscp_tcm_rsp_t``     rdata, err, poison
**AXI4 client**
``axi_req_o``          out    ``axi_mgr_req_t``       read address channel and ``r_ready`` only
``axi_rsp_i``          in     ``axi_mgr_rsp_t``       ``ar_ready``, R channel
**errors**
``inj_i``              in     ``idscp_err_inj_t``     [2]: ``IcacheInjTag`` (``InjIcacheTag``),
                                                      ``IcacheInjData`` (``InjIcacheData``)
``inj_done_o``         out    logic                   [2]: registered pulse, injection done
``err_o``              out    ``idscp_err_event_t``   [3]: ``IcacheErrTag``, ``IcacheErrData``,
                                                      ``IcacheErrRefill``; from flops
**scrubber**
``scrub_en_i``         in     logic                   ``CACHE_SCRUB_CTRL.IC_EN``, from a flop
``scrub_interval_i``   in     [16]                    ``CACHE_SCRUB_CTRL.INTERVAL``, from flops
=====================  =====  ======================  ==========================================

Front-end port timing
---------------------

Cycle 0: a request is accepted when ``ic_req_valid_i && ic_req_ready_o``. Cycle 1:
``ic_rsp_valid_o`` is high with ``ic_rsp_o.hart`` of the request and one of:

* ``hit = 1, err = 0``: ``rdata`` is the 8-byte word;
* ``hit = 1, err = 1``: instruction access fault (device window, DTCM, peripherals,
  unmapped, an ITCM ``err`` or ``poison``, or a bus error on the refill of this line by this
  hart);
* ``hit = 0``: not served. ``ic_wake_o[hart]`` pulses for one cycle, at the earliest in the
  cycle after the response, once the condition that blocked the fetch is gone: the ITCM did
  not serve the fetch (wake once the hart's ITCM entry no longer waits, see `ITCM bypass`_),
  the line missed, a refill of the line ran, both ways of the set
  were being refilled, the hart's engine was busy, or the invalidation walk ran (for a
  memory-window fetch the wake comes when the hart's engine is Idle, no engine refills the line,
  at least one way of its set is not being refilled and no walk runs). Every ``hit = 0`` is followed by a later wake; two ``hit = 0``
  answers for one hart before its wake give one wake (with the condition of the newer one). A
  wake for an earlier answer can fire in the cycle of a newer ``hit = 0`` of the same hart;
  the newer answer then gets its own later wake.

``inv_req_i`` in cycle *i*: ``inv_busy_o`` is high from *i* until the last walk cycle
(*i* + Sets); requests are not accepted from *i* + 1 to *i* + Sets. A fetch accepted in *i* is
ordered before the invalidation. The walk also runs after reset.

Outside the walk ``ic_req_ready_o`` is low for single cycles only: the cycle in which the
background scrubber's wait has run out takes the RAM read (see `Background scrubber`_). Such a
cycle comes at most once in every ``max(INTERVAL, 2) + CacheScrubMaxWait`` cycles (80 at the
reset value of ``INTERVAL``), and only after ``CacheScrubMaxWait`` cycles in which the scrubber
requested and a lookup read the RAMs; the next cycle is ready again. A fetch that is not
accepted is not lost: the front end keeps requesting (the request is accepted or replaced by
a newer one of its choice in a later cycle). ``ic_req_ready_o`` is a NOR of two registers (the
walk state and the scrubber's urgent flag), so it reaches the front end early.

Pipeline
--------

======  ======================================================================================
cycle   what it holds and does
======  ======================================================================================
C0      Region decode of the request address. Memory window: read the tag and data RAMs of
        every way at the set (tag) and set/word (data) index. ITCM: drive the TCM request
        combinationally from the fetch request. Compare the request's set with the sets of
        the parity invalidations that its RAM read cannot see (see `Errors`_). Registers
        ``c1_valid/hart/addr/region``, whether the TCM granted, and ``c1_inv_ways`` (ways
        of the set whose parity invalidation is pending).
C1      Parity check of each way's tag word and data word in parallel with the tag compare,
        one-hot way select, data select, response. A way in ``c1_inv_ways`` counts as
        invalid. On a miss: refill allocation decision, victim choice (first invalid way,
        else the least recently used one, among the ways no refill fills), wake condition and
        error event, all registered; the replacement bit of the set is updated.
======  ======================================================================================

Longest logic (slow corner, 2.5 ns): C0: 32-bit region compare into the RAM read enable and
the TCM request (0.4 ns); the pending-invalidation check (two set compares of the request
address, 8 bits at server-main, 0.3 ns, after the front end's select at about 0.7 ns; and
C1's failing-way mask, which is ready about 1.2 ns into the cycle) ends in ``c1_inv_ways``,
about 1.4 ns. C1: RAM clock-to-output (macro, about 0.5 ns), 21-bit tag compare (0.5 ns),
way select and 2:1 data select (0.3 ns), 33-input parity tree per 32-bit half in parallel
(0.5 ns; the two parity bits of the word come from the metadata word through a 4:1
multiplexer on the registered word index, in parallel with the data RAM output), response
select with the TCM data (0.2 ns); the miss decision ends in registers: the line and set
compares against the refill engines (27 and 8 bits) use registers only and run in parallel with
the RAM access, so what follows the hit is the allocation AND, the victim choice (the set's
replacement bit is a 256:1 multiplexer of flops on the registered set, also in parallel) and the
engine registers' enables, about 0.4 ns. The pending-invalidation check
adds one input, from the ``c1_inv_ways`` register, to the AND gate that forms each way's
valid-and-good term in C1; there is no compare in C1 for it.

Cross-unit path: the ITCM request is combinational from the front end's thread select (about
0.7 ns) through the region decode (0.4 ns), or from the waiting entry's registers, into the
TCM subsystem's arbiter and RAM address in the same cycle, as the TCM port's one-cycle
response requires; it is the path to watch in synthesis. The memory-window RAM address comes
from the same select without the decode.

Arrays
------

Per way one metadata RAM and one data RAM (``idscp_ram_2p`` each, words written whole).

* Metadata word of a set, ``TagW + 10`` bits: bits ``TagW - 1`` to 0 the tag (address bits 30
  down to 5 + log2(Sets); bit 31 is 1 for every cacheable address), bit ``TagW`` valid, bit
  ``TagW + 1`` even parity over valid and tag, then two parity bits per 8-byte word of the line:
  bit ``TagW + 2 + 2k`` the parity of bits 31:0 of word *k*, bit ``TagW + 3 + 2k`` that of bits
  63:32. The tag parity covers the valid bit, so an upset of an invalid entry is found as well.
  One set per RAM row (``Sets`` rows of ``TagW + 10`` bits), so a row is written whole and a
  read of one set never reads the row of another set's write.
* Metadata write register: a metadata write (``meta_we``, its set and word) is registered in
  the way and reaches the RAM one cycle later, so the macro's address and data pins are
  driven from flops, not from the write-port arbitration (a gate deep in that arbitration
  driving the macro pins took 1.5 ns in the whole-top synthesis of commit ``c1689c5``,
  synthesis page). The RAM's output for a read of the row being written is undefined (common
  cells, "RAM wrappers"), so the way compares a read's set with the registered write's set
  and, when they are equal, returns the registered word instead of the RAM output (a flop
  selects it with the RAM output, one 2:1 multiplexer on the tag path); the registered word
  is the whole row. A read in the cycle of ``meta_we`` reads the word before the write. Seen
  from the ports, a write is visible to every read issued after the write's cycle.
* Data RAM: ``4 Sets`` words of 64 bits (set, word). Data parity is per 32 bits, kept in the
  metadata word.

Lookups and the scrubber use the read ports; refills, invalidations and the walk use the write
ports. No read relies on a RAM output for the word written at the same edge: the metadata
read of that set takes the registered word (above), and a data word written by a refill beat
belongs to a victim whose metadata was written invalid before the first beat, so a lookup or
scrubber read of it in that cycle finds the way invalid and uses no data (assertion
``DataRdwUnused``). The replacement bits and the other state are flops.
A line's data parity reaches the metadata with its tag validation: the refill engine keeps the
parity of each beat it writes and writes the whole word (tag, valid, the eight parity bits) in
Valid, so a line's tag and data parity become visible together.

Write ports: each way's metadata RAM has its own write port, arbitrated on its own, one write
per way and cycle: the invalidation walk (every way at once) has the highest priority, then a
parity invalidation of that way, then the refill engines that write that way, in hart order
(fixed priority). An engine waiting for its way's port holds up no write to another way: an
engine validating way 0 and another invalidating way 1, or a parity invalidation of way 1, are
written in the same cycle. Data writes come only from R beats, at most one per cycle.

RAM macros (asap7, ``syn/ram/idscp_ram_macro_pkg.sv``): the metadata RAM, 256 x 28 bits at
server-main, and the data RAM, 1,024 x 64 bits, map to the 1R1W register file
``fakeregfile_128x64``: two macros for the metadata (two banks of 128 rows; a flop holding the
bank of the last read drives the 2:1 output select ahead of the forwarding multiplexer) and
eight for the data of each way. Both are written whole, so the macros' mask pins are
constants. Counted by a Yosys elaboration of ``idscp_icache`` with the asap7 RAM wrappers
(``syn/ram/ram.f``) and the macros as black boxes:

=============  ===========================  =================  ===============================
config         macros                       macro bits         bits used
=============  ===========================  =================  ===============================
server-main    20                           163,840            145,408 (88.8 %)
bringup-min    1 (data); the metadata,      8,192              8,192 (100 %)
               32 x 31 bits, stays in
               flops (below the wrappers'
               macro threshold)
=============  ===========================  =================  ===============================

Why this layout: a data word carrying its own parity (66 bits) needs two 64-bit macro columns,
and a tag RAM of 256 x 20 bits per way two macros of 128 x 64; counted the same way, that
layout takes 36 macros at server-main (2 at bringup-min) with 49.3 % of their bits used. Two
sets per metadata row (one 128 x 64 macro per way, 18 macros in all) would save two macros
(550 square microns of library area) but make a lookup of one set read the row that a write of
the neighbouring set changes in the same cycle: its output is undefined there, and the write
does not hold the other half (every metadata write is a whole set word), so such a lookup
would have to be answered ``hit = 0`` and retried, against the hit-under-miss rule of this
page. Synthesis of the unit with this layout: `Status`_.

Refill
------

One engine per hart (``idscp_icache_refill``), states:

=========  =================================================================================
state      function
=========  =================================================================================
Idle       free
Inval      write the victim's tag invalid (waits for its way's write port)
Addr       request the AXI4 read address register (round-robin between engines)
Data       receive four R beats, write each into the data RAM of the victim way
Valid      write the metadata word: tag valid and the line's data parity (waits for its way's
           write port); skipped after a bus error or an invalidation that arrived during the
           refill
Done       one cycle in which the line and its way still count as busy, so that a lookup that
           read the old tag in the validating cycle neither allocates the line twice nor picks
           the way just filled as its victim
=========  =================================================================================

A miss allocates the hart's engine when the engine is Idle, no engine (of any hart) refills the
same line, at least one way of the set is not being refilled by an engine, and no invalidation
walk runs; otherwise the fetch waits (``hit = 0``). So a second miss to a line being refilled
waits for it, refills of different lines of one set run at the same time in different ways,
and two refills never write the same way of a set (with one way, refills of one set are still
one at a time). Hits to the other ways of a set being refilled, and to every other set,
continue. The victim is chosen among the ways of the set that no engine fills: the first
invalid way (a way with a tag parity error counts as invalid), else the least recently used
way. After a data parity error the failing way is the victim (if an engine fills it, the fetch
waits instead).

Replacement (two ways): one bit per set, reset to 0, names the least recently used way. A hit
(without a data parity error) makes its way the most recently used; an allocation makes its
victim the most recently used. Direct-mapped (bringup-min): the set's only way.

AXI4: AR with ID ``{IdClassIcacheRefill, hart}``, the 32-bit line address zero-extended,
``len = 3``, ``size = 3`` (8 bytes), INCR, ``cache = 1111``, ``prot = 100`` (instruction);
held until ``ar_ready``. ``r_ready`` is always high. AW and W are never driven;
``b_ready`` is high. A beat with SLVERR or DECERR, or with the RUSER poison bit (AXI4 manager
page), marks the refill failed: the line is not validated and the hart's next miss on that line
is answered ``hit = 1, err = 1`` (a per-hart record, cleared by that answer, by the hart's next
refill, by an invalidation or by a cancel of the hart). The AXI4 manager reports the error.

RLAST is checked against the beat count: RLAST before the fourth beat ends the burst early,
a fourth beat without RLAST makes the engine take and drop the surplus beats (not written) until
the beat with RLAST. Either fails the refill like a bus error, so a wrong burst length gives an
access fault, never a corrupt line or a hang, and raises one ``IcacheErrRefill`` event
(``ErrSrcBusRead``, ``SevUncorrectable``, the line address, requester ``{SrcHart, hart}``,
syndrome bit 0 short, bit 1 long).

Hart cancel
-----------

``hart_cancel_i[h]`` is a level from the hart run controller, high while the hart is held for
its restart. While it is high:

* the hart's fetches are accepted and answered ``hit = 0`` with no wake, no RAM read, no TCM
  request, no allocation and no error event (the hart is in reset and refetches after it);
* its failed-refill record and its pending wake are cleared; ``ic_wake_o[h]`` stays low;
* its refill engine is dropped before its AR is sent (Inval, Addr: back to Idle; the victim
  way stays invalid, which is harmless). After the AR, the engine is orphaned: it stays busy,
  takes the remaining beats of its burst by ID (writing them into the victim way, whose tag is
  invalid), never validates the line and records no failure. ID ``{IdClassIcacheRefill, h}``
  is therefore not reused until the late burst has ended: the restarted hart's first miss
  waits (``hit = 0``, wake when its engine is free), exactly as for a busy engine.

The victim way of a refill is invalidated before its first beat, and the line and the way
count as being refilled for every hart until the engine is Idle, so no hart can hit or choose
the way being filled, a second miss of the line waits, and hits of other harts on the other
ways of the set return their data while an orphaned refill fills its way.

``hart_idle_o[h]`` is high when the hart's engine is Idle or orphaned, no wake is pending, no
failed-refill record is held and no fetch of the hart (not cancelled) is in C1; it is combined
from registers.

Invalidation
------------

The walk writes invalid tags to every way of one set per cycle. A refill in progress when
``inv_req_i`` arrives writes its data but is not validated. During the walk a missing lookup
waits.

Errors
------

``err_o[IcacheErrTag]`` (``ErrSrcIcacheTag``) and ``err_o[IcacheErrData]``
(``ErrSrcIcacheData``), registered, one event per port and cycle: ``SevCorrectable``, address =
the line address of the lookup zero-extended, requester = ``{SrcHart, hart}``, syndrome: tag
errors bits 1:0 = mask of the failing ways; data errors bits 1:0 = failing 32-bit halves, bit 4
= the way. A tag parity error invalidates that way; a data parity error on the hit way answers
``hit = 0``, invalidates the line and refills it if the hart's engine is free (else the retry
refills it). When a tag and a data error occur in one lookup, both are reported, each on its
port, in the same cycle. ``err_o[IcacheErrRefill]``: see `Refill`_.

One upset gives one event. A failing way found in C1 of cycle *t* (tag or data) is written
invalid in *t* + 1 (on the way's write port; the RAM is written in *t* + 2); a lookup of the
same set whose RAM read is in *t* (its C1 is the cycle of the write) or in *t* + 1 gets the
word before the invalidation and would find the same upset again, whether from the same hart
or another. In C0 each memory-window request's set
is compared with the set of the current C1 (its failing ways are written in the next cycle)
and with the set of the parity invalidation written in this cycle; the matching ways are
registered as ``c1_inv_ways`` and count as invalid in that lookup's C1: no hit, no tag or
data error, no event and no second invalidation. The lookup answers as it would after the
invalidation (a miss when the masked way held the line, which allocates a refill into that
way or waits for the refill the first lookup started; a hit on another way otherwise), so
the line is invalidated once and refetched. The data parity error has the same window (the
tag write that invalidates the hit way is the same port and the same timing) and is handled
by the same check; refill data writes cannot race a lookup of the word, because the victim's
tag is written invalid before the first beat.

Background scrubber
-------------------

An upset of a line that no hart fetches again would stay in the array unreported. The
scrubber (``idscp_icache_scrub``) reads every word of every way in the background, checks it
as a lookup does and invalidates and reports what fails; the line is clean (the cache is read
only), so a later fetch refills it from memory.

* Order: read *k* (0 to ``4 Sets`` - 1) reads set *k* / 4 (the metadata word of every way) and
  data word *k* mod 4 of every way, through the lookup's read ports. After the last read it
  starts again at read 0; after reset it starts at read 0. A sweep is ``4 Sets`` reads: 1,024 in
  server-main, 128 in bringup-min.
* Port use: the scrubber's request is a register. Its read is taken in C0 when no lookup
  reads the RAMs in that cycle (no accepted memory-window fetch of a hart that is not
  cancelled), or in its urgent cycle (below); no read is requested during the invalidation
  walk. The RAM address is the lookup's when it reads, else the scrubber's (the select is the
  lookup's read enable, which the RAMs need anyway: one 2:1 multiplexer level on the read
  address).
* Bounded wait: a cycle in which the scrubber requests and a lookup reads is a denied cycle.
  After ``CacheScrubMaxWait`` (64, ``idscp_pkg``) denied cycles of one request, a flop set at
  the end of the last of them (the urgent flag) makes the next cycle the scrubber's: in it
  ``ic_req_ready_o`` is low, no fetch is accepted (ITCM fetches included: the ready cannot
  depend on the address without a late path), and the scrubber reads. The decision comes from
  registers only, so no request signal of the cycle reaches the read select or the ready. The
  fetch waits one cycle (`Front-end port timing`_); the next request then counts from zero
  again. A request withdrawn (``IC_EN`` cleared, the walk) clears the count and the flag.
* Rate: the next request comes ``max(INTERVAL, 2)`` cycles after a taken read (so the check of
  a read always comes before the next read), while ``IC_EN`` is set; the read is taken at most
  ``CacheScrubMaxWait`` cycles later, whatever the lookups do. So a read is taken at most every
  ``max(INTERVAL, 2) + CacheScrubMaxWait`` cycles under any fetch load, and a sweep takes at
  most ``4 Sets (max(INTERVAL, 2) + CacheScrubMaxWait)`` cycles plus one read for each error
  found (and the wait of its invalidation for a free metadata write port, below): 81,920
  cycles in server-main and 10,240 in bringup-min at the reset value 16 of ``INTERVAL``. On an
  idle port it takes ``4 Sets max(INTERVAL, 2)`` cycles plus one read for each error: 16,384 and
  2,048 cycles.
* Cost: a fetch waits only in an urgent cycle, at most one cycle in every ``max(INTERVAL, 2) +
  CacheScrubMaxWait`` (1/80 of the fetch slots of a port busy in every cycle at the reset
  interval, 1/66 at the fastest rate), and only when the port was busy in all of the 64
  cycles before it. The bound 64 keeps the sweep under load within five times the idle sweep
  at the reset interval while costing a saturated port at most 1.25 % of its slots; the
  benchmarks' figures with it are in the test plan ("Benchmarks").
* Check (the cycle after the read, the scrubber's C1; a lookup is never in C1 then): a way
  whose tag word fails its parity is a tag error; a way that is valid with good tag parity and
  whose data word fails either of its two parity bits is a data error. Not checked: ways that
  a refill engine fills at that set (their metadata is rewritten by the refill), and ways whose
  parity invalidation by a lookup the read could not see (the lookup's C1 in the read cycle and
  the invalidation written in the read cycle, the window of `Errors`_). The data of an invalid
  way is not checked: an invalidation writes the line's data parity as zero, so it carries no
  check.
* Report: a tag error raises one ``IcacheErrTag`` event (``ErrSrcIcacheTag``,
  ``SevCorrectable``, address ``{1, stored tag of the lowest failing way, set, 00000}``, so an
  upset tag bit shows in the address; syndrome bits 1:0 the mask of failing ways); a data error
  one ``IcacheErrData`` event (``ErrSrcIcacheData``, ``SevCorrectable``, address of the 8-byte
  word ``{1, stored tag, set, word, 000}``, syndrome bits 1:0 the failing halves, bit 4 the
  way), for the lowest failing way only. Both have requester ``{SrcScrub, 0}`` and leave
  through the same event registers as a lookup's, one cycle after the check; a lookup and the
  scrubber never report in the same cycle. A tag and a data error of one read are both
  reported.
* Invalidation: the failing ways (tag errors and the reported data way) are written invalid at
  the lowest priority of each way's metadata write port: after the walk, a lookup's parity
  invalidation and the refill engines, so the scrubber never delays a refill's metadata write
  and never takes a cycle from a lookup. The invalidation waits in a register until its way's
  port is free; a refill engine that writes that set and way meanwhile (its invalidation or its
  validation) replaces it, and the walk drops it. While it waits the scrubber requests no read.
* Repeat: after an error the position does not advance, so the next read repeats the same word
  after the invalidation; a second failing way of the same data word is found then.
* Lookups: a lookup whose C0 is in the scrubber's check cycle, or that reads a set whose
  scrubber invalidation waits or is being written, treats those ways as invalid
  (``c1_inv_ways``, the mechanism of `Errors`_): no hit, no event, no second invalidation; the
  miss refills the line. So one upset gives one event whether a lookup or the scrubber finds it
  first.

Longest logic added: C0, the 2:1 multiplexer on the RAM read address and the OR of the lookup
and scrubber read enables after the lookup's read enable (about 0.1 ns); the scrubber's C0 set
compares (from registers and the scrubber's registered set) run in parallel. The urgent flag
is a register that enters the ready (and through it the lookup's read enable) as one gate
input; the wait counter's update takes the cycle's grant into a register only. C1: the
scrubber's check uses the lookup's parity outputs and ends in registers (the event, the waiting
invalidation, the position): an AND per way and a priority pick of two ways. The set compare of
the scrubber's failing ways against a lookup's C0 set joins the existing pending-invalidation
check as one more OR input into ``c1_inv_ways``.

Error injection
---------------

``inj_i[IcacheInjTag]`` and ``inj_i[IcacheInjData]`` come from the error management unit's
``INJ_CTRL`` registers ``InjIcacheTag`` and ``InjIcacheData`` (error management unit page,
"Error injection"). While ``arm`` is high, the next tag validation of a line fill stores its
tag word ``{parity, valid, tag}`` (bit 0 = tag bit 0, bit ``TagW`` = valid, bit ``TagW + 1`` =
parity; when two ways are validated in one cycle, the lower way), or the next refill data beat
stores its data word ``{parity 63:32, parity 31:0, data}`` (bits 0 to 63 data, 64 and 65
parity: the two bits the engine keeps for the word's metadata), with bit ``bit_a`` (and
``bit_b`` when ``double_err``) inverted. ``inj_done_o`` pulses one cycle after that write; the array ignores
``arm`` from the write until ``arm`` falls, so one arm gives one injection. A bit past the word
inverts nothing and still completes. A single inverted bit is found by the next lookup of that
word as a parity error (reported and refetched as above); two inverted bits in one parity group
are not detectable by parity.

ITCM bypass
-----------

Fetches in the configured ITCM go to the TCM subsystem's compute fetch port (``cmp_if``) as
reads of the 64-bit lane (``we = 0``, ``be = FF``, src ``{SrcHart, hart}``), through one
*entry* per hart (``idscp_icache_itcm``): Idle, Wait (a fetch of the hart was not served; its
word waits for the port), Fill (the TCM took the entry's read in the cycle before; the data
come in this one) or Ready (the word is held for the hart's next fetch of it).

* The port, cycle 0: while some entry waits, the request is the read of the *head* entry, from
  registers, in every cycle until the TCM takes it. The head is a round-robin pointer over the
  waiting entries: it stays on its entry until the TCM takes that entry's read or the hart is
  cancelled, then moves to the next waiting entry after it in hart order (to itself when no
  other waits; an entry whose hart's newer word came with its grant waits again, behind the
  others). While no entry
  waits, the request is the accepted fetch itself, in its cycle 0, if its hart's entry is Idle.
* The answer, cycle 1: ``hit = 1`` with the TCM data when the TCM took the fetch in cycle 0,
  or with the entry's word when the hart's entry was in Fill or Ready with the fetch's address
  in cycle 0 (the entry then becomes Idle); ``err`` = ``err | poison`` of the read. Any other
  ITCM fetch is answered ``hit = 0``: refused by the TCM, not sent because an entry waits or
  because its hart's entry holds another word.
* A fetch answered ``hit = 0`` makes its hart's entry wait for its word (the address of the
  fetch; an entry that already waits takes the newer word and keeps its turn), unless the
  entry is in Fill or Ready with the same word, or the fetch was sent in the cycle of its
  hart's own ``hit = 0`` answer: the front end drops that request (front end page, "Redirects,
  misses, wakes and errors"), and it must not take the entry from the word the hart asks for
  again after its wake. The entry takes the TCM's response in the cycle after its grant (Fill,
  then Ready). The hart's wake comes in the first cycle after the ``hit = 0`` answer in which
  its entry does not wait; the front end's fetch of the word after the wake is then served
  from the entry.
* ``hart_cancel_i[h]`` drops the hart's entry (Idle) and withdraws its read in that cycle;
  ``inv_req_i`` drops every entry in Fill or Ready (a read taken in the cycle of the pulse is
  kept: it reads the ITCM after the invalidation's point in order), so no word read before a
  FENCE.I is answered after it.

Bound: let *W* be the longest wait of a compute fetch request that is presented in every cycle
(TCM subsystem page, "Arbitration": with *L* = ``TCM_STARVE_LIMIT`` (0 taken as 1), *W* = *L* +
4 when no compute data request reads the ITCM and nothing writes it; in general *W* = *L* + 12
+ 3 *E*, *E* the write-back busy cycles, since a holding of ``cmp_d`` or the scrubber delays
the port at most 4 + *E* cycles: while ``cmp_d`` holds and does not request, this port is
granted in its place). A fetch answered ``hit = 0`` in cycle 1
(request in cycle 0) has its entry waiting from the end of cycle 1; at most ``NumHarts`` - 1
other entries are taken before it, one after the other, each within *W* cycles of being the
head, so its read is taken at the latest in cycle 1 + ``NumHarts`` *W*, and its wake comes at
the latest in cycle 2 + ``NumHarts`` *W*: 50 cycles in server-main and 26 in bringup-min at the
reset value *L* = 8 with no compute data read of the ITCM and no write to it (*W* = 12). This
holds whatever the phase of the other requesters' (the control core's) use of the ITCM, because the waiting read is presented in
every cycle until it is taken and the turn moves only with a grant. Harts fetching from the
memory window are not held up by the entries (hit under miss).

Timing: the TCM request valid is the OR of a register term (some entry waits, its hart not
cancelled) and the fetch term of before, ANDed with two register terms (no entry waits; the
hart's entry is Idle, a 4:1 select on the request's hart); the address and hart pass a 2:1
multiplexer whose select is a register (about 0.1 ns added ahead of the TCM's decode). The
TCM's ready enters only the entry and head registers, through the last select of each (the
round-robin pick over the other waiting entries does not depend on it). The entry compare (29
address bits, about 0.4 ns after the request registers) ends in a cycle-1 register.

Assertions
----------

No failing way (event or invalidation) is found for a set and way whose parity invalidation is
written in the lookup's C1 or was written in its C0 (``NoRepeatPerrInvInC1``,
``NoRepeatPerrInvInC0``, per way, from the tag write registers; these, the metadata-write
grant checks and ``ScrubInvLowest`` are in ``idscp_icache_wport``, the wake checks in
``idscp_icache_wake``, the ITCM entry checks in ``idscp_icache_itcm``: the head on a waiting
entry, at most one entry in Fill, a TCM response exactly after each grant, a waiting entry
presented until it is taken, no request for a cancelled hart). One-hot way hit, one-hot
tag-write, allocation and AR grants, AR held until ready, a data RAM word read in the cycle a
refill beat writes it followed by an invalid or failing metadata word (``DataRdwUnused``, in
``idscp_icache_way``), R beats only for an engine in Data with ``last`` on
the fourth, TCM response exactly when a request was granted, a wake pending after every ``hit = 0``,
request hart in range and address aligned, known outputs; no wake, TCM request, allocation or
AR for a cancelled hart; per way one-hot metadata-write grants, a grant only to a requesting
engine; no allocation of a line being refilled or of a way being filled (``AllocLineFree``,
``AllocWayFree``). Scrubber: the port is not ready only in the walk or in an urgent cycle
(``NotReadyOnlyInWalkOrUrgent``), an urgent cycle is never followed by another
(``UrgentOneCycle``), and the urgent cycle outside the walk is a scrubber read with the port
not ready (``ScrubUrgentReads``); in ``idscp_cache_scrub_seq`` the urgent flag only with a
request, at most ``CacheScrubMaxWait`` denied cycles of one request, and a grant in every
urgent cycle outside the walk (``UrgentNeedsReq``, ``WaitBounded``, ``UrgentGranted``).

Status
------

One set per metadata RAM row (`Arrays`_) is built. What ran on it (2026-12-20): ``make lint``
and ``make elab`` in both configurations; ``IDSCP_NPROC=2 python3 dv/run_tests.py --tb icache
--jobs 2``, 49 passed (every line of the list, with and without ``+axi_hostile``, among them
the ten ``.ram_rdw`` and ``.hostile_rdw`` lines, which read random data for every RAM read of
a word written at the same edge; test plan, "RAM models that behave like the macros"); at the
top level ``top_crc4``, ``top_demo`` (with their hostile lines and the QEMU comparison of
``top_demo``) and ``top_scrub`` in both configurations, and the SEU sample line
``top_seu_arr_icache_data``. The same ``.ram_rdw`` and ``.hostile_rdw`` lines failed on the
design with two sets per row (unexpected ``ErrSrcIcacheTag`` events, in the scrubber's line
an ``ErrSrcIcacheData`` event of the scrubber at a garbage address, and ``WayHitOneHot``).
``make synth UNIT=idscp_icache NUM_CORES=1`` (server-main): 10,066 cells with 20 macros,
6,794 square microns (standard cells 1,290, macros 5,504), worst setup slack +601.7 ps at the
slow corner (``hart_cancel_i`` into the data macros' read address, the last gate driving 20
macro pins unbuffered before placement), register to register +1,267.8 ps; the target then
fails its triplication check, which finds no triplicated register in this unit (synthesis
page, "Triplication on the netlist"). Not run with it: the whole-top synthesis, formal
proofs, the other top-level tests.

The ITCM entries (`ITCM bypass`_) are built. What ran on them (2026-12-20): ``make
lint-verilator``, ``lint-slang``, ``lint-format`` and ``make elab`` in both configurations;
``IDSCP_NPROC=2 python3 dv/run_tests.py --tb icache --jobs 2``: 40 passed, 3 known failures
(known-issues list), among them ``icache_itcm_wait`` (longest wake 13 cycles against the bound
17 in server-main, 6 against 9 in bringup-min; 749 to 750 words served per hart in
server-main); at the top level ``top_itcm_fair``, ``top_boot``, ``top_demo``, ``top_crc4``
(both configurations), ``top_bench_ipc1`` and ``top_bench_ipc4`` (``crc32_ipc_1hart`` 0.768,
``crc32_ipc_4hart`` 1.000). In ``top_itcm_fair`` each of the four harts of server-main made 145
iterations in the window (at least 64 required), 580 in all; before the entries one hart made
867 and the three others none. Not run with them: synthesis, formal proofs, the other
top-level tests.

The scrubber's bounded wait (`Background scrubber`_) is built. What ran on it (2026-12-19):
``make lint`` and ``make elab`` in both configurations; ``IDSCP_NPROC=2 python3
dv/run_tests.py --tb icache --jobs 2``, 26 passed, among them ``icache_scrub_busy`` (test
plan); at the top level ``--test top_scrub`` (both configurations) and ``--test bench``
(test plan, "Benchmarks"). Not run with it: synthesis, formal proofs, the other top-level
tests.

The background scrubber (`Background scrubber`_) is built. What ran on it: ``make lint`` and
``make elab`` in both configurations, all 20 earlier ``--tb icache`` lines (the scrubber off)
and ``icache_scrub`` and ``icache_scrub_traffic`` in both configurations (test plan). Not run
with it: synthesis, and the top-level tests (where it is on from reset). Built as described above. What ran before the scrubber: Verilator ``-Wall`` and ``slang``
lint of the top level
in both configurations, ``make elab`` and the Verible format check;
``python3 dv/run_tests.py --tb icache`` (20 passed: 14 in both configurations, plus
``icache_lru`` and ``icache_same_set`` in both and ``icache_tag_port`` and ``icache_perr_both``
in server-main): the earlier tests and ``icache_cancel`` (a refill of hart 0 in flight with
300-cycle read latency while hart 1 keeps fetching lines of the same set; hart 0 cancelled and
released; its first new miss is not requested before the cancelled burst ends and gets memory
data; the cancelled line is not valid afterwards; then random traffic with random cancels of
random harts, checking hit = 0 without a wake and ``hart_idle_o``), ``icache_inject`` (tag and
data injections inside and past the word, single and double data bits, one event each and a
refetch, one done pulse per arm; a tag and a data upset in one lookup give both events),
``icache_burst`` (short and long bursts and RUSER poison on refills: access fault, one event for
a length violation, the line refetched afterwards), ``icache_lru``, ``icache_same_set``,
``icache_tag_port`` and ``icache_perr_both`` (test plan). Run on a copy of the tree with the
cache RTL of before the replacement, parallel-refill and write-port changes, ``icache_lru``,
``icache_same_set`` and ``icache_tag_port`` failed in server-main (A replaced by C; hart 1's
refill waited for hart 0's; the invalidation of the other way one cycle late, and the
validation one cycle late behind a parity invalidation of the other way), and
``icache_perr_both`` passed (both events were already reported). Top-level tests run with this
cache (``python3 dv/run_tests.py --tb top --test <name>``): ``top_crc4``, ``top_demo``,
``top_dbg``, ``top_err_poison`` in both configurations and the benchmarks pass (``BENCH
crc32_ipc_1hart`` 0.712, ``crc32_ipc_4hart`` 1.000); ``top_err_cache`` passes in server-main and,
in bringup-min, passes its instruction-cache rounds and fails in a data-cache round
(known-issues list).

Not built or limited:

* A cancelled hart's fetch gets ``hit = 0`` without a wake, an exception to the front-end port
  rule; the hart is held in reset while it is cancelled.
* An orphaned refill still writes its beats into its (invalid) victim way; the line is never
  validated.
* A second, independent upset in another word of a line whose parity invalidation is pending
  (a lookup within two cycles of the first detection) is not reported: the way counts as
  invalid for that lookup and the refill overwrites the word.
* Two injected bits in one parity group (tag word, or one 32-bit data half) are not detected.
