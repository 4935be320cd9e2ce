Load-store unit and data cache
==============================

The load-store unit (``rtl/lsu``, top module ``idscp_lsu``) serves the memory stage of the
compute pipeline for all harts. It routes each access by address to the TCM subsystem, the data
cache (memory window), the uncached AXI4 path (device window) or the register bus
(peripherals), holds the 16 KB write-through data cache with its miss status holding registers
(MSHRs) and the merging store buffer, keeps the LR/SC reservations, performs the memory-window
AMOs and raises the error events of its arrays and of the write-through path. It refines the
load-store port, the TCM port, the register bus and the AXI4 client rules of
:doc:`../architecture`.

Files
-----

===========================  ===================================================================
file                         contents
===========================  ===================================================================
idscp_lsu_pkg.sv             unit-local types: wait reasons, error-event indices, store-buffer and
                             MSHR request structs, helper functions (lane formatting, alignment)
idscp_lsu_amo.sv             32-bit AMO arithmetic for memory-window AMOs (combinational)
idscp_lsu_dcache.sv          tag, shadow-tag and line-wide data arrays, hit/ECC/parity check, write
                             port scheduling, write-register forwarding, row registers, LRU bits,
                             prefetched-line bits, invalidation sweep
idscp_lsu_dcache_scrub.sv    background scrubber of the data cache: position, gap timer, check of
                             a set's tag entries and one block, its events and its waiting
                             invalidation
idscp_lsu_mshr.sv            MSHRs: refill bursts, fill buffers, completion; per-hart prefetch
                             streams and their allocation
idscp_lsu_stbuf.sv           merging store buffer and its AXI4 write path
idscp_lsu_unc.sv             per-hart uncached accesses (device window on AXI4, register bus)
idscp_lsu_axi.sv             AXI4 port: output registers, arbitration of the sources, R/B routing
idscp_lsu_hart.sv            per-hart wait/wake, reservations, eviction protection, refill fault,
                             FENCE.I engine, idle
idscp_lsu_decide.sv          cycle-1 decision (combinational, from registered state and the tag
                             compare): response, wait reason, enables of every side effect, victim
                             way
idscp_lsu_resp.sv            the response with its data-like ``retry`` bit, the discard of a
                             request after a replay, retry or fault, the stuck-error record, AMO
                             stage, store-buffer write select, cache invalidation and error events
idscp_lsu_tcm_turn.sv        TCM turn: per-TCM mask of refused harts, round-robin turn, time-out
idscp_lsu_front.sv           cycle 0 (region decode, DTCM SC reservation check, TCM request) and
                             the request-stage registers
idscp_lsu.sv                 top: submodules, DTCM reservation updates, idle
===========================  ===================================================================

Parameters
----------

=========  ======================  =============================================================
name       type                    use
=========  ======================  =============================================================
``Cfg``    ``idscp_cfg_t``         ``NumHarts``, ``DcacheBytes``, ``DcacheWays`` (1 or 2),
                                   ``LineBytes`` (32), ``NumMshr`` (1 to 4), ``StoreBufEntries``
                                   (2 to 8), ``ItcmBytes``, ``DtcmBytes``; checked at
                                   elaboration; default ``ServerMain``
=========  ======================  =============================================================

Constants in ``idscp_lsu_pkg``: ``ProtectCycles`` (64, eviction protection bound),
``PrefetchDepth`` (3, lines a prefetch stream runs ahead of the demand line).

Ports
-----

``clk_i``, ``rst_ni``
  Core clock, asynchronous active-low reset.

Pipeline (load-store port)
  ``lsu_req_valid_i``, ``lsu_req_i`` (``lsu_req_t``): at most one request per cycle, always
  accepted, driven from the registers of the pipeline's memory stage. ``lsu_rsp_valid_o``,
  ``lsu_rsp_o`` (``lsu_rsp_t``): exactly one cycle after the request, for every request;
  ``rdata_hi`` carries the upper word of an 8-byte load (see `Requests of 8 bytes (Zilsd)`_).
  ``retry``: the load data are unusable (a double-bit error in a clean cache line, see
  `Data cache`_); it arrives with the data, late in the cycle, and is the only response bit
  that follows the SECDED decoder. ``replay``, ``fault`` and ``poison`` are decided from
  registered state and the tag compare. A response with ``retry`` has ``replay`` and
  ``fault`` low; the access had no effect and the pipeline performs it again (compute
  pipeline page, "Load-store interface"); no wake follows.
  A request of a hart in the cycle of a replay, retry, fault or FENCE.I-completion response to
  that hart is discarded (see `Request after a replay or fault`_).
  ``lsu_wake_o[NumHarts]``: a one-cycle pulse per hart; after a ``replay`` the hart is re-issued
  once its bit has pulsed. The wake of a hart comes at the earliest in the cycle after the replay
  response.

Hart control
  ``hart_cancel_i[NumHarts]``: while high, the hart's waits, held uncached result, reservation,
  eviction protection, pending refill fault, prefetch stream and FENCE.I completion (also that of an
  instruction cache invalidation still running for it) are dropped, its requests are answered with
  ``replay`` and no wake and have no side effect (no TCM request, no store, no refill). The
  top level holds the bit high for as long as the hart is held in reset, so a restarted hart finds
  none of its earlier state. A request whose hart number is not below ``NumHarts`` (excluded by an
  assertion) is treated as cancelled. An uncached AXI4 access already issued is orphaned: its slot
  stays busy until the response, recognised by its ID ``{IdClassCmpUncached, hart}``, has
  returned and been dropped, so the restarted hart's first uncached access waits (``replay``, wake
  when the slot is free) and the ID is never reused while the late response is outstanding; a
  register-bus access likewise. An access captured but not yet sent is dropped. Refills continue
  (they may serve other harts and fill the cache with memory data, never with the hart's new
  context); accepted stores drain (they are committed stores of the old context).
  ``hart_idle_o[NumHarts]``: nothing of the hart is outstanding or pending: no wait, no uncached
  access in flight other than an orphaned one, no store-buffer entry waiting for its B, no AMO in
  its second cycle and no request of the hart (when not cancelled) in cycle 0 or the request
  stage. While the hart is cancelled it rises within two cycles unless stores are draining.
  ``hart_unc_hold_i[NumHarts]`` (level, from the pipeline): the hart halts (a debug halt is
  requested or in progress); no uncached access of the hart starts (see `Uncached accesses`_).
  ``hart_unc_pend_o[NumHarts]``: the hart's uncached slot holds an access captured, in flight
  or with its result held for the re-issue (an orphaned one excluded), from the slot's state
  registers; the pipeline holds off a halt of the hart while it is high.

Instruction cache invalidate (FENCE.I)
  ``ic_inv_req_o``: one-cycle pulse. ``ic_inv_busy_i``: the instruction cache must raise it in
  the cycle after the pulse at the latest and keep it high until the invalidation is complete;
  the load-store unit treats the invalidation as done in the first cycle after the pulse in
  which ``ic_inv_busy_i`` is low.

Data cache invalidate (system control)
  ``dc_inv_req_i``: one-cycle pulse. ``dc_inv_busy_o``: high from the cycle after the pulse (and
  after reset) until every line is invalid.

Data cache scrubber (system control)
  ``dc_scrub_en_i`` (``CACHE_SCRUB_CTRL.DC_EN``) and ``scrub_interval_i[15:0]``
  (``CACHE_SCRUB_CTRL.INTERVAL``), registers of system control; see `Background scrubber`_.

TCM compute data port
  ``tcm_req_valid_o``, ``tcm_req_ready_i``, ``tcm_req_o`` (``idscp_tcm_req_t``),
  ``tcm_rsp_valid_i``, ``tcm_rsp_i`` (``idscp_tcm_rsp_t``). The request is driven in the cycle
  of the pipeline request (combinationally from the memory-stage registers); the response comes
  one cycle after acceptance, which is the load-store response cycle. ``src`` is ``SrcHart`` with
  the hart. A request not granted in its cycle is withdrawn and answered with ``replay``; the
  hart's wake pulses in the next cycle. A request held back by the TCM turn (`TCM turn`_) is
  not presented and is answered the same way. ``tcm_wr_snoop_i`` (``idscp_tcm_snoop_t
  [1:0]``, one per DTCM bank, from the TCM subsystem's ``wr_snoop_o``): a DTCM write or AMO of the control core or
  the AXI4 subordinate, one cycle after its acceptance; it breaks every hart's reservation of
  that word (see `LR/SC and AMOs`_).

Register bus
  ``reg_req_valid_o``, ``reg_req_ready_i``, ``reg_req_o`` (``idscp_reg_req_t``),
  ``reg_rsp_valid_i``, ``reg_rsp_i`` (``idscp_reg_rsp_t``). One request outstanding. The request
  is held stable until accepted.

AXI4 client
  ``axi_req_o`` (``axi_mgr_req_t``), ``axi_rsp_i`` (``axi_mgr_rsp_t``). All valid and payload
  outputs come from registers. ``r_ready`` and ``b_ready`` are always high. Bit ``RUserPoison``
  of ``r.user`` (AXI4 manager page) marks a poisoned R beat.

Error injection
  ``inj_i[LsuNumInj]`` (``idscp_err_inj_t``), indices in ``idscp_lsu_pkg``: ``LsuInjTag``
  (``InjDcacheTag``), ``LsuInjData`` (``InjDcacheData``), ``LsuInjStoreBuf`` (``InjStoreBuf``);
  ``inj_done_o[LsuNumInj]``: a registered pulse one cycle after the injected write. See
  `Error injection`_.

Error events
  ``err_o[LsuNumErr]`` (``idscp_err_event_t``, ``LsuNumErr`` = 5), indices in
  ``idscp_lsu_pkg``: ``LsuErrData``, ``LsuErrTag``, ``LsuErrBus``, ``LsuErrStoreBuf``,
  ``LsuErrRefill`` (table in `Error events`_). Each is a one-cycle pulse from a register.

Routing
-------

``idscp_pkg::decode_region`` of ``lsu_req_i.addr`` selects the path in cycle 0:

==============  ==========================================================================
region          path
==============  ==========================================================================
ITCM, DTCM      TCM compute data port; AMOs go to the TCM's AMO unit (``amo`` field), LR and
                SC use the reservations of this unit
memory window   data cache, store buffer, MSHRs; LR/SC and AMOs performed here
device window   uncached AXI4 single beats, one access per hart at a time
peripherals     register bus, one access per hart at a time
unmapped        access fault
==============  ==========================================================================

AMOs, LR and SC outside the DTCM and the memory window fault. ``LsuFence`` and ``LsuFenceI``
carry no address (the compute pipeline sends them with address 0, and the unit does not route
them by address).

Request timing
--------------

=======  ======================================================================================
cycle    work
=======  ======================================================================================
0        region decode; tag RAMs (all ways) and the data RAMs (the whole line, all ways) read
         from ``lsu_req_i``; TCM request; the request is registered (request stage ``rq_``)
1        tag compare and parity, SECDED decode of both words of the addressed 8-byte block of
         each way, way select, forwarding from the cache write register, decisions (hit, merge,
         allocate, replay reason), alignment and sign extension, response; store-buffer write,
         MSHR allocation, reservation update and cache write data registered at the end of the
         cycle
2        cache data write of a store (SECDED encode of the merged words, masked RAM write); AMO
         arithmetic, then AMO write data registered
3        cache data write of an AMO
=======  ======================================================================================

The longest path of cycle 1 is the data RAM read, the SECDED decoder, the way multiplexer, the
forwarding multiplexer, the byte alignment and sign extension. The tag compare and the MSHR and
store-buffer compares run in parallel with the decoder from registered addresses. Decisions use
only registered state and the tag compare: no enable of a side effect and no control bit of the
response (``replay``, ``fault``, ``poison``) waits for the SECDED decode. The decode's error
flags reach the response only as the data-like ``retry`` bit (beside the data it qualifies)
and otherwise only enter registers (the write register's valid, the invalidation, the AMO's
start and no-write flag, the reservation, the discard register, the stuck-error record, the
error event).

Data cache
----------

``DcacheBytes`` in ``DcacheWays`` ways of 32-byte lines (server-main 256 sets x 2 ways,
bringup-min 32 sets x 1 way). Write-through, no write-allocate.

Arrays (one read and one write port each):

* tag RAM per way (``idscp_ram_2p``): ``{parity, valid, tag}``, tag = address bits 31 down to
  the set index; even parity over valid and tag;
* data RAM per way (``idscp_ram_2p_mask``, a bit write mask): one line per set, its eight
  39-bit SECDED codes (``idscp_secded_39_32_*``) side by side (312 bits), so that a refill
  writes a whole line in one cycle (all mask bits) and a store or AMO the codes of the words it
  writes (mask bits of those words only). A lookup reads the whole line of each way and decodes
  both words of the addressed 8-byte block;
* a shadow copy of each tag RAM, written with the tags, read only by the prefetcher's probe (a
  second tag read port without stealing cycles from the pipeline);
* a prefetched-line bit per set and way in flops (reset): set when a prefetch refill writes
  the line, cleared by the first demand hit and by any other write of that tag.

A refill writes the eight words and the tag of the victim way in one cycle, so a line is never
seen half written. Replacement is least recently used: one LRU bit per set (flops, reset to way
0), which points away from a way at every lookup hit in it (load, store, LR, SC, AMO, in the
lookup's cycle 1) and at every refill of it; the refill's update wins when both address one set
in a cycle. The victim is an invalid (or parity-failing) way first, else the LRU way; ways that
are the victim of another active refill of the same set, or that are protected, are excluded;
when no way is left the access replays until an MSHR completes or a protection ends. Demand
misses and prefetches use the same rule (the prefetch reads the LRU bit of its set in its cycle
B).

Stores: a store hit merges its bytes into the corrected words of its 8-byte block in cycle 1
(the write register holds the block, the words it writes and the way), the words are encoded
and written in cycle 2 through the bit mask. The write register is loaded for every store hit;
when the decode finds an ECC error in a word the store writes, its valid bit is not set (the
store goes to memory through the store buffer and the line is invalidated), so the store
decision does not wait for the decode. A lookup whose read comes before the write takes the
written words from the write register (the block waiting to be written, per word); a lookup
whose read is in the write cycle reads the row register (next section); so a load always sees
the youngest data of every hart's store hit.

Reads of an entry written in the same cycle: the RAM wrappers leave such a read undefined
(:doc:`common`, "RAM wrappers"), so no lookup, scrubber read or probe relies on it:

* data RAM, written by the write register (store or AMO): the row registers. ``row_base_q``
  holds the hit row of a store hit (end of cycle 1) or an AMO hit (end of its cycle 1; nothing
  writes that row in its cycle 2) as the RAM holds it before the write: the RAM's line, or the
  row register of a write the lookup's own read met, or the row as written in the lookup's
  cycle 1 when that write is to the same row. In the write cycle the row as written
  (``row_base_q`` merged with the written codes by the write mask, injected bits included) is
  loaded into ``row_prev_q``; a read of that row and way in the write cycle (lookup or
  scrubber, any block) is flagged, and its cycle 1 decodes the block from ``row_prev_q`` in
  place of the RAM's output (a 2:1 multiplexer of registers ahead of the decoders), with the
  write register's forwarding on top. No request replays for it, so throughput is unchanged;
  the cost is two 312-bit registers;
* data RAM, written by a refill: the lookup replays (a line of its set written in its cycle
  0), and the way counts as invalid (below); the scrubber does not check the way;
* tag RAMs, written by an invalidation, a refill, the scrubber's invalidation or the sweep: the
  way counts as invalid in the lookup's cycle 1 (no hit, no parity event); what is written is
  an invalid way or a line whose write replays the request. The scrubber does not check such
  a way or drops the read (`Background scrubber`_);
* shadow tag RAMs: a probe whose read meets a tag write of its set is void (the prefetch is
  dropped);
* LRU bits, prefetched-line bits, the store buffer and the MSHRs' fill buffers are flops.

ECC: a correctable data error is corrected in the response and reported (``SevCorrectable``);
the line is invalidated (the memory holds the data, the cache is write-through). A double-bit
error is also recoverable, because every line is clean: the cache is write-through and a refill
waits for the buffered stores of its line, so memory holds the line's data. The line is
invalidated and the error is reported ``SevCorrectable``. The access (load, LR, AMO) is
answered as a hit whose data the response marks unusable with ``retry`` (hit of a load, LR or
AMO AND double error in its word or words; ``replay`` and ``fault`` stay low, decided without
the decoder): it has no effect, the same term cancels, through their registers, its reservation
set, AMO start and reservation write, and the pipeline withdraws the instruction and issues it
again (no wait, no wake: the pipeline's own redirect re-executes it), so that it misses and
refetches the line. For an 8-byte access the flags cover both words; otherwise the addressed
word only. The term removes the path from the data RAM through the decoder into the response's
``replay`` and the pipeline's retire decision in the response cycle: the pipeline takes
``retry`` into the destination register's write enable (a data-like endpoint) and into a
register, and acts on it in the next cycle.

A double-bit error that stays in the RAM (stuck cells) would make every refetch fail again.
Each hart keeps one record (a valid bit and the line): the first double-bit error of an access
sets it; a second double-bit error of the hart in the same line while the record is set (its
refetch failed again) is reported ``SevUncorrectable``, is answered ``retry`` once more and
leaves the hart a
pending poison fault for that line (the one of a failed refill), so the hart's next request of
the line is answered ``fault`` with ``poison``, the precise access fault of a poisoned load. So
an access makes one refetch after its first double-bit error. A completion or a fault of the
hart's request and a cancel clear the record (a replay keeps it). A store
whose words have an ECC error does not write the cache, goes to the store buffer and
invalidates the line. A tag parity error makes that way miss, is reported correctable and
invalidates the way; the refill then prefers that way.

One upset, one event: an invalidation decided in cycle 1 of cycle *t* is written in *t* + 1; a
lookup whose RAM read is in *t* or *t* + 1 would read the old word and find the same upset
again. In cycle 0 the request's set is compared with the set of the current cycle 1 and with the
set being invalidated in this cycle; the matching ways are registered with the lookup and count
as invalid in its cycle 1 (no hit, no parity or ECC event, no second invalidation), so the
lookup answers as after the invalidation.

Invalidation: ``dc_inv_req_i`` and reset start a sweep that writes every tag invalid, one set
per cycle (``Sets`` cycles); memory-window requests replay meanwhile and wake at its end. Refills
in flight when the sweep starts complete without writing the cache.

Background scrubber
-------------------

An upset of a line that no hart reads again would stay in the array unreported. The scrubber
(``idscp_lsu_dcache_scrub``) reads every code of every way in the background, checks it as a
lookup does and invalidates and reports what fails; every line is clean (write-through, and a
refill waits for the buffered stores of its line), so a later access refills it from memory.

* Order: read *k* (0 to ``4 Sets`` - 1) reads set *k* / 4 (the tag entry and the whole line of
  every way, through the lookup's read port) and checks 8-byte block *k* mod 4 (both SECDED
  words, with the lookup's two decoders of each way). After the last read it starts again at
  read 0; after reset it starts at read 0. A sweep is ``4 Sets`` reads: 1,024 in server-main,
  128 in bringup-min.
* Port use: the scrubber's request is a register. Its read is taken in cycle 0 when no
  memory-window request reads the arrays in that cycle, or in its urgent cycle (below); no
  read is requested during the sweep. The array address is the request's when it reads, else
  the scrubber's (one 2:1 multiplexer after the region decode that forms the read enable).
* Bounded wait: a cycle in which the scrubber requests and a memory-window request reads the
  arrays is a denied cycle. After ``CacheScrubMaxWait`` (64, ``idscp_pkg``) denied cycles of one
  request, a flop set at the end of the last of them (the urgent flag) makes the next cycle's
  array read the scrubber's. A memory-window request in that cycle does not read the arrays:
  in its cycle 1 it is answered ``replay`` with a wake in the next cycle (`Wake reasons`_),
  without any side effect and without a lookup (no hit, no LRU update, no event, no
  invalidation), and it does not end its hart's eviction protection; the pipeline issues it
  again after the wake, so the request waits and is not lost (the port stays always
  accepting, as for a TCM request that is not granted). The decision comes from registers
  only (the urgent flag and the scrubber's request): the request's valid meets it in one AND
  gate before the read-set multiplexer, and its cycle-1 flag is a register. A request
  withdrawn (``DC_EN`` cleared, the sweep) clears the count and the flag.
* Rate: the next request comes ``max(INTERVAL, 2)`` cycles after a taken read, while ``DC_EN``
  is set; the read is taken at most ``CacheScrubMaxWait`` cycles later, whatever the requests
  do. So a read is taken at most every ``max(INTERVAL, 2) + CacheScrubMaxWait`` cycles under
  any load, and a sweep takes at most ``4 Sets (max(INTERVAL, 2) + CacheScrubMaxWait)``
  cycles, plus that time again for each error found and for each read dropped (below: only by
  the scrubber's own invalidation, an error, or the sweep), plus
  the wait of an invalidation for a free tag write port: 81,920 cycles in server-main and
  10,240 in bringup-min at the reset value 16 of ``INTERVAL``. On an idle port a sweep takes
  ``4 Sets max(INTERVAL, 2)`` cycles plus one read for each error and each drop: 16,384 and
  2,048 cycles.
* Cost: a request is displaced only in an urgent cycle, at most once in every
  ``max(INTERVAL, 2) + CacheScrubMaxWait`` cycles (1/80 of the slots of a port busy in every
  cycle at the reset interval, 1/66 at the fastest rate), and only when the port was busy in
  all of the 64 cycles before it. The displaced request costs its hart a replay (the
  pipeline's redirect to the instruction), more than the one slot. The bound 64 keeps the
  sweep under load within five times the idle sweep at the reset interval; the benchmarks'
  figures with it are in the test plan ("Benchmarks").
* Ways written beside a read: a way of the read's set whose line or tag entry is written in
  the read cycle or the check cycle (a refill's line write, a lookup's invalidation) is not
  checked in that read: its RAM words are older than the array, and an invalidation decided
  from them could hit the line a refill just wrote; what is written is new (a refilled line, an
  invalid way), so the read counts for that way, and the position advances. A store's or AMO's
  write reaches the check as it reaches a lookup: a write of the read's row in the read cycle
  through the row register (the row as written, its codes checked as the RAM holds them), the
  block waiting to be written in the check cycle through the write register's forwarding (fresh
  codes, checked as clean); so store and AMO writes never drop or skip a read.
  Only a read in the sweep, or in a cycle in which the scrubber's own invalidation is written,
  is dropped without a check or an event and repeated at its next turn. So no store pattern
  postpones the sweep: stores to one set in every cycle leave the bound above intact
  (``lsu_scrub_store``). A way refilled or invalidated in the read or check cycle of each of
  its turns is rewritten each time, so it holds no old upset for the scrubber to find.
* Check (the cycle after the read; no lookup is in cycle 1 then, and the write-register
  forwarding compares the check's set and block): a way whose tag entry fails its parity is a
  tag error; a way that is
  valid with good parity and whose block has a SECDED error (single or double) in either word is
  a data error. The data of an invalid way is not checked (after reset its codes are not
  defined).
* Report: a tag error raises one ``LsuErrTag`` event (``ErrSrcDcacheTag``, ``SevCorrectable``,
  address ``{stored tag of the lowest failing way, set, 00000}``, so an upset tag bit shows in
  the address; syndrome a bit per failing way); a data error one ``LsuErrData`` event
  (``ErrSrcDcacheData``, ``SevCorrectable`` for single and double errors alike, since the line
  is clean; address the byte address of the failing word ``{stored tag, set, block, word, 00}``,
  the lower word first; syndrome the word's 7-bit SECDED syndrome), for the lowest failing way
  only. Both have requester ``{SrcScrub, 0}`` and leave through the same event registers as a
  lookup's (``idscp_lsu_resp``), one cycle after the check; a lookup and the scrubber never
  report in the same cycle. A tag and a data error of one read are both reported. A stuck
  double error is not escalated by the scrubber (it has no access to fault): it is reported
  again at each sweep that finds the line refilled and failing, as correctable events, which
  the error management unit's correctable counter and threshold count.
* Invalidation: the failing ways (tag errors and the reported data way) are written invalid at
  the lowest priority of each way's tag write port: after the sweep, a lookup's invalidation
  and a refill, and only in a cycle without a lookup invalidation (so a cycle's invalidations
  share one set on ``tag_inv_o``, which ends eviction protections as a lookup's does). So the
  scrubber never delays a refill's line write (``fill_gnt`` does not look at it) and never
  takes a cycle from a lookup. The invalidation waits in a register until its way's port is
  free; a refill that writes that set and way meanwhile replaces the line and drops it, and the
  sweep drops it. While it waits the scrubber requests no read.
* Repeat: after an error the position does not advance, so the next read repeats the block
  after the invalidation; a second failing way is found then. A second upset in the other word
  of the same block of the same line is not reported: the line is invalid after the first event
  and the refill rewrites it.
* Lookups: a lookup whose cycle 0 is in the scrubber's check cycle, or that reads a set whose
  scrubber invalidation waits or is being written, treats those ways as invalid (the mechanism
  of "One upset, one event" above): no hit, no event, no second invalidation; a load misses and
  refills, a store goes to memory through the store buffer. So one upset gives one event
  whether a lookup or the scrubber finds it first; no MSHR, refill, eviction protection or
  store hit is broken by it (a refill of the way replaces the line, a store hit before the
  invalidation writes a line that is then refetched with the store's data, since the refill
  waits for the store's buffer entry).

Longest logic added: cycle 0, the 2:1 multiplexer on the array read set and the OR into the
read enable (about 0.1 ns after the region decode); the urgent flag is one more input of the
AND that forms the request's read select. Cycle 1: the displaced-request flag is a register,
an input of the decision's replay term as the AMO and same-set fill hazards are. Cycle 1: the block select of the decoders
takes the scrubber's block through a multiplexer of registers; the check ends in registers
(the event, the waiting invalidation, the position, the drop flag); the compare of the
scrubber's failing ways with a request's cycle-0 set is one more OR input into the registered
invalid-way mask, as an invalidation of cycle 1 already is.

Miss handling (MSHRs)
---------------------

``NumMshr`` MSHRs, each with a 32-byte fill buffer (eight 39-bit codes, encoded as the beats
arrive). A load, LR or AMO miss allocates a free MSHR (if a way is left) and replays; the hart
waits for that MSHR. A later miss to the same line (any hart) merges and waits for the same
MSHR. A store to a line with an active MSHR replays and waits for it. Other harts' hits proceed
(hit under miss).

Store-buffer entries of the line at allocation: the MSHR records which entries hold a store of
its line (a bit per entry) and holds its AR until each of them has its B, so the refill never
reads memory older than a buffered store. Stores to the line issued after the allocation wait
for the MSHR, so that set of entries only shrinks, and the miss completes within the time the
older entries take to retire, however often other harts store to the line (no write-allocate:
without the early allocation a hart storing to the line faster than the B round trip kept the
line's entries present and the load replaying forever).

Refill: once the older store-buffer entries of the line have retired, one AXI4 read, ``len`` 3,
``size`` 3 (8 bytes), ``INCR`` from the line base (not critical word first: the replayed access
reads the whole line from the cache after completion, so the order of the beats does not change the
latency of the wake), ID class ``IdClassDcacheRefill`` with the MSHR index, ``AxCACHE`` write-back
read/write allocate. When the last beat is in, the MSHR waits for the cache write port (no store
write to the same way, no invalidation of that way, no sweep, no AMO between its read and its write)
and writes the line and its tag in one cycle; while an MSHR waits, store and AMO hits replay with a
wake in the next cycle, so the port frees within two cycles. Waiting harts are woken in the cycle
after the line is written. A refill with SLVERR or DECERR on any beat, with the RUSER poison
bit on any beat, or whose RLAST comes before the fourth beat or is missing on it (surplus
beats are taken and dropped until RLAST, so the ID is free only after the whole burst) writes
nothing and gives each waiting
hart a pending fault: its replay (a load, LR or AMO of the same line) is answered with
``fault``, and also with ``poison`` when the refill was poisoned, the precise access fault of a
TCM poison; a waiting store simply retries (and goes to the store buffer as a miss). The
pending fault is kept until the hart's next request that is not answered ``replay`` (the
faulting access itself, or another access, which shows that the waiting one was abandoned) or
a cancel: a replay answered for a hazard of its own cycle (the sweep, an AMO between its read
and write, a set written in its cycle 0, the scrubber's urgent slot) keeps it, so the access
faults when it is issued again and the failed line is not read a second time. A burst
length violation raises ``LsuErrRefill``; SLVERR, DECERR and poison are reported by the AXI4
manager.

Races with the tag read of cycle 0 are closed by replaying (wake next cycle) any memory-window
request whose set had a line written in its cycle 0, so a line is never allocated twice and a
store never writes a word into a line that was just replaced.

Eviction protection: when a refill wakes a hart, the line's set and way are protected for that
hart until its next request (its replay), its cancel, an invalidation of that way, a sweep, or
``ProtectCycles`` cycles, whichever is first. No refill (demand or prefetch) chooses a protected
way, nor the victim way of another active MSHR of the same set. A demand allocation and a
prefetch allocation of the same set in one cycle: the prefetch excludes the demand's victim way
(with one way it is dropped), so two refills never fill the same way of a set.

Prefetch. Each hart has a prefetch stream register. A demand miss of line X (allocating or
merging), and the first demand hit on a prefetched line X, load the hart's stream with X + 1.
Each cycle one stream (round robin) is examined: if its line is in an MSHR it moves on;
otherwise, with an MSHR free, it probes the shadow tags (cycle A) and moves on. In cycle B the
probed line gets a free MSHR and a victim way (the same exclusions as a demand miss; invalid way
first, else the set's LRU way) when it is absent from the cache, from every MSHR and
from the store buffer (also not being written by the store of this cycle), no line of its set was
written during the probe, and no demand miss takes the last free MSHR. A stream stops
``PrefetchDepth`` lines past the line that loaded it, or at the end of the 4 KB page. A prefetch
MSHR is an ordinary MSHR without a waiting hart: it writes its line into the cache and sets the
line's prefetched bit. A prefetch's AR carries ID index bit ``RefillIdPrefetch`` (2) beside its
MSHR number. A prefetch that ends with SLVERR, DECERR, RUSER poison or a wrong burst length
writes nothing and reports its error as what it is, a read error of data no access asked for:
the AXI4 manager's ``ErrSrcBusRead`` record (and a burst-length ``LsuErrRefill`` event) is
``SevCorrectable``. A demand access that merged into the prefetch's MSHR is woken without a
pending fault; it misses again and makes its own refill, whose error, if it recurs, is the
access's: the access fault (with ``poison`` for poisoned data) and an ``SevUncorrectable``
record. So only a demand access reports an uncorrectable error (``lsu_pf_error``).

Streaming bandwidth. At 20 cycles of AXI4 latency a refill occupies an MSHR for about 29 cycles
(allocation, AR through the load-store unit's and the manager's registers, 20 cycles, 4 beats, R
through the manager's register, line write), so ``NumMshr`` MSHRs bound the refill bandwidth at
``NumMshr`` x 32 bytes / 29 cycles, 4.4 bytes per cycle with four. Without prefetch each hart
keeps at most one MSHR busy, and that MSHR idles while the hart replays and consumes the line
(measured: 2.9 bytes per cycle for four harts). The prefetch streams keep the MSHRs busy while
the harts consume lines already in the cache, and the next demand access of a stream finds its
line there (a hit, which runs the stream on) instead of missing. Four streams that map to the
same sets of the two ways are a cyclic pattern for which LRU evicts the line needed next: the
top-level ``top_stream_bench`` measured 1.775 bytes per cycle with LRU against 2.126 with the
earlier round-robin victim (measured on a copy of this version with only the victim choice
changed back, and on the version before it).

Store buffer
------------

``StoreBufEntries`` (8) entries of one 8-byte block (address bits 31:3, 64-bit data, byte
strobes, hart), in allocation order. A memory-window store merges into the youngest entry of its
block (any position in the buffer) when that entry is of the same hart, not issued and not being
issued, and not the result of an SC or AMO; it writes only the bytes of its strobes. Otherwise
it allocates a new entry; with neither possible it replays
and waits for an entry to retire. A successful SC and the write of an AMO always allocate an
entry of their own, which takes no later merge (the pipeline's request carries no ``aq``/``rl``
bits, so every SC and AMO is treated as ordered). A younger entry of the block, of any hart,
takes the merge away from the older ones (a bit per entry marks the youngest entry of its
block), so the writes of one block reach memory in the order of the stores. A merge into an
older entry can move a store ahead of the hart's younger entries of other blocks, which the
RISC-V memory model (RVWMO) permits; a FENCE and every device or peripheral access wait until
the hart has no entry left, so software that orders its stores with a fence sees them in
order. Entries are issued in
order as single-beat AXI4 writes (``size`` 3 with strobes, ``INCR``, ``AxCACHE`` write-back
allocate) with the ID ``{IdClassStoreBuf, hart}`` of the hart whose store the entry holds: the
AXI4 rule that writes of one ID complete in order keeps each hart's write-through writes in
program order, and a late response can be attributed to its hart by ID. Writes of different
harts may complete out of order; so that two harts' writes of one block cannot reach memory in
the wrong order, an entry is not issued while an older issued entry of another hart to the same
block waits for its B. A B acknowledges the oldest issued entry of its hart; the oldest entry
retires (frees its slot) once acknowledged. An entry counts as pending (for MSHRs, prefetch
exclusion, FENCE and the drain of uncached accesses) until its B. A store is merged into an
entry only while that entry is not being issued.

Each entry holds even parity over ``{hart, block, strobes, data}``; a merge updates it from the
bytes it replaces, so an upset of a kept byte stays visible. The parity is checked when the
entry is at the issue pointer: a failing entry is not written (its address or data cannot be
trusted), is acknowledged at once, raises ``LsuErrStoreBuf`` (``SevUncorrectable``, the block
address and the hart as stored) and starts the cache invalidation sweep, because the lost store
may already be in a cache line that memory will never match. The store is lost; the error is
reported. The event leaves its register one cycle after the drop; from that cycle on every
memory-window request replays (as during the sweep, wake at the sweep's end), so no load
answered after the drop returns the lost value. A load answered in the drop cycle itself or
earlier may return it: the store was performed and visible before it was lost.

Loads do not forward from the store buffer: a store hit has already updated the cache, so a load
hit reads the youngest data from the cache (with the write-register and row forwarding above). A load,
LR or AMO miss whose line has store-buffer entries allocates its MSHR at once; the MSHR's AR
waits for those entries (see Miss handling), so a refill never reads memory older than a
buffered store. FENCE and FENCE.I
complete only when the hart has no entry left (every B received). Device-window and peripheral
accesses also wait until the hart has no entry left, so one hart's accesses reach the SoC in
program order.

A write-through SLVERR or DECERR raises ``LsuErrBus``; the cache keeps the stored data (the
error is imprecise).

LR/SC and AMOs
--------------

One reservation per hart, a 4-byte granule (word address). LR sets it (memory window: on a hit;
DTCM: when the TCM answers without error). SC succeeds only when the hart's reservation is valid
and matches; any SC clears it. A store, successful SC or AMO of another hart to the granule
clears it (memory window: in cycle 1 when it is accepted; DTCM: when the TCM grants it); an
8-byte store covers both words of its block, so it clears a reservation on either word, in the
memory window as in the DTCM. So do
a cancel of the hart and the DTCM SC's own use. A DTCM write or AMO of the control core or
the AXI4 subordinate (``tcm_wr_snoop_i``, one cycle after the TCM accepted it) clears every
hart's reservation of that word; the compare uses the address the reservation holds after the
cycle's LR. The snoop arrives before any LR whose read the write could follow, since a bank
accepts one request per cycle. A memory-window SC that succeeds is a store;
if the store buffer is full it replays with the reservation kept. A DTCM SC without a valid
reservation sends no TCM request and makes no access (it is answered ``rdata`` = 1, with no
firewall check). A DTCM SC issued in the cycle after an LR or SC of the same hart (whose
reservation update is not yet registered) is not sent and replays with a wake in the next
cycle.

Memory-window AMOs are performed in the cache: the access must hit (a miss refills first), the
old value is the response in cycle 1, the new value is computed in cycle 2 and goes to the cache
write pipeline and the store buffer. In cycle 2 every memory-window request is replayed (wake in
the next cycle), so nothing observes the word between the read and the write: the AMO is atomic
with respect to every hart of the complex. It is not atomic with respect to other AXI4
managers of the SoC: the AXI4 exclusive path is a later release.

Uncached accesses
-----------------

A device-window or peripheral access is performed once. The first issue answers ``replay``; the
unit sends the access (AXI4 single beat with the access size, ``AxCACHE`` device, ID class
``IdClassCmpUncached`` with the hart; or one register-bus request) and holds the result (data,
error) in the hart's slot. The hart's wake pulses when the result is held; the re-issue takes
the held result and frees the slot. A device-window read whose R beat carries the RUSER poison
bit holds a poisoned result: the re-issue is answered ``fault`` with ``poison``.

A held result belongs to exactly one access. The pipeline identifies it: the request's
``reissue`` bit (``lsu_req_t``) is set when the request repeats the instruction that the hart's
last load-store response answered ``replay`` (compute pipeline page, "Load-store interface":
a replay record per hart, its valid bit and pc, set by a replay response and cleared by any
other response to the hart and by the hart reset; ``reissue`` is the record compared with the
instruction's pc). The rules:

* A held result is given only to a request with ``reissue`` set whose operation, address and
  size, and for a store the store data, equal the performed access's. A first issue
  (``reissue`` clear) never takes a result.
* A first issue equal to a held or parked result drops that result (the slot is then free for
  the new access, which is performed on the bus): an equal access issued anew means the access
  the result belonged to was abandoned (its instruction trapped or was redirected before its
  re-issue, for instance a trigger exception on the re-issue or a debug halt followed by a
  resume elsewhere), and its result is never returned to a later access.
* Requests of the hart to other regions (memory window, TCM, FENCE), and the device-window or
  peripheral requests that the region rules fault without an access (LR, SC and AMOs, 8-byte
  register-bus accesses), neither take nor drop nor move a held or parked result.
* A device or peripheral load or store of the hart that is not the held access moves the held
  result into the hart's parked register and then uses the slot as usual (a new access). A
  re-issue equal to the parked access takes it there (the slot is searched first). This serves
  a caller that runs other uncached accesses between an access's first issue and its re-issue.
  A younger parked result replaces the parked one; a cancel drops both.

A device or peripheral access is performed only for an instruction that retires it: an access
performed for an instruction that then does not execute (the debugger resumes the hart
elsewhere, or a trap is taken before it) would be a device access with no architectural access
behind it. Between a memory instruction's replay and its re-issue the compute pipeline
(compute pipeline page, "Hart control and debug" and "Triggers"):

* runs no handler: an interrupt is taken only on an instruction that is not a load-store
  operation, and the replayed instruction is the hart's next one;
* takes no trigger on the re-issue: a replay sets the hart's trigger skip, since the
  instruction matched no trigger at its first issue (a trigger written meanwhile applies from
  the next instruction);
* does not halt: a halt request stops the hart only while ``hart_unc_pend_o`` of the hart is
  low (or the hart is stopped by a parity error or quiesced, and cannot re-issue), so the
  re-issue runs and takes the result before the halt;
* starts no new access while the hart halts: with ``hart_unc_hold_i`` high, a device or
  peripheral first issue that would start an access (after the held-result, busy-slot and
  drain checks) is answered ``replay`` with a wake in the next cycle and performs nothing, so
  the halt ends the wait above and the debugger may resume the hart anywhere.

So at any depth of nested interrupts and across debug halts a device access is performed once,
for the instruction that retires it, and its result is taken by its own re-issue; the parked
register is not used by the pipeline. A hart restart (``hart_cancel_i``) discards the context
and orphans an access in flight, and a register parity error on the re-issue stops the hart
until such a restart.

Wake reasons
------------

=====================  ================================================================
wait                   wake
=====================  ================================================================
next cycle             TCM not granted (also a TCM access behind one of its hart), an AMO
                       between its read and its write, an uncached first issue while the
                       hart halts,
                       a line of the set written in cycle 0, a store or AMO hit while a
                       refill waits for the write port, the scrubber's urgent read in
                       cycle 0 (`Background scrubber`_)
MSHR                   the MSHR wrote its line or finished with an error
store buffer retire    any store-buffer entry retired
hart stores drained    the hart has no store-buffer entry (FENCE, ordering of uncached)
MSHR or protection     an MSHR became free or a protection ended (no free MSHR or way)
uncached result        the hart's uncached result is held (or its slot is free)
sweep                  the invalidation sweep ended
FENCE.I                the instruction cache invalidation ended
=====================  ================================================================

Error events
------------

==============  ===================  ================  ==========================================
index           source               severity          when
==============  ===================  ================  ==========================================
LsuErrData      ErrSrcDcacheData     correctable       data SECDED error (single or double) of
                                                       the hit way's word (syndrome: the 7-bit
                                                       SECDED syndrome)
LsuErrTag       ErrSrcDcacheTag      correctable       tag parity error of any way (one event,
                                                       syndrome: a bit per failing way)
LsuErrBus       ErrSrcBusWrite       uncorrectable     B of a store-buffer write with SLVERR or
                                                       DECERR (block address, the B's hart)
LsuErrStoreBuf  ErrSrcStoreBuf       uncorrectable     store-buffer entry parity error at issue
                                                       (block address and hart as stored,
                                                       syndrome: the entry index)
LsuErrRefill    ErrSrcBusRead        uncorrectable     refill burst whose RLAST is early
                                                       (syndrome bit 0) or missing (bit 1); line
                                                       address, requester ``SrcCache``;
                                                       correctable for a prefetch
==============  ===================  ================  ==========================================

Error injection
---------------

Each armed injection (error management unit page, "Error injection") inverts bit ``bit_a``
(and ``bit_b`` with ``double_err``) of the next word written into its array, once per arm;
``inj_done_o`` pulses one cycle after the write and the array ignores ``arm`` until it falls.
A bit past the word inverts nothing and still completes.

* ``LsuInjTag``: the tag word ``{parity, valid, tag}`` (bit 0 = tag bit 0) of the next refill's
  tag write (the main tag RAM, not its shadow copy).
* ``LsuInjData``: the 39-bit SECDED code of the next data write: word 0 of a refill's line, or
  the word of a store or AMO (the lower word of an 8-byte store) when no refill writes in that
  cycle.
* ``LsuInjStoreBuf``: the store-buffer word ``{parity, hart, block, strobes, data}`` (bits 0 to
  63 data, 64 to 71 strobes, 72 to 100 block, 101 to 102 hart, 103 parity) of the next
  allocation or merge.

A wait is registered at the end of cycle 1. An event of that same cycle (MSHR done, store-buffer
retire, MSHR freed) already counts; level conditions are checked from the next cycle. The wake
pulse leaves a register one cycle after the event and is masked while the hart's cancel is high.

Requests of 8 bytes (Zilsd)
---------------------------

A request with ``size = LsuSizeDouble`` is an 8-byte load or store at an 8-byte-aligned
address (the pipeline traps any other address); LR, SC and AMOs are never 8 bytes. Store data
is ``{wdata_hi, wdata}``, load data returns in ``{rdata_hi, rdata}``; the response's
``replay``, ``fault`` and ``poison`` cover both words (an uncorrectable error in either word
poisons the access, and a fault writes neither register). Both words come from one access, so
they are one single-copy-atomic value in every region that serves them.

* ITCM: one 64-bit access with all eight byte enables (a load; a store takes the firewall's
  fault); the load data are the TCM response's two words.
* DTCM: one TCM request with all eight byte enables, the 8-byte block access of the TCM page
  ("8-byte compute accesses"), which both DTCM banks serve in the same cycle: one issue, like
  any TCM access (not granted: ``replay`` with a wake in the next cycle, nothing performed).
  The load data are the response's two words (bank 0 the lower, bank 1 the upper); ``poison``
  covers both words, ``err`` (firewall, out of range) the block. The access is atomic with
  respect to the control core's and the AXI4 subordinate's DTCM writes, so a load never
  returns half of another agent's 8-byte update. A store breaks every other hart's DTCM
  reservation on either word of the block.
* Memory window: a cache hit reads both SECDED words of the block in the same cycle (the
  lookup decodes both words of the block anyway); a miss refills as for a word. A store hit
  merges both words into the write register, which writes the two codes in one masked write;
  the store enters the store buffer as one 8-byte entry or merges into an entry of its block
  (all eight strobes) and is written through as one beat.
* Device window: one AXI4 beat of 8 bytes (``AxSIZE`` = 3, all strobes for a store); the held
  result is the whole beat.
* Register bus (peripherals, 32 bits): an 8-byte access takes an access fault and performs
  nothing (no register-bus request).

Request after a replay or fault
-------------------------------

The pipeline may send a hart's next memory operation in the cycle in which this unit answers
the hart's previous one (see :doc:`cmp_pipeline`, "Back-to-back memory operations of one
hart"). When that answer is a replay, a retry or an access fault, or completes a FENCE.I, the
pipeline flushes the younger request; the unit therefore discards a request of hart *h*
received in a cycle whose response to hart *h* replays, retries, faults or completes a FENCE.I.
A discarded request
has no side effect (no store-buffer entry, no MSHR or uncached slot, no reservation change, no
TCM access, no cache invalidation, no error event, no wake, no change to the held or parked
uncached result, the pending fault or the eviction protection of the hart); its response is
ignored by the pipeline and carries ``replay``.

The unit decides the discard from its own registered response state, so the request path
stays free of the response decision: a register holds, for the response of each cycle, whether
it replayed, retried, faulted or completed a FENCE.I and for which hart (the retry enters that
register late, as data does); in the younger request's cycle
1 that register discards it. Cycle 0 has no side effect except the TCM request, which cannot be
withdrawn. A TCM load (of any size) is sent whatever the request stage holds: a read changes
no TCM state, and when the load is discarded its response is dropped in cycle 1 (answered
``replay``; an ECC error the TCM finds in the read word is still reported by the TCM and
corrected by its scrubber, as for any read, since the array holds it). A TCM store, SC or AMO
is not sent when the request stage holds a request of the same hart (a condition of registers
and the request's operation only), and is answered ``replay`` with a wake in the next cycle
unless it is discarded. So a hart running alone streams back-to-back DTCM loads at one per
cycle (``lsu_tcm_b2b``: 64 word loads and 32 8-byte loads, each in at most its count plus 4
cycles, no replay), while a store right behind a request of its hart costs one replay.

TCM turn
--------

The TCM compute data port is shared by the harts, and the TCM arbiter's starvation count and
reservation bound the wait of the port, not of a hart (:doc:`tcm`, "Arbitration"). A refused TCM access is
withdrawn, never held (a store is performed only in the cycle the pipeline issues it), so the
unit bounds each hart's wait by admission (``idscp_lsu_tcm_turn``). Per TCM (ITCM; DTCM, both
banks together) it keeps in registers a mask of the harts whose request to that TCM was refused
(not granted, or held back by the turn) and a turn among them:

* While the mask of a TCM is empty, every request to it is presented. While it is not, only
  the turn hart's requests to that TCM are presented; another hart's request to it is not
  presented, is answered ``replay`` with a wake in the next cycle (it performs nothing), and
  the hart enters the mask.
* The turn hart leaves the mask when the TCM grants its request (not when the request stage
  holds a request of the same hart that the TCM did not take: that younger request is
  discarded), when it is cancelled, or when it has presented no request to that TCM for
  ``TcmTurnTimeout`` (64) cycles in a row (a trap, a redirect, a halt, another wait); the turn
  then goes to the next hart of the mask in round-robin order.
* The gate is one register bit per hart and TCM (the allow mask: all ones, or the one-hot
  turn), selected by the request's hart and target and ANDed into ``tcm_req_valid_o``; the
  grant enters only the next-state masks and the round-robin pick.

Bound. Let *L* be the TCM's starvation limit (0 taken as 1). While the mask is not empty only
the turn hart presents compute data requests to that TCM, so a bank's count of ``cmp_d`` counts
its denied presentations and holds in the cycles between them (its replay loop); other
requesters' grants, ``cmp_if``'s included, do not clear it. After *L* denied presentations
``cmp_d`` is a candidate for the bank's reservation, and once it holds the reservation its
next presentations go before every other requester except one owed fixed turn, while the
bank holds back the fixed group's partial writes (:doc:`tcm`, "Arbitration"). With *P* the
cycles from a presentation of the turn hart to its next (its replay loop, at least 3 and at
most ``TcmTurnTimeout``, which equals the TCM's reservation time-out), the turn hart is granted
within (*L* + 2 + *E*) *P* + *R* cycles of its first refusal, where *E* counts its presentations
that meet a write-back of a corrected error and *R* is the TCM's bound on the wait for the
reservation (4 cycles in a DTCM bank, 8 in the ITCM, more by write-backs). A hart that enters
the mask gets the turn after at most ``NumHarts`` - 1 other turns, so a refused access is
granted within ``NumHarts`` ((*L* + 2 + *E*) *P* + *R*) cycles of its first refusal (``lsu_tcm_fair``: four harts, *L* = 8, the
testbench's round-robin issue with *P* at most 7). This holds whatever the phase of the other
requesters' use of the TCM: the control core's fetches and sub-word stores, the subordinate's
reads and writes and the instruction cache's waiting fetches.

The replay loop includes the fetches of the replayed instructions (compute pipeline page,
"Load-store interface"). When the hart's code is in the ITCM, those fetches go through the
ITCM's ``cmp_if`` port while ``cmp_d`` waits, for the ITCM or the DTCM. Before ``cmp_d`` holds
the reservation each waits as any compute fetch: the hart's refused fetch is woken within 2 +
``NumHarts`` *W* cycles (instruction cache page, "ITCM bypass"). While ``cmp_d`` holds the
reservation of the ITCM or of a DTCM bank, ``cmp_if`` is granted in a compute holder's place
(:doc:`tcm`, "Arbitration"): the ITCM's fixed group takes at most every other contested cycle
from it, and the hart's fetch is taken within ``NumHarts`` (3 + *B*) cycles, *B* the ITCM's
busy cycles, plus an ITCM scrubber holding (4 + *E*) before them. So the fixed groups'
requests do not lengthen *P* as holder, which the bounds above need within ``TcmTurnTimeout``:
with one replayed fetch from the ITCM, *P* is at most the loop with that fetch hitting in the
instruction cache plus ``NumHarts`` (3 + *B*) + 4 + *E* cycles.

Cost: while a hart waits for a TCM, the other harts' accesses to that TCM wait for it too,
including accesses to the other DTCM bank; a hart running alone or without refusals is
unaffected (``lsu_tcm_b2b``).

Pipeline timing
---------------

==============  ===========================================================================
stage           holds; longest logic
==============  ===========================================================================
cycle 0         nothing registered in the unit: region decode (range compares) and the DTCM
                SC reservation compare (30 bits) into ``tcm_req_valid_o``, the same-hart
                compare of the request stage (registers);
                array addresses are bits of ``lsu_req_i``; about 0.5 ns before the TCM's ready
                logic
request stage   the request, region, TCM grant, DTCM SC reservation result, the discard
(cycle 1)       register. Data path: RAM clock-to-output, 4:1 block select, the row
                register's 2:1 multiplexer (select and data from registers), SECDED decode
                of two words, the write register's forwarding and way multiplexers,
                alignment and sign extension
                (about 2 ns, the unit's critical path). Decision path
                (``idscp_lsu_decide``): tag compare (19 bits) or the registered
                MSHR/store-buffer compares (27 to 29 bits), a priority chain, the enables of
                the store-buffer, MSHR, reservation and wait registers (about 1.5 ns); no
                input of it comes from the SECDED decoder, and ``replay``, ``fault`` and
                ``poison`` leave from it unchanged. The response's ``retry`` is the
                decoder's double-error flag of the hit way AND the decision's hit of a load
                (``idscp_lsu_resp``), beside the data. The store buffer's merge check
                compares every entry
                (29-bit block and hart, in parallel) and selects the one marked youngest of
                its block
write register  merged store block, the words it writes, set, block, way; two SECDED encoders
(cycle 2)       into the data RAM write port and its bit mask, and through the masked merge
                with ``row_base_q`` into ``row_prev_q`` (the row register); ``row_base_q``
                is loaded in cycle 1 through a 3:1 row select per way (registers) and the
                hit-way select (the tag compare)
AMO stage       old value, operand, address, way; 32-bit AMO arithmetic (compare or add, then
(cycle 2)       a result multiplexer, about 1.3 ns) into the write register and the store
                buffer
error events    registered one cycle after the response
==============  ===========================================================================

The MSHR side: the AR request of an MSHR is gated by an AND-OR of its registered set of older
store-buffer entries with the store buffer's valid bits (eight bits). R beat (from the manager's
register) through two SECDED encoders into the fill buffer; fill buffer through a 4:1 multiplexer
into the RAM write ports. The AXI4 outputs leave two-entry FIFOs (``idscp_fifo_sync``), whose ready
is registered, so no AXI4 input reaches an output or a decision combinationally except the store
buffer's merge exclusion of the entry being issued (FIFO ready, a registered signal, and the write
arbiter).

Load response timing (decided): the response stays in cycle 1, with no register between the
lookup and ``lsu_rsp_o``. A response register would move every load's data one cycle later
(the compute pipeline's load-use gap from two issue slots to three) and every ``replay``,
``fault`` and FENCE.I answer with it, and with them the pipeline's flush and redirect, the
wake and the discard of a hart's request sent in the answer's cycle, on which the port's
one-cycle contract (:doc:`../architecture`, "Load-store port") and the back-to-back rules
(`Request after a replay or fault`_) are built; the CRC32 and streaming loops load in every
iteration. The path is closed by its structure instead: the response's control bits and every
side-effect enable come from registers and the tag compare; the SECDED decoders reach only the
load data, the data-like ``retry`` and registers of this unit; and the pipeline takes the data
and ``retry`` only into data-like endpoints (compute pipeline page, "Timing of each stage",
WB: the register-file write with its parity, its write enable, the retirement count's pending
bit, the trace and ``retry_q``). What that leaves at the top level is the data path (RAM,
row-register multiplexer, decoders, forwarding and way multiplexers, alignment) followed by
the WB register write with parity generation; its synthesis figures are in `Verification
status`_.

RAM use
-------

Counted with Yosys on ``idscp_lsu`` alone: ``read_slang --keep-hierarchy`` of the design with
the asap7 RAM wrappers in place of the simulation models (the file list of the synthesis flow,
``syn/flist.py --swap``), then ``hierarchy`` and ``ls``, counting the macro instances; bit use
is the arrays' bits over the macros' bits. No synthesis or layout was run for these figures.

=============  =========================================  ==================================
configuration  arrays                                     macros (bit use)
=============  =========================================  ==================================
server-main    data: 2 x 312 x 256 (line-wide, bit mask)  20 ``fakeregfile_128x64`` (97.5 %)
               tags, shadow tags: 4 x 21 x 256            8 ``fakeregfile_128x64`` (32.8 %)
bringup-min    data: 1 x 312 x 32                         5 ``fakeregfile_64x64`` (48.8 %)
               tags, shadow tags: 2 x 24 x 32             flops (under 4,096 bits)
=============  =========================================  ==================================

Beside the arrays, the data cache's row registers (see `Data cache`_, reads of an entry
written in the same cycle) are two 312-bit registers in both configurations.

Before the line-wide data arrays (one 39 x 256 RAM per way and word), server-main used 32 data
macros (``fakeregfile_128x64``, 60.9 % of their bits used) and 40 in all; bringup-min kept its
8 data arrays of 39 x 32 in flops. The macro kind per shape is the choice of the macro
package's selection function (least area plus a per-macro cost); the data arrays use the
register-file macros' bit write masks. The tag arrays keep one RAM per way: the two ways'
tags are written at different sets in one cycle (an invalidation and a refill), which one
write port cannot do.

Verification status
-------------------

What ran, in the repository:

* ``python3 dv/run_tests.py --tb lsu`` (run by ``make test``): the unit's testbench, written
  from this page, with the AXI4 manager and an AXI4 memory agent. ``lsu_random``,
  ``lsu_conflict`` and ``lsu_errors`` pass in server-main, ``lsu_random`` and ``lsu_conflict``
  in bringup-min. ``lsu_stream`` measures the refill bandwidth (R bytes on refill IDs per
  cycle) of four harts streaming 8-byte loads from regions 32 KB apart: 4.128 bytes per cycle
  against the specified 4 at the runner's seed (2026-12-20; 4.128 also with the regions 4 KB
  apart beyond 64 KB, the top-level plan). With word loads the same streams measured 3.964
  (32 KB apart, 2026-12-19) and 3.924 (the top-level plan): the unit takes one request per
  cycle, so word loads consume at most 4 bytes per cycle, and every replay cycle keeps such a
  stream below the target; the set conflicts of the aliased layout do not limit it.
* Directed tests of the same testbench, both configurations: ``lsu_unc_repeat`` (repeated
  uncached stores and loads, each performed once, and a cancel dropping a held result),
  ``lsu_store_pressure`` (a polling load completes within a stated bound while another hart
  stores to the line), ``lsu_store_order`` (one hart's writes reach AXI4 in program order under
  AW back-pressure), ``lsu_cancel`` (hart 0 cancelled with a device read in flight while the
  other harts run: idle during the cancel, requests refused without a wake, its first access
  after the cancel not sent before the orphaned read's response, memory data returned, its
  reservation gone; a variant in which the orphaned slot is freed at the cancel fails it),
  ``lsu_inject`` (tag, data and store-buffer injections inside and past the word, single and
  double data bits: one event each, data refetched, the lost store absent from memory, one done
  pulse per arm), ``lsu_burst`` (RUSER poison on refill and device reads: fault with poison and
  the manager's event; short and long refill bursts: fault and one ``LsuErrRefill`` event; the
  line refetched), ``lsu_snoop`` (control-core DTCM writes through the TCM break every
  reservation of the word and no other) and ``lsu_mgr`` (the AXI4 manager's non-blocking
  responses, see its page), ``lsu_ecc_store`` (a single-bit upset injected into a cached word,
  by a refill or by a store hit, then a store of every size and offset to the word and its
  load 0 to 3 requests later; then random stores and loads of every hart to four words under
  repeated injections; every load checked), ``lsu_unc_irq`` (a device or register load parked
  past its wake while "handler" requests to the memory window, the DTCM and FENCE run: one bus
  read per load, the held value returned), ``lsu_pf_victim`` (a demand miss allocated in the
  cycle of a prefetch allocation of the same set, the gap swept; an assertion checks that no
  two active refills of a set target one way; every load checked) and ``lsu_sb_merge`` (with
  AW held, stores of every size to three blocks in turn merge into the entries of their blocks
  that are not yet issued, so all 12 are accepted and fewer writes than stores leave; another
  hart's store to a block takes the merge away; then random stores of every hart to six blocks
  with AW held or random; memory and every load checked).
* Directed tests of the rules added with the line-wide arrays, Zilsd and the discard, each
  written from this page and each failing on the design before these rules (run there with the
  same testbench): ``lsu_unc_handler`` (a device or register load interrupted before its
  replay, whose handler makes device and register loads and stores of other words: one bus
  read of the word, its value returned; the next load is a new access), ``lsu_ecc_stuck``
  (a double-bit error written into word 0 by every refill of the line: one correctable and one
  uncorrectable event, then an access fault with poison within 2,000 cycles; the line clean
  again afterwards), ``lsu_sb_perr_window`` (a cached word stored with a store-buffer parity
  injection while another hart loads it in every cycle: no load answered from the parity event
  on returns the lost value; memory keeps the old word), ``lsu_b2b_discard`` (R2, an AMO to
  the memory window or the DTCM or a device store, presented in the cycle of R1's replay,
  fault or FENCE.I completion: answered replay, no bus write before it is issued again, the
  AMO performed once), ``lsu_zilsd`` (8-byte loads and stores: memory-window miss, refill, hit,
  write pipeline, narrow stores into the block; DTCM in one issue since the 8-byte block access
  of the TCM subsystem, see below; one 8-byte AXI4 beat in the
  device window; an access fault and no request on the register bus) and ``lsu_lru``
  (server-main: the way used last survives a third line of the set, with load and store uses).
  ``lsu_ecc_stress`` (random stores of every size and loads of every hart to four lines in the
  middle of a page, prefetch running, then to lines of four tags in the same sets, single-bit
  injections armed again and again, short AXI4 latencies, invalidations between rounds; every
  load checked) looks for the stale load after a
  store to a word with a corrected error that a design review reported; see the known-issues
  list for its state. ``IDSCP_NPROC=2 python3 dv/run_tests.py --tb lsu --jobs 2``: 42 passed, 1
  known failure (``lsu_stream``).
* Top level (``dv/run_tests.py --tb top`` with ``--test top_crc4``, ``--test stream`` and
  ``--test top_err``): 2, 3 and 21 passed; ``top_stream_bench`` measured 1.775 bytes per cycle
  (see `Miss handling (MSHRs)`_).
* ``make lint`` (Verilator ``-Wall``, ``slang``, Verible format and lint) and ``make elab``
  (Yosys ``hierarchy -check; proc; check -assert``, no latch), both configurations.

The data-like ``retry`` (a double-bit error of a load hit answered without ``replay``):
``IDSCP_NPROC=2 python3 dv/run_tests.py --tb lsu --jobs 2`` on it (the testbench re-issues a
retried operation without a wake and does not issue the hart in the retry cycle): 53 passed,
1 known failure (``lsu_stream``), including ``lsu_inject`` and ``lsu_ecc_stuck`` (double-bit
errors, now answered ``retry``). ``make synth UNIT=idscp_lsu NUM_CORES=1`` (server-main,
``syn/unit.sdc``: 750 ps input and output delays), then OpenSTA on its netlist with
``report_checks -from`` the data-RAM macros ``-to`` each response bit: before the change the
data RAM reached ``replay`` (arrival 1,161 ps, slack +588.7 ps; the worst path into
``replay`` started at ``hart_cancel_i``, +388.9 ps); after it, no path runs from the data RAM
to ``replay``, ``fault`` or ``poison`` ("No paths found"), the worst path into ``replay``
starts at a store-buffer register (+585.7 ps), and the data RAM reaches ``retry`` as it
reaches the data (+587.2 ps). The unit's worst path is ``hart_cancel_i`` to ``lsu_rsp_o``
load data, +213.9 ps (+234.6 ps before; 55,399 cells against 55,227). The top level, where
the baseline's worst path ran from a data-cache RAM through the response into the compute
retire decision (synthesis page), was not synthesized again. At the top level with the retry
(``dv/run_tests.py --tb top`` with ``--test top_err`` and ``--test top_crc``): 21 and 2
passed, among them ``top_err_cache`` (program ``top_err_cache_ctrl``), whose data-cache
double-bit round is now answered ``retry``.

``lsu_ecc_b2b`` (written from this page for the design review's stale-load report; see the
test plan) passes in both configurations through the runner (before its check of the events of
a performed store's lookup was added) and, with that check, in server-main run directly
(seed 18219: 51 data events, 28 of them of a performed store, 28 tag events, 18,543 checks):
no stale load. Its bringup-min run with that check did not complete (build time-out). A copy of the design without the
lookup's mask of the ways invalidated in the current cycle 1 (the load right behind the
store would hit the line whose store write was dropped) fails ``lsu_ecc_b2b``,
``lsu_ecc_store`` and ``lsu_ecc_stress`` by checked load values (server-main, seed 1, run on
the copy's binary directly), so the stimulus reaches the case; the report stays open in the
known-issues list.

* Background scrubber: ``lsu_scrub`` and ``lsu_scrub_traffic`` (test plan, what ran with the
  scrubber); ``make lint`` and ``make elab`` with it in both configurations.
* The scrubber's bounded wait (2026-12-19): ``make lint`` and ``make elab`` in both
  configurations; ``IDSCP_NPROC=2 python3 dv/run_tests.py --tb lsu --jobs 2``, 59 passed and
  1 known failure (``lsu_stream``), among them ``lsu_scrub_busy`` (test plan); at the top
  level ``--test top_scrub`` (both configurations) and ``--test bench`` (test plan,
  "Benchmarks"). Not run with it: synthesis, the other top-level tests.

* 2026-12-20, the 8-byte reservation break, the pending refill fault kept across replays, one
  result per uncached access (``reissue``) and the back-to-back TCM loads: every line of the
  testbench's list except ``lsu_stream``, ``lsu_scrub_store`` and ``lsu_pf_error``, run by hand
  with the runner's command line (seed, plusargs) on builds of those changes: 82 passed, 1
  failed (``lsu_ecc_b2b`` in server-main, its stimulus-strength check; known-issues list),
  among them ``lsu_unc_abandon``, ``lsu_fault_replay``, ``lsu_tcm_b2b`` (64 word loads in 65
  cycles, 32 8-byte loads in 33, no replay, both configurations) and the ``lsu_conflict_zilsd``
  and ``lsu_random_zilsd`` seed lines. The unchanged design fails ``lsu_conflict`` with
  ``+zilsd`` at seed 7 (an SC succeeding after another hart's 8-byte store). The scrubber's
  per-way skip and forwarding, the prefetch-error severity and the compute pipeline's retry
  kill of the replay record were not in those builds. On the final build (server-main): every
  line but ``lsu_stream`` run by hand, 43 passed, ``lsu_ecc_b2b`` failed as above;
  ``lsu_scrub_store`` reported the upset after 10,906 cycles at interval 16 (bound 82,080) and
  31 at interval 0 (bound 67,716), ``lsu_pf_error`` passed. A copy of the design without these
  changes (the tree before them, with the new testbench) fails ``lsu_unc_abandon`` ("round A 0:
  1 bus reads of 40000900, expected 2"; "LsuLoad size 2 addr 40000944: rdata b260fa1c, model
  cafe0000"), ``lsu_fault_replay`` ("LsuLoad addr 800c0fe0: fault 0, expected 1"),
  ``lsu_tcm_b2b`` (64 word loads in 191 cycles with 63 replays, 32 8-byte loads in 95 cycles
  with 31), ``lsu_pf_error`` ("unexpected error event ErrSrcBusRead sev=SevUncorrectable addr=
  800d0020") and ``lsu_conflict_zilsd_s7``. ``make lint`` and ``make elab`` passed.

* 2026-12-20, the row registers and the tag rules (reads of an entry written in the same
  cycle) and the uncached hold and pending outputs: ``IDSCP_NPROC=2 python3 dv/run_tests.py
  --tb lsu --jobs 2``, 118 passed, 1 known failure (``lsu_stream``, 3.990 refill bytes per
  cycle), among them the ``.ram_rdw`` lines and ``lsu_unc_halt``. On a build with the row
  registers and tag rules alone, every line of the list run by hand with ``+ram_rdw_poison=1``
  added passed in both configurations except ``lsu_stream`` (3.966) and server-main
  ``lsu_ecc_b2b``, whose stimulus-strength check found 39 data events in 160 rounds (the
  poisoning model's random draws change the test's stream; without the plusarg it passes with
  44). The design before the row registers fails ``lsu_random.ram_rdw`` (server-main:
  ``err_sb: unexpected error event ErrSrcDcacheData sev=SevCorrectable addr=80000014``;
  bringup-min: ``cycle 1167 hart 0 LsuLoad size 2 addr 80000004: rdata 5a0b668f, model
  c9fd7509``) and the four other ``.ram_rdw`` lines in both configurations (unexpected
  ``ErrSrcDcacheData`` and ``ErrSrcDcacheTag`` events, wrong load data). A copy whose decision
  ignores ``hart_unc_hold_i`` fails ``lsu_unc_halt`` (see the test plan). At the top level
  (``dv/run_tests.py --tb top`` with ``--test top_devcnt``, ``top_stream``, ``top_dbg`` and
  ``top_irq``): 4, 10, 2 and 3 passed; the compute-core testbench's ``cmp_dbg`` lines
  through the runner and 33 lines of ``cmp_trig``, ``cmp_stepie``, ``cmp_axi``, ``cmp_irq``,
  ``cmp_ldst``, ``cmp_zilsd`` and ``cmp_zl_b2b`` by hand passed (both configurations). ``make
  synth
  UNIT=idscp_lsu NUM_CORES=1`` (synthesis page, "Load-store unit"): worst slack +177.6 ps, the
  data RAM to the response data +298.8 ps and to ``retry`` +532.5 ps.

* 2026-12-20, the TCM turn (`TCM turn`_): ``IDSCP_NPROC=2 python3 dv/run_tests.py --tb lsu
  --jobs 2``, 120 passed, 1 known failure (``lsu_stream``, 3.990); ``lsu_tcm_fair``: longest
  wait 97 cycles per hart in server-main (bound 260), 19 in bringup-min (bound 98);
  ``lsu_tcm_b2b`` 65 and 33 cycles, no replay. The design before fails ``lsu_tcm_fair``
  (server-main: ``hart 1: a DTCM access waited 388 cycles, bound 260``, hart 0 taking every
  grant until its accesses ended; bringup-min: ``hart 1: a DTCM access waited 401 cycles, bound
  98``). At the top level, by hand with the runner's command line: ``top_demo``,
  ``top_crc4`` and ``top_itcm_fair`` (both configurations), ``top_itcm_fair_dtcm`` (server-main
  244 iterations per hart, at least 2; it passes on the design before as well, 246 to 249),
  ``top_dtcm64`` and ``top_scrub`` (server-main), ``top_bench_ipc4`` (``crc32_ipc_4hart`` 1.000, target 0.85). ``make lint`` and ``make elab``
  passed; ``make synth UNIT=idscp_lsu NUM_CORES=1`` (synthesis page, "Load-store unit").

Not run: formal proofs; coverage closure; ``lsu_stream`` with
the scrubber on, and the top-level tests other than ``top_scrub`` and the benchmarks with the
scrubber built in (on by default at the top level). No test targets a
second lookup of a set inside the two-cycle invalidation window (the single-event check is
covered by assertions only).

Not yet built
-------------

* AXI4 exclusive accesses for AMOs and LR/SC to the memory window (later release).
* Coherence with other SoC managers writing the memory window: the cache is invalidated only by
  ``dc_inv_req_i``.
* The scrubber's DTCM write-backs are not snooped (they rewrite the same data) and do not break
  reservations.
* A store-buffer parity error loses the store (reported uncorrectable); loads answered before
  the drop (from the store's cache write on) see the lost value.
* The write-through SLVERR/DECERR is reported twice: by ``LsuErrBus`` (hart address, hart) and
  by the AXI4 manager (SoC address, requester ``SrcHart`` with the hart).
