TCM subsystem
=============

The TCM subsystem (``rtl/tcm``, top module ``idscp_tcm``) holds the instruction TCM (ITCM) and
the data TCM (DTCM) of the complex, both protected by SECDED ECC, with the arbitration between
the five requester ports, the hardware firewall that keeps the compute harts out of the control
core's memory, the atomic memory operation (AMO) unit, the engine that writes every word
with zero after reset, the background scrubber, the write-back of corrected words, the error
injection of the error management unit and the DTCM write snoop for LR/SC reservations. It
refines the TCM port and the firewall rules of :doc:`../architecture`.

Files
-----

====================  =====================================================================
file                  contents
====================  =====================================================================
idscp_tcm_pkg.sv      port and error-event indices, the number of error-event outputs, the
                      scrubber's wait bound, the reservation time-out, the held-state
                      syndrome, the sweep engine's states
idscp_tcm_amo.sv      32-bit AMO arithmetic (combinational)
idscp_tcm_arb.sv      per-bank arbiter: fixed priority, per-requester starvation counts,
                      the reservation, grants in the holder's place, the fixed group's
                      owed turns, the read-modify-write hold, scrubber slot, the terms of
                      a compute 8-byte block access that needs both DTCM banks
idscp_tcm_sweep.sv    per-bank sweep engine: zero fill after reset, word address counter
idscp_tcm_scrub.sv    per-bank scrubber: read interval timer, bounded-wait counter
idscp_tcm_bank.sv     one SECDED bank: arbiter, sweep engine, scrubber, RAM, per-requester
                      encoders, background write port, read-modify-write and repair,
                      write-back, forwarding, injection, held-state checks, ECC event
idscp_tcm.sv          top: port decode and firewall, one ITCM and two DTCM banks, the grant of a
                      block access in both DTCM banks, responses, write snoop
====================  =====================================================================

Parameters
----------

=========  ======================  =============================================================
name       type                    use
=========  ======================  =============================================================
``Cfg``    ``idscp_cfg_t``         ``ItcmBytes`` and ``DtcmBytes`` (powers of two, 1 KB to
                                   1 MB, checked at elaboration; every legal size elaborates,
                                   including 1 MB, where no region-offset bit lies above the
                                   size); default ``ServerMain``
=========  ======================  =============================================================

Ports
-----

``clk_i``, ``rst_ni``
  Core clock and asynchronous active-low reset (the flops that are not triplicated).

``rst_tmr_ni[2:0]``
  One asynchronous active-low reset per copy of the triplicated registers (bit 0 copy A, 1 copy
  B, 2 copy C), from the top level's triplicated reset synchronizer; asserted and released with
  ``rst_ni``. A transient on one of them clears one copy only, which the other two outvote.

``cfg_i`` (``idscp_tcm_cfg_t``)
  ``starve_limit``: see `Arbitration`_ (0 acts as 1). ``scrub_en`` and ``scrub_interval``: see
  `Background scrubber`_ (an interval of 0 acts as 1).

Five requester ports, each with the TCM port interface of :doc:`../architecture`:
``<port>_req_valid_i``, ``<port>_req_ready_o``, ``<port>_req_i`` (``idscp_tcm_req_t``),
``<port>_rsp_valid_o``, ``<port>_rsp_o`` (``idscp_tcm_rsp_t``).

============  ===============================  =========================  ==================
port          requester                        may reach                  firewall
============  ===============================  =========================  ==================
``ctrl_d``    control-core data                ITCM, DTCM                 no
``ctrl_if``   control-core fetch               ITCM                       no
``sub``       AXI4 subordinate (boot, debug)   ITCM, DTCM                 no
``cmp_d``     compute load-store unit          ITCM (read), DTCM          yes
``cmp_if``    compute fetch (I-cache bypass)   ITCM (read)                yes
============  ===============================  =========================  ==================

``err_o[TcmNumErr-1:0]`` (``idscp_err_event_t``)
  One event output per source that can fire in a cycle (indices in ``idscp_tcm_pkg``):
  ``TcmErrItcm``, ``TcmErrDtcm0``, ``TcmErrDtcm1`` (the ECC result of each bank's read, the
  scrubber's corrections and the held-state upsets of the bank, see `ECC events`_), and
  ``TcmErrFwCmpD``, ``TcmErrFwCmpIf`` (firewall, one per compute port), and ``TcmErrVoter`` (new
  voter disagreements of the triplicated registers, see `Control and held state`_). Each is a
  single-cycle pulse from a register.

``inj_i[2:0]`` (``idscp_err_inj_t``), ``inj_done_o[2:0]``
  Error injection from the error management unit, indexed like its registers ``InjItcm`` (0),
  ``InjDtcm0`` (1), ``InjDtcm1`` (2); see `Error injection`_. ``inj_done_o[k]`` is a one-cycle
  pulse from a register.

``wr_snoop_o[1:0]`` (``idscp_tcm_snoop_t``: ``valid``, ``addr[31:2]``)
  DTCM write snoop, one entry per DTCM bank (index = ``addr[2]``), from registers; see `DTCM write
  snoop`_.

``sup_mismatch_o`` (status)
  Level: a copy of a bank's triplicated injection, read-source or event-valid registers
  disagrees in this cycle (`Control and held state`_); the OR over the banks. The top level
  turns each rising edge into one supervisory voter event (the error management unit page,
  "Input map").

``init_done_o`` (status, to system control)
  High once every word of the ITCM and of both DTCM banks has been written with zero since the
  last reset (see `Initialization after reset`_); low from reset until then, and it then stays
  high until the next reset. It is the AND of the three banks' registered done flags, which only
  rise, and nothing else.

Handshake
---------

A request is accepted in the cycle where ``req_valid`` and ``req_ready`` are both high. Its
response (``rsp_valid`` high for one cycle) comes exactly one cycle after acceptance, with no
back-pressure; every request, read, write or AMO, gets one. ``req_ready`` is combinational from
this port's and the other ports' ``req_valid`` and request fields and from registers of the
subsystem; it never depends on a response or on anything outside the requests. A requester must
not derive ``req_valid`` from ``req_ready``.

Which requests a ``req_ready`` depends on: a port's own request, and the ``req_valid`` of another
port only when both address the same bank and that port can beat it there (`Arbitration`_). The
target bank is decoded from each port's address, ``be``, ``we`` and ``amo`` without its
``req_valid``, which is ANDed in last; so an ITCM request's ready never depends on a DTCM
request and a DTCM bank-0 request's never on a bank-1 request, except for the compute data port's
8-byte block access, whose ready depends on the fixed requests of both DTCM banks (`8-byte
compute accesses`_); no fixed requester's ready depends on a request to the other DTCM bank.
A fixed-group grant does not
depend on the other fixed requests below it, a compute grant on the compute requests only through
the round-robin choice. Gate depth from any ``req_valid`` to any ``req_ready`` (a late valid,
such as the control core's data valid after its PMP check, sees only this): the AND2 with its
own target decode; in the bank arbiter the OR of the requests of the other group (at most three
inputs), the OR2 or NAND2 with the registered holder, place and turn terms and the AND of the grant;
then the OR4 of the port's bank grants and its error accept: five gate levels, four from a fixed
request to the ready of a lower fixed requester (``idscp_arb_fixed``'s AND-NOT, the AND with the
group term, the OR4). A fixed request's write enable and byte enables add the
read-modify-write decode (an AND of the byte enables, an AND-NOT with the write enable, the AND
with the registered holder term) beside its target decode, in parallel with the valid. No request is accepted before the memory it reaches
is initialized (`Initialization after reset`_).

Withdrawn requests
~~~~~~~~~~~~~~~~~~

:doc:`../architecture` asks a requester to keep its request stable while ``req_valid`` is high
and ``req_ready`` low. The TCM subsystem does not need that: it accepts requests that are
withdrawn or changed before they are accepted (the instruction cache and the load-store unit do
this: they answer "not granted" to their own requester and retry later). It guarantees:

* A request takes effect only in the cycle in which it is accepted (``req_valid`` and
  ``req_ready`` high), with the field values of that cycle; it is performed once and answered
  once, one cycle later. ``req_ready`` in a cycle refers to the request presented in that same
  cycle.
* A request that is presented but not accepted has no effect: no RAM read or write, no
  response, no ECC event and no firewall event. In the next cycle the requester may drop
  ``req_valid`` or change any field.
* The only state a denied request changes is arbitration state: a compute port's starvation
  count counts the cycle as denied and may make it a candidate for the reservation; a cycle
  without its request holds the count, so a compute requester that withdraws and retries keeps
  its count. The round-robin pointer of the ITCM compute group moves only on a grant.
* The waiting bounds of `Arbitration`_ for an intermittent requester count its presentations
  and the time between them. A compute requester that holds the bank's reservation keeps it
  while it is absent (until its time-out), and the bank holds back the fixed group's partial
  writes for it meanwhile; no grant is made to it in a cycle it does not request.

Response fields: ``rdata`` is the 64-bit lane. An ITCM read returns the whole corrected 64-bit
word. A DTCM read returns the corrected 32-bit word in its half of the lane (``addr[2]`` = 0:
bits 31:0, ``addr[2]`` = 1: bits 63:32), the other half zero; a compute 8-byte block read
returns both corrected words (bank 0 in bits 31:0, bank 1 in bits 63:32). An AMO returns the
old value in its half. A write returns zero. ``err`` is an access error, ``poison`` an uncorrectable ECC
error of the word read.

Address decode and access rules
-------------------------------

Bits 2:0 of ``addr`` select nothing in the ITCM (``be`` selects the bytes of the 64-bit word).
In the DTCM, ``addr[2]`` selects the bank and therefore the half of the lane; ``be`` of a write or
AMO must lie within that half. One exception: a request of the compute data port (``cmp_d``)
to the DTCM with all eight byte enables and no AMO is an *8-byte block access* of the block
``addr[31:3]`` (``addr[2:0]`` select nothing): a read returns both words, a write writes both,
each as a full-word write of its bank, in one cycle of both banks (`8-byte compute accesses`_).
The control core's data port and the AXI4 subordinate keep 32-bit DTCM accesses: their DTCM
writes with strobes in both halves are errors as before, and their reads return the word that
``addr[2]`` selects. A request is answered with ``err`` (and touches no RAM) when:

* its address lies outside the configured ITCM (``0x0000_0000`` + ``ItcmBytes``) and outside
  the configured DTCM (``0x0010_0000`` + ``DtcmBytes``), or in a TCM its port cannot reach;
* it is an AMO (``amo != AmoNone``) to the ITCM;
* it is a DTCM write or AMO with ``be`` bits outside the half selected by ``addr[2]`` (other than
  a ``cmp_d`` 8-byte block write), or an AMO whose ``be`` does not cover the whole 32-bit word;
* it violates the firewall (next section).

Once ``init_done_o`` is high, such a request is always accepted at once (``req_ready`` high),
whatever the banks are doing. Before that it waits (``req_ready`` low), although it touches no
RAM, so that no request of any kind is accepted before the subsystem is initialized.

Firewall
--------

The firewall is a property of the port, not of ``src``: every request on ``cmp_d`` and
``cmp_if`` is checked. A compute request that writes the ITCM (``we`` or an AMO) or that
addresses the control core's private DTCM window (``idscp_pkg::in_ctrl_private_window``: the
lowest quarter of the DTCM) is not performed. It is answered with ``err`` one cycle later and
reported on its port's firewall event output in that same cycle: ``ErrSrcFirewall``,
``SevUncorrectable``, the request address, ``requester = req.src``, syndrome zero. The event is
raised once per accepted violating request; one that waits (before ``init_done_o``) or is
withdrawn raises none. The rule has no exception at the bottom of the ITCM: a compute write to
``0x0000_0000``-``0x0000_003F`` of any size, an AMO, or a ``cmp_if`` write there is refused and
reported like any other (``tcm_fw_low``).

Banks
-----

===========  ==========  ==============  ==========================  ====================
bank         word        code            words                       RAM
===========  ==========  ==============  ==========================  ====================
ITCM         64 bit      SECDED (72,64)  ``ItcmBytes / 8``           ``idscp_ram_1p`` x72
DTCM bank 0  32 bit      SECDED (39,32)  ``DtcmBytes / 8``           ``idscp_ram_1p`` x39
DTCM bank 1  32 bit      SECDED (39,32)  ``DtcmBytes / 8``           ``idscp_ram_1p`` x39
===========  ==========  ==============  ==========================  ====================

The DTCM banks are interleaved by 32-bit word: bank = ``addr[2]``, word index within the bank
= ``addr[log2(DtcmBytes)-1:3]``. The two DTCM banks are independent: two requesters are served
in the same cycle when they address different banks, and the ITCM serves a third one. A
``cmp_d`` 8-byte block access uses word ``addr[log2(DtcmBytes)-1:3]`` of both banks in the same
cycle. Everything a bank does with a word (SECDED correction and its ECC event, write-back of a
corrected word, forwarding and supersede of a pending write, the scrubber, injection, held-state
checks) it does with its word of a block access as with any full-word access of that port: a
correctable error in either word is corrected in the response, written back and reported on
that bank's event output; an uncorrectable error in either word sets ``poison`` of the one
response; the two banks may report in the same cycle. A block write is a full-word write in
each bank (it lands in cycle 0 and supersedes a pending write of the same word). The firewall
and region checks apply to the block: both words lie in the same region and on the same side of
the private window's end, which is a multiple of 8 bytes.

Arbitration
-----------

Each bank has its own arbiter (``idscp_tcm_arb``) and grants at most one request per cycle.
Requesters of a bank:

==========  =============================================  ==============================
group       ITCM                                           DTCM (each bank)
==========  =============================================  ==============================
fixed       ``ctrl_d``, ``ctrl_if``, ``sub``                ``ctrl_d``, ``sub``
compute     ``cmp_d``, ``cmp_if``                          ``cmp_d``
scrubber    background scrubber                            background scrubber
==========  =============================================  ==============================

Inside the fixed group the control core has fixed priority (its data port over its fetch
port), then the AXI4 subordinate. The compute group and the scrubber are protected against
starvation by a *reservation* of the bank, which at most one of them holds at a time, and by
a starvation count kept for each compute requester rather than for the group. A compute
requester that is present in every cycle (``cmp_if``, whose waiting fetches the instruction
cache presents in every cycle until taken) therefore cannot clear the count of one that is
present intermittently (``cmp_d``, whose refused requests the load-store unit withdraws and
presents again once per replay loop), and no pattern of the other requesters' requests can
keep the reservation holder's presentations denied. A holder's next presentation may need a
grant to a compute requester of the ITCM: the compute pipeline fetches a replayed instruction
again (compute pipeline page, "Load-store interface"), and when a hart's code is in the ITCM
that fetch goes through ``cmp_if`` while ``cmp_d`` holds the ITCM's or a DTCM bank's
reservation. So in the cycles in which a compute holder does not request, the ITCM grants the
compute requester that may be waited for in the holder's place.

Let *L* be ``cfg_i.starve_limit``, where 0 is taken as 1 (a limit of 0 would let a streaming
compute port deny the control core without bound).

* *Starvation count*, one per compute requester: counts the cycles in which the requester
  requests the bank and is not granted, whatever the reason (a higher requester, a busy bank,
  the other compute requester); the requester's grant clears it; cycles in which it does not
  request leave it unchanged, so a requester that withdraws and retries keeps its count. It
  saturates at 255.
* *Candidates* for the reservation: each compute requester whose count is at or above *L*,
  and the scrubber at the end of a cycle in which its read was urgent (its urgent flag, a
  register, is set after ``TcmScrubMaxWait`` denied cycles, see `Background scrubber`_) and
  was not granted.
* *Reservation*: a register naming at most one candidate, the *holder*. At the end of a cycle
  in which the reservation is free (nobody holds it, or the holder was granted or released in
  that cycle) it goes to a candidate of the next cycle, in round-robin order over the compute
  requesters and the scrubber after the last holder. The holder is released by its grant, a
  compute holder also after ``TcmRsvTimeout`` (64, ``idscp_tcm_pkg``) cycles in a row in
  which it does not request (its count is then cleared), the scrubber when it withdraws its
  request. The time-out equals the load-store unit's ``TcmTurnTimeout``: a compute data port
  that has not presented for that long has passed its turn to another hart or stopped.
* *Grant in a compute holder's place* (the ITCM only: a DTCM bank has one compute requester).
  A compute requester of the ITCM is *in a compute holder's place* in a cycle in which the
  ITCM's other compute requester holds the ITCM's reservation, and ``cmp_if`` also in a cycle
  that follows one in which ``cmp_d`` held a DTCM bank's reservation (a register of that bank,
  so one cycle late at both ends of the holding); never while the ITCM's scrubber holds. In
  such a cycle, unless the ITCM's compute holder requests, a requester in its place that
  requests goes before the fixed group and the rest of the compute group, as the holder would.
  Such a grant does not release a reservation and does not reset a holder's time-out; it
  clears the granted requester's own count, as every grant does.
* The fixed group's two *turns*, each a register. A grant of the holder that beats a fixed
  request owes the *holder turn*; a grant in the holder's place that beats a fixed request owes
  the *place turn*. The next fixed-group grant in a cycle where a compute or scrubber request
  competes pays both. The holder turn binds the holder and grants in its place; the place turn
  binds only grants in the holder's place, so that they can never make the holder's own
  presentation meet an owed turn.
* *Read-modify-write hold*: while a compute requester holds the reservation, the bank grants no
  fixed request that would make the bank busy two cycles later (a partial write, whose pending
  write takes the RAM in cycle 2; `Writes, read-modify-write and forwarding`_). Such a request
  is not a fixed request for the rules below in that cycle and waits. Fixed reads, full-word
  writes and ``ctrl_if`` fetches are not held. Without this hold, a control core or a
  subordinate streaming sub-word stores could keep the bank busy in exactly the cycles in which
  an intermittent compute requester presents.

In a cycle in which the bank is not busy, the grant goes to the first of:

1. the holder, if it requests, unless the holder turn is owed and a fixed request is present;
2. a compute requester in a compute holder's place (ITCM), unless a turn (either) is owed and
   a fixed request is present;
3. the fixed group;
4. the compute group (in the ITCM ``cmp_d`` and ``cmp_if`` in round-robin order,
   ``idscp_arb_rr``, whose pointer moves on every compute grant);
5. the scrubber.

All of this is decided from registers: the counts' comparison with *L*, the holder, the owed
turns and, per compute requester, the terms "holds, no holder turn owed", "in a compute holder's
place" and "in a compute holder's place, no turn owed" are registers decided at the end of the
cycle before from next-state values (so a new ``starve_limit`` applies from the cycle after it
is presented and the configuration never reaches a ``req_ready``). With a fixed request present,
a compute request beats it through one AND-OR of those two terms with the compute requests:
where the holder requests too, it is the one granted (the round-robin choice of the compute
group is the holder alone while it requests). The read-modify-write hold is the holder register
ANDed with the decode of a fixed request's write enable and byte enables.

Bounds. A requester's *presentations* are the cycles in which it requests the bank. Let *E* be
the number of the requester's presentations during the wait that meet a busy cycle caused by
the write-back of a corrected single-bit error (of a port read or a scrubber read); no other
busy cycle can reach a holder after its first two cycles as holder. For a requester presented
in every cycle, *E* is the number of such busy cycles.

* A holder is granted at its first presentation that comes after its first two cycles as
  holder (in which a read-modify-write granted before the hold may still write), does not meet
  the holder turn and does not meet a busy cycle of *E*. It meets the holder turn at most once:
  only the grant before its holding can have owed it, and nothing else owes it while it holds
  (grants in its place owe the place turn, which does not bind it). For a holder presented in
  every cycle (``cmp_if``, the scrubber) the holding lasts at most 4 + *E* cycles (two busy, one
  turn, the grant; 2 when the bank has no writes); for ``cmp_d``, with *P* the longest time
  between two of its presentations, at most (2 + *E*) *P* + 2 cycles, provided *P* is at most
  ``TcmRsvTimeout`` (else the holding times out).
* While the ITCM's compute holder does not request, a requester in a compute holder's place
  presented in every cycle is denied in at most one non-busy cycle in a row: the cycle that
  pays the holder turn owed before, or the one after its own grant over a fixed request, which
  pays the place turn. So a fetch that ``cmp_d``'s replay needs through ``cmp_if`` while
  ``cmp_d`` holds the ITCM's or a DTCM bank's reservation waits at most 2 + *B* cycles (3 + *B*
  for the first of the holding, which may have been presented before it; in the cycle after a
  DTCM holding starts it is not yet in the holder's place), *B* the ITCM's busy cycles it
  meets: write-backs, and the pending writes of read-modify-writes granted before an ITCM
  holding, in its first two cycles; add the ITCM scrubber's holding (4 + *E*) where it comes
  first. While no holder requests, the ITCM's fixed group still gets at least every other
  contested cycle, and its requests do not enter *P* while ``cmp_d`` holds: *P* is the replay loop with those fetches
  (instruction cache page, "ITCM bypass"; load-store unit page, "TCM turn").
* A candidate gets the reservation once the candidates before it in round-robin order have
  been served: at most ``NumCmp`` holdings (the other compute requester of the ITCM and the
  scrubber).
* So ``cmp_d`` is granted within (*L* + 2 + *E*) *P* + *R* cycles of its first denied
  presentation, where *R*, the wait for the reservation, is at most 4 + *E'* in a DTCM bank
  (the scrubber's holding) and 8 + 2 *E'* in the ITCM (``cmp_if``'s and the scrubber's), *E'*
  the write-back busy cycles during those holdings: *L* denied presentations make it a
  candidate, then the reservation wait, then at most three presentations as holder and those
  of *E*. This holds whatever the phase of the other requesters' use of the bank, including a
  control core or subordinate streaming sub-word stores, and for a block access presented
  intermittently (`8-byte compute accesses`_: the turns of both banks are paid or forfeited at
  its first presentation as holder of both).
* ``cmp_if``, presented in every cycle until granted, waits at most *W* = *L* + *R'* + 4 + *E*
  cycles, where *R'* is the holdings before it, at most two (the scrubber's and ``cmp_d``'s),
  each at most 4 + *E* cycles as an obstacle: a holding of ``cmp_d`` ends with ``cmp_d``'s grant
  or grants ``cmp_if`` in its place within its first 4 + *E* cycles. With no compute data
  request to the ITCM and no write to it, *W* = *L* + 4.
* The fixed group: only the holder and a requester in its place beat a fixed request. After the
  holder beats it, the next contested cycle goes to the fixed group (the holder turn binds every
  later holder); after a grant in the holder's place beats it, the next contested cycle goes to
  the fixed group or to a holder. So ``ctrl_d`` loses at most one non-busy cycle in a row
  while it requests in a DTCM bank (three there with 8-byte block accesses, `8-byte compute
  accesses`_) and two in the ITCM, and with the pending writes of read-modify-writes (at most
  two busy cycles in a row) it waits at most three cycles in a row in a DTCM bank and four in
  the ITCM; in the ITCM the write-backs of corrected words read by the two compute grants can
  land between them, for at most six. A holder's grants are at least *L* + 1 cycles
  apart while *L* stays the same (its count restarts from 0 at each; a requester that became
  the holder under a lower limit keeps the reservation when the limit rises). A partial write
  of ``ctrl_d`` or ``sub`` also waits while a compute requester holds the reservation: at
  most that holding ((2 + *E*) *P* + 2 cycles for ``cmp_d``, or its time-out).

These bounds are per port: the counts do not know which hart a request comes from. The compute
ports are shared by the harts, so a hart's bound needs the requester's help:

* ``cmp_if``: the instruction cache presents a refused ITCM fetch again in every cycle until
  the ITCM takes it, and takes the waiting harts in round-robin order (instruction cache page,
  "ITCM bypass"). With *W* the port's bound above, a hart's refused fetch is taken within
  ``NumHarts`` *W* cycles; while ``cmp_if`` is in a compute holder's place, within
  ``NumHarts`` (3 + *B*) cycles (and a scrubber holding, 4 + *E*, before them).
* ``cmp_d``: the load-store unit presents, while a hart waits for a TCM, only the requests of
  the hart holding the turn, and passes the turn on its grant in round-robin order (load-store
  unit page, "TCM turn"). With *P* the turn hart's replay loop, a hart's refused access is
  granted within ``NumHarts`` ((*L* + 2 + *E*) *P* + *R*) cycles.

8-byte compute accesses
~~~~~~~~~~~~~~~~~~~~~~~

A ``cmp_d`` 8-byte block access (`Address decode and access rules`_) needs both DTCM banks in
the same cycle, so that it is single-copy atomic with respect to every other DTCM access (the
Zilsd rule for an aligned 8-byte access): no write of the control core or the AXI4 subordinate
can land between its two words. It is the compute request of both DTCM arbiters, and it is
granted in both or in neither: a bank that could take it while the other cannot does not take
it, and that cycle changes no arbitration state of that bank other than what a denied compute
cycle changes (the count counts it as denied; no grant, turn or reservation is lost).

Let *pair first* be the AND of the two banks' registered terms *compute first* (``cmp_d`` holds
the bank's reservation and the bank's fixed group is not owed its turn; a DTCM bank has one
compute requester, so its only turn is the holder turn), a register term. In a
cycle where the block access requests:

* it is granted when neither bank is busy (pending write or zero fill), neither bank's
  reservation is held by its scrubber, and either *pair first* holds or neither bank has a
  fixed request;
* in each bank, the fixed group is held back for it (granted nothing) when *pair first* holds,
  also in a cycle where the access itself cannot be granted because the other bank is busy:
  without this hold the fixed requesters of the two banks could keep the banks busy in turn and
  starve the block access. Otherwise the block access never beats a fixed request, and a bank
  whose fixed group wins grants it as before;
* a bank's scrubber is granted only as the holder (the bank has a port request);
* a bank that is owed its fixed group's turn, is not busy and has no fixed request forfeits the
  turn (it is cleared), so that a turn owed in a bank that its fixed requesters no longer use
  cannot keep *pair first* low while the other bank streams.

Both banks' counts count the denied cycles of the block access and both are cleared by its
grant; a grant that beats a fixed request in a bank owes that bank's fixed group its turn, as
for a single-word compute access. The read-modify-write hold of each bank applies while
``cmp_d`` holds that bank's reservation.

Bounds, with the block access presented in every cycle from cycle 1 on: it is granted at the
latest in cycle *L* + 9 + *E*, *E* counted over both banks: at most *L* denied cycles before it
is a candidate in both banks (each bank's count counts every denied cycle of it), at most 4 +
*E* cycles in which a scrubber holds a bank's reservation (the two banks' holdings overlap),
then, holding both, at most two cycles of pending writes granted before the holds, one turn
paid in each bank, and the grant. The fixed groups' bound changes only in the DTCM banks and
only while a block access waits under *pair first*: ``ctrl_d`` then loses at most three
non-busy cycles in a row (at most two in which the other bank finishes its pending writes, then
the grant of the block). The ITCM and single-word DTCM accesses keep the bounds above.

The background scrubber's read (see `Background scrubber`_) is granted in a free cycle in which
no port requests the bank, or as the holder of the bank's reservation. After ``TcmScrubMaxWait``
(16) denied cycles of one request it is *urgent* and a candidate for the reservation at the end
of the first urgent cycle in which it is not granted; as the holder it goes before both groups,
except that in a cycle where the fixed group is owed the holder turn and requests, the fixed
group is granted (and the turn paid); the place turn does not bind it. So a scrubber read waits
at most ``TcmScrubMaxWait`` + 1 denied cycles, then the holdings of the compute requesters
before it in round-robin order (at most ``NumCmp``: 4 + *E* cycles for ``cmp_if``, (2 + *E*) *P*
+ 2 for ``cmp_d``), then its own holding, at most 4 + *E* cycles; and the bounds on ``ctrl_d``
above still hold. The urgent flag and the scrubber's request are registers.

A bank is busy, for every requester, in each cycle its background write port uses the RAM: the
cycle of a pending write (below) and every cycle of the zero fill after reset. A request to an
erroring address is never held up by a busy bank (only by the zero fill, see above). A compute
request that waits through the zero fill counts as denied, so its count may saturate there and
it becomes a candidate, as after any long denial.

Initialization after reset
--------------------------

The RAMs power up with random contents, so most words would fail SECDED, and a partial write
(a read-modify-write) over an uncorrectable word would be dropped with ``poison`` (a compute
write) or zero the bytes it does not write (a repair, see `Writes, read-modify-write and
forwarding`_). The
subsystem therefore initializes its arrays itself: after reset each bank's sweep engine
(``idscp_tcm_sweep``) writes every word of the bank with zero data and valid check bits (the
all-zero word is a code word of both SECDED codes; it goes through the bank's encoder like any
write), one word per cycle from index 0 up, the ITCM and both DTCM banks in parallel. While a
bank fills, its arbiter grants nothing (``req_ready`` low for every request to that memory).
ITCM and DTCM finish separately; both DTCM banks finish in the same cycle. Requests to the
ITCM are accepted as soon as the ITCM is done, requests to the DTCM as soon as the DTCM is
done, and error requests (which reach no bank) once both are done, when ``init_done_o`` rises.
Requesters do nothing special: their requests wait, or they withdraw and retry.

Timing, counting the first ``clk_i`` cycle after ``rst_ni`` is released as cycle 0 (``rst_ni``
is the synchronized core reset, released on a clock edge): a bank of *D* words writes word *i*
in cycle *i*, for *i* from 0 to *D* - 1, and accepts requests from cycle *D*; a request held
from reset on is accepted in cycle *D* (if no higher-priority request is present).

=============  ===========  ==============  ===============  ===============  ================
config         ITCM words   DTCM words      ITCM requests    DTCM requests    ``init_done_o``
               (fill)       per bank        from cycle       from cycle       high from cycle
=============  ===========  ==============  ===============  ===============  ================
server-main    8,192        16,384          8,192            16,384           16,384
                                                                              (41.0 us)
bringup-min    512          512             512              512              512 (1.3 us)
=============  ===========  ==============  ===============  ===============  ================

In general the ITCM takes ``ItcmBytes / 8`` cycles, the DTCM ``DtcmBytes / 8`` (each bank holds
half the DTCM in 64-bit-spaced 32-bit words), and ``init_done_o`` rises at the larger of the two
(times at 400 MHz). The fill raises no ECC event (nothing is read) and is not repeated until the
next reset.

Structure, in each bank: the sweep engine is a two-state machine (``ZeroFill``, ``Serving``,
``tcm_sweep_state_e`` in ``idscp_tcm_pkg``) with a word counter of ``log2(Depth)`` bits, both
reset. In ``ZeroFill`` the counter steps every cycle; after the last word the state becomes
``Serving``, the counter has wrapped to 0, and ``init_done`` is the state register itself. The
bank's *background write port* is the RAM access that does not come from a granted request:
``bg_we = init_we | wr_valid_q`` selects, on the RAM's address, data and write-enable inputs,
between the granted request and ``bg_idx`` / ``bg_data``, which are the sweep counter and zero
during the fill and the pending-write register otherwise. ``bg_we`` is also the arbiter's
``busy_i``. The two background sources never coincide: nothing is granted during the fill, so no
read-modify-write is in flight.

Background scrubber
-------------------

Each bank has a scrubber (``idscp_tcm_scrub``) that owns the last slot of the bank's arbiter
and reuses the sweep engine's counter and the background write port, so it adds nothing to the
request path.

* Requests: while ``cfg_i.scrub_en`` is set and the bank's fill is done, the scrubber requests
  one read of word ``idx_o`` of the sweep counter. After each grant the next request comes
  ``scrub_interval`` cycles later (0 acts as 1: a request in every cycle), counted by a
  down-counter loaded on the grant; clearing ``scrub_en`` withdraws a request not yet granted,
  and the first request after ``scrub_en`` rises comes at once. On an idle bank the scrubber
  therefore reads one word every ``scrub_interval`` cycles (plus one cycle after each
  correction, the write-back), and sweeps the bank in ``Depth * scrub_interval`` cycles: 8,192
  words for the ITCM and 16,384 per DTCM bank in server-main, 512 each in bringup-min. After
  reset the sweep starts at word 0, in the order of the fill.
* Address counter: in ``Serving`` the sweep counter advances by one, wrapping at the bank's
  depth, in each cycle its ``step_i`` input (the scrubber's grant) is high.
* Bounded wait: a counter of denied cycles of the current request, saturating at
  ``TcmScrubMaxWait``; at that value the request is urgent (`Arbitration`_).
* Result: a scrubber read is answered to nobody (no port response). A corrected single error is
  written back (`Writes, read-modify-write and forwarding`_) and reported as ``ErrSrcScrub``,
  ``SevCorrectable``, the word's byte address, the syndrome and ``requester.kind = SrcScrub``. An
  uncorrectable word is not written and is reported as ``ErrSrcItcm`` or ``ErrSrcDtcm``,
  ``SevUncorrectable``, requester ``SrcScrub``; it is found again, and reported again, on every
  later sweep until software rewrites it (a full-word write or a repair). A word whose read was
  forwarded from a pending write raises nothing and is not written back.

Pipeline timing
---------------

==========  ========================================================================  =========
cycle       work                                                                      stage
==========  ========================================================================  =========
0           port decode and firewall, arbitration, request mux; SECDED encode of      ``ac_``
            every requester's write data in parallel; RAM address and write (a
            full-word write lands now)
1           RAM read data, SECDED correction, forwarding from the pending write,      ``rd_``
            lane select and response; merge of a partial write, AMO arithmetic,
            load of the pending-write register (also the write-back of a corrected
            read); held-state checks; ECC event registered
2           pending write: compare of its two copies, index parity, SECDED encode     ``wr_``
            and RAM write; ECC event output
==========  ========================================================================  =========

During the zero fill after reset the banks do only cycle-0 work of their own: each writes one
zero word per cycle and no request enters the pipeline.

Longest paths (estimated for the slow corner, 2.5 ns): cycle 0, request valid to the arbiter
(see `Handshake`_ for the gate depth), the grant into the one-hot AND-OR mux of the requesters'
code words (whose select for the fixed requesters is the fixed group's choice ANDed with the
arbiter's term "the fixed group is taken", which leaves out the busy input, so that the fixed
grants and the readies built on them are not the select tree's net) and the 2:1 mux between the request and the background write port into the RAM
inputs. The SECDED encoders (about four XOR levels) are off that path: each bank encodes every
requester's write data from the request fields, in parallel with decode and arbitration (five
(72,64) encoders for the ITCM, three (39,32) per DTCM bank, plus one for the background word from
registers), and the grant selects among code words; the data path from the requester's
``wdata`` to the RAM is encoder plus mux, in parallel with the valid-to-grant path. Cycle 1, RAM
clock-to-data, the SECDED
decoder (syndrome tree, syndrome compare, correcting XOR), the forwarding mux, then the AMO
adder or comparator (about 1.1 ns) and the result mux into the pending-write register. The
response leaves the subsystem after the decoder and the lane select; the requester registers it
(see "Pipelining for the clock" in :doc:`../architecture`).

What the protection of `Control and held state`_ adds to these paths: in cycle 0 one XOR level on
the RAM write data after the 2:1 mux (the injection mask, from registers; zero unless armed), and
two parity bits per requester computed beside the encoders and muxed with the grant like the
other fields; in cycle 1 a second decoder on the held write code word and two parity checks of
flops, all in parallel with the RAM decoder and shorter than it, into the poison output and the
pending-write enable; in cycle 2 a 64-bit (32-bit) compare of the two pending-word copies (about
seven levels) beside the encoder, into two check bits of the RAM write data, and a 14-bit
parity of the index into the RAM write enable. The arbiter's ``busy_i`` stays the OR of two
flops. The uncorrectable-event timing is unchanged: an ECC event is registered at the end of
cycle 1 and on ``err_o`` in cycle 2 (the "Meeting the 6-cycle target" table of
:doc:`emu`).

The 8-byte block access adds one term to each DTCM bank's compute grant: the grant of the
block access, an AND of the other bank's fixed-request OR with register terms (busy, scrubber
holder, *pair first*), made once in ``idscp_tcm`` and given to both banks. A late fixed valid
of one bank reaches the other bank's grant (and its RAM mux select) through the AND2 with its
decode, the OR2 of the bank's fixed requests, this AND-OR and the bank's final AND: the same
depth as the path to its own bank's compute grant. The hold of the fixed group is a register
term selected by the block decode (request fields), so no fixed grant depends on the other
bank's requests.

The zero fill adds no logic to the path from ``req_valid`` to the RAM: the 2:1 mux between the
request and the background write port was there for the pending write, and its select ``bg_we`` is
an OR of two flops; the choice between the sweep counter and the pending-write register (``bg_idx``,
``bg_data``) and its encoding are made from registers only, in parallel with decode and arbitration.
The arbiter's ``busy_i`` is the same early signal. The one addition on a ready path is an AND of
``init_done_o`` (three flops) with an error request's decode, which is shorter than the arbitration
path.

Writes, read-modify-write and forwarding
----------------------------------------

A full-word write (ITCM ``be = 0xFF``; DTCM ``be`` covering the whole half, not an AMO) is encoded
and written in cycle 0.

A partial write (some bytes of a SECDED word) and an AMO are read-modify-write operations. The
word is read in cycle 0 (data in cycle 1). In cycle 1 the corrected old word is merged with the
written bytes (or combined with the AMO operand) and the result loaded into the bank's
pending-write register; in cycle 2 it is encoded and written, and the bank is busy (``req_ready``
low for all its requesters). The response still comes in cycle 1: for an AMO it carries the old
value. A correctable error in the old word is corrected, and the merged word written back with
fresh check bits. If the old word is uncorrectable, an uncorrectable event is raised in every
case, and:

* a partial write (not an AMO) whose ``src.kind`` is ``SrcCtrl`` (the control core) or
  ``SrcAxiSub`` (the AXI4 subordinate) *repairs* the word: the bytes it writes are written, the
  bytes it does not write become zero, and the word gets fresh check bits, in cycle 2 like any
  pending write. Its response has ``poison = 0`` and ``err = 0``. This is the only way the
  control core can rewrite a poisoned ITCM word, since its data port writes at most 4 bytes of
  the 8-byte word: firmware repairs it with two 32-bit stores (the first zeroes the other
  half), a boot loader with a full-word write or a combined pair of beats;
* any other read-modify-write (a compute partial write or AMO to the DTCM, and any AMO) writes
  nothing and answers ``poison``; the word keeps its bad check bits, so later reads see the
  error as well.

Hazards, all within one bank:

* a read or read-modify-write accepted in cycle 1 reads the RAM before the pending write of
  cycle 2 lands; when it addresses the word of the pending write, its cycle-2 data is taken from
  the pending-write register (forwarding), so a read returns the merged data and a second
  read-modify-write merges onto the first;
* a full-word write accepted in cycle 1 to the word of the read-modify-write in its cycle 1 is
  younger and covers the whole word, so the pending write is dropped (the AMO still returns the
  old value);
* an AMO is atomic because every other access to its word in the cycle between its read and its
  write is ordered after it by the two rules above.

Back-to-back read-modify-writes to one bank sustain two in four cycles; full-word writes and
reads sustain one per cycle.

A repair is a pending write like any other, so the hazard rules apply to it unchanged (a
younger full-word write drops it, a younger read is forwarded the repaired word).

Write-back of corrected words (correct-on-read): a read on any port, or a scrubber read, whose
word has a corrected single error loads the corrected word into the pending-write register,
like a partial write with no byte written, and it is written with fresh check bits in cycle 2;
the bank is busy in that cycle, as for any pending write. So single errors do not accumulate
into double ones, and the hazard rules above order the write-back against every younger access
to the word: a full-word write accepted in the next cycle drops it (the write's data stays), a
read or partial write accepted in the next cycle is forwarded the corrected word (a partial
write merges onto it), and neither raises a second event. Requests accepted later read the
corrected RAM word. An uncorrectable word is never written back. The corner case of a scrubber
write-back and a control-core store to the same word therefore ends with the store's data in the
word with valid check bits and exactly one event, the scrubber's.

Every word holds a valid code word from the end of the zero fill on, so a partial write (a
control-core ``sb`` to its stack, a 32-bit write into a 64-bit ITCM word) into a word that
software never wrote merges onto zero; software and boot loaders need not pre-write the TCMs.

ECC events
----------

Each bank reports the ECC result of the word it read in cycle 1 (reads, scrubber reads, partial
writes and AMOs; not when the data was forwarded from the pending write), registered, on its
event output in cycle 2: ``ErrSrcItcm`` or ``ErrSrcDtcm`` (``ErrSrcScrub`` for a correction by
the scrubber), ``SevCorrectable`` for a corrected single error, ``SevUncorrectable`` for an
uncorrectable one (the response carried ``poison``, or the access was a repair), the byte address
of the word, the syndrome (zero-extended to 8 bits) and ``requester = req.src`` (``SrcScrub`` for
the scrubber). A corrected word read on any path is written back (`Writes, read-modify-write and
forwarding`_). An upset of the bank's held state (`Control and held state`_) is reported as
``ErrSrcItcm`` or ``ErrSrcDtcm``, ``SevUncorrectable``, syndrome ``TcmSynHeldState`` (0xFF),
the word address the bank held: from cycle 1 for the access itself (in place of its ECC result,
on ``err_o`` in cycle 2 like it), or from cycle 2 for a pending write, on ``err_o`` in cycle 4.

Both kinds of event always reach ``err_o``, also when a pending-write upset and the ECC result of
the access behind it (accepted one cycle after the read-modify-write or write-back) are seen in the
same cycle 2. The rule that makes this lossless without a queue: the pending-write event waits
one cycle in a register of its own (valid, word address, requester) and takes the bank's event
register in the next cycle; that cycle never has an ECC result of its own, because the pending
write made the bank busy, so nothing was granted in it and nothing is read in the cycle after
(assertion ``held_event_alone_a`` in ``idscp_tcm_bank``). So the access behind the pending write
reports in its cycle 2 (on ``err_o`` in cycle 3 of the pending write's count) and the pending
write's upset one cycle later, and no event can wait longer than one cycle or overflow.

Error injection
---------------

``inj_i[k]`` comes from the error management unit's ``INJ_CTRL`` registers (``InjItcm``,
``InjDtcm0``, ``InjDtcm1``). While ``arm`` is high, the next write into that bank after the zero
fill (a full-word write, a pending write of a read-modify-write or repair, or a write-back; by
any requester) stores its code word with bit ``bit_a``, and ``bit_b`` when ``double_err``, of
the stored code word inverted (bits 0 to 63 or 0 to 31 are data, above them the check bits; 72
and 39 bits in all). An index past the code word inverts nothing and the injection still
completes. ``inj_done_o[k]`` pulses in the cycle after that write. The bank registers ``arm``
and the bit mask (so an injection armed in cycle *n* applies to writes from cycle *n* + 1), and
after an injection it ignores ``arm`` until it has seen it low, so one arming injects one word
even though the error management unit clears ``arm`` a cycle after the pulse. The error then
appears when the word is next read (or scrubbed), like a natural one.

Control and held state
----------------------

An upset in a flop of the TCM's control must not change data silently. Three measures:

* Response valids and routing: the per-port response valid and target registers of
  ``idscp_tcm`` (five valids, five 2-bit targets) are one triplicated register
  (``idscp_tmr_reg``, voted and scrubbed every cycle). In each bank the cycle-1 and cycle-2
  control flops (access valid, needs-data, returns-data, read-modify-write, AMO, scrubber read,
  pending-write valid) are triplicated too, and so is each sweep engine's state, whose upset
  would zero-fill a bank. Each bank's injection arm, spent and done flags and its injection
  mask (reset to zero), the requester of the access in cycle 1 (``rd_src``: it decides the repair
  allowance and names the requester of a record) and the two event-valid flops (the event
  register's valid and the held-state event's) are triplicated as well: an upset of one copy of
  the arm or mask cannot corrupt a write, and one of an event valid can neither drop nor invent
  a record. Their disagreement is ``sup_mismatch_o`` (below). The arbiters' registers
  (starvation counts, reservation holder and its idle count, owed turns, round-robin pointers)
  are single flops: an upset there changes which request is granted when, never the data of an
  access, and the bounds of `Arbitration`_ hold again from the next grant of each requester.
* Reporting of the triplicated registers: each ``idscp_tmr_reg`` of the subsystem (the response
  state, each bank's pipeline control and sweep state, and the two counting registers below; 9
  in all) gives one bit of a mismatch vector (high while its copies disagree). A register whose
  copies disagree in a cycle *n* and agreed in cycle *n* - 1 is a new disagreement. The vector
  and its new bits are registered (``u_mm_edge``, the common cell ``idscp_tmr_mm_edge``, whose
  two registers are triplicated themselves), and in
  cycle *n* + 1 a cycle with new disagreements raises one event on ``err_o[TcmErrVoter]``:
  ``ErrSrcTcmVoter``, ``SevCorrectable``, address zero, requester zero, syndrome the number of
  new disagreements of cycle *n* (1 to 9). An event is an edge per new disagreement, not a
  level: a copy stuck at a wrong value gives one event and masks only later upsets of its own
  register; every other register's upsets are still reported. The output is used by no other
  event, so no TCM event can take its place or be taken by it. The port multiplexers
  ``idscp_tcm_port_mux`` on the sub port (instantiated twice by the top level: the debugger
  ahead of the AXI4 subordinate, that pair ahead of the context queue's source reader) report
  their voters through the top level (`Integration`_).
* Held request state (cycle 1): the write data and AMO operand are kept as their SECDED code word
  (the code word each requester's encoder made in cycle 0 for the full-word path, so it costs no
  logic), checked by a second decoder in cycle 1; the word index carries a parity bit, and the
  kept byte enables and AMO operation another, both computed per requester in cycle 0 beside
  the encoders. A failed check makes the access write nothing (no pending write, no
  write-back), answer ``poison`` and raise the held-state event.
* Pending write (cycle 2): the merged word is loaded into two registers; before it is encoded the
  two are compared, and on a mismatch the word is written with its two highest check bits
  inverted, so that
  it reads back as uncorrectable (never wrong data with fresh check bits), and the held-state
  event is raised. The pending index carries the parity bit from cycle 0; on a failure the word
  is not written at all (writing it elsewhere would spoil another word) and the event is raised.
  A read forwarded from a failed pending word is answered with ``poison``.

Why duplication and not a code word or parity for the pending word: the merged word (or AMO
result) exists only at the end of cycle 1, after the RAM decoder, the merge and the 32-bit AMO
adder; encoding it, or computing its parity, there would add four to six XOR levels to the
longest path of the bank. A second copy costs no logic in cycle 1, and the compare runs in
cycle 2 in parallel with the encoder that is there anyway. For the held request the code word is
free (the encoders exist for the full-word path), and the parity bits of the index and byte
enables come from request fields in cycle 0, off the grant path.

Not covered: a transient in combinational logic (outside the single-flop upset model), and an
upset in the RAM word itself, which SECDED handles. The scrubber's timer, wait counter and sweep
counter and the arbitration registers are not protected: an upset there only moves a scrubber
read or a grant by some cycles.

DTCM write snoop
----------------

The LR/SC reservations of the compute harts live in the load-store unit; a reservation must be
broken by a write to its word from another requester. ``wr_snoop_o[b]`` reports, one cycle after
acceptance and from registers, every write or AMO accepted by DTCM bank *b* from a port other
than ``cmp_d``: the control core's data port and the AXI4 subordinate (the fetch ports cannot
reach the DTCM). ``valid`` is a one-cycle pulse and ``addr`` the byte address bits 31:2 of the
written word (the request address). Erroring requests (firewall, out of range, bad strobes)
write nothing and are not reported; neither are the banks' own writes (pending writes of an
accepted request, which was reported when accepted, write-backs and the zero fill). A bank
accepts at most one request per cycle, so the two entries report up to two writes per cycle.
The compute data port's own writes are not reported: the load-store unit sees them itself.

Not built yet
-------------

* A status bit of system control for ``init_done_o`` (see `Integration`_).
* A register for the scrubber's wait bound: ``TcmScrubMaxWait`` is a constant of
  ``idscp_tcm_pkg`` (16), because ``idscp_tcm_cfg_t`` has no field for it.

Assertions
----------

All written with the shared macros; the single-expression ones use ``IDSCP_ASSERT_EXPR`` so that
the formal tools can take them.

* ``idscp_tcm_arb``: grant one-hot or zero, only to a requester that takes part, none while
  busy; the reservation one-hot or empty; no fixed read-modify-write granted while a compute
  requester holds the reservation; some grant whenever a request takes part, the bank is not
  busy and no block access is refused; the holder of a free bank granted unless the holder turn
  and a fixed request stand against it; only the holder or a requester in its place beats a
  fixed request, the holder never while the holder turn is owed, a requester in its place never
  while either turn is owed; a holder's single-word presentations denied in a free bank at most
  once per holding; each compute requester's grants as holder over a fixed request at least
  *L* + 1 cycles apart; requester 0 (``ctrl_d``) denied in at most one non-busy cycle in a row
  while it takes part in a DTCM bank (three with `8-byte compute accesses`_) and two in the
  ITCM; a block access granted only where the bank
  could take it, and the fixed group held back for it only under the bank's own compute-first
  register.
* ``idscp_tcm_scrub``: a grant only to a request; the wait counter in range and the urgent
  flag only at its bound; a request that is not granted stays until granted or disabled.
* ``idscp_tcm_sweep``: the counter stays in range (below the bank depth); exactly one of
  ``init_we`` and ``init_done``; during the fill the counter steps by one each cycle, the fill
  continues until the last word and ends right after it with the counter at 0; done stays
  high; after the fill the counter holds without ``step_i``.
* ``idscp_tcm_bank``: a pending write never coincides with a grant, nor any background write;
  the RAM write sources (full-word request write, pending write, zero fill) are mutually
  exclusive (one-hot or none); no grant before the fill is done; no read or pending write in
  flight during the fill; a response exactly one cycle after each port grant (none for the
  scrubber) and at no other time; a pending write only after a read-modify-write or a
  write-back; a scrubber access is a read; a corrected read is written back unless superseded or
  its held state failed; an uncorrectable read (not a repair) is never written; a repair only for
  a partial write, never poisoned, and written unless superseded; a poisoned response never
  followed by a pending write; ``inj_done_o`` a single pulse; RAM control and ``inj_i.arm``
  known. No assertion checks that the held-state checks pass: they fail exactly when an upset
  is being caught.
* ``idscp_tcm``: each request has exactly one target (a bank, both DTCM banks for a ``cmp_d``
  block access, or err); a block access is granted by both DTCM banks in the same cycle or by
  neither, and only a block access is granted by both; an error request is
  accepted at once after ``init_done_o``; no request is accepted to the ITCM before the ITCM
  fill is done, to the DTCM before the DTCM fill is done, nor an error request before
  ``init_done_o``; ``init_done_o`` stays high once high; the DTCM banks finish together;
  ``req_ready`` only with ``req_valid``; a response exactly one cycle after each acceptance;
  each bank answers exactly the ports it granted; the two DTCM banks and the ITCM never grant
  the same port; no compute-port write reaches the ITCM and no compute access to the private
  window reaches a DTCM bank; a firewall violation is always an error request; at most one port
  writes a DTCM bank per cycle (the snoop); the snoop valids and, while valid, addresses known.
* Known outputs: ``req_ready``, ``rsp_valid``, ``rsp.err`` while valid, the firewall event
  valids, ``init_done_o``, ``inj_done_o``. RAM data and what is derived from it (``rdata``,
  ``poison``, ECC events) are not checked for X.

Integration
-----------

Connect ``err_o[i]`` for ``i`` in ``0 .. idscp_tcm_pkg::TcmNumErr - 1`` to the error
management unit. Connect ``init_done_o`` to a status bit of system control, so that software and
a boot loader on the AXI4 subordinate can see when the TCMs are ready; nothing needs to wait for
it, because requests wait by themselves, but an AXI4 boot write issued right after reset stalls
for up to ``DtcmBytes / 8`` cycles (16,384 in server-main). A control core released with
``ctrl_fetch_en_i`` before the fill ends simply waits for its first fetch. ``cfg_i.starve_limit``
resets to ``Cfg.StarveLimitReset`` in system control. The AXI4 subordinate connects to the
``sub`` port. A requester that cannot wait (the instruction cache bypass, the load-store unit)
may drop a request that was not accepted (see `Withdrawn requests`_). ``cfg_i.scrub_en`` and
``cfg_i.scrub_interval`` come from system control's ``SCRUB_CTRL``. Connect ``inj_i`` to the
error management unit's injection outputs ``InjItcm`` to ``InjDtcm1`` (three consecutive
indices) and ``inj_done_o`` to its injection-done inputs of the same indices. Connect
``wr_snoop_o`` (both entries) to the load-store unit's snoop input, which breaks every LR/SC
reservation on a reported word.

What was run
------------

At the RTL with the grants in a compute holder's place (commit ``c9c0d0f``, 2026-12-21):

* ``make lint-verilator lint-slang lint-format``, both configurations: passing.
* ``python3 dv/run_tests.py --tb tcm --test tcm --jobs 3``: 94 passed, 0 failed, both
  configurations. The tests and their reference model (``tcm_model``, ``tcm_arb_model``,
  ``tcm_bound_monitor``) are written from this page; the model predicts every grant of every
  cycle whose outcome it can know, and the monitor checks the bounds of `Arbitration`_ and
  `8-byte compute accesses`_ from the observed grants. Per test, the test plan ("TCM
  subsystem") gives what each checks. ``tcm_place`` (18 lines: ``cmp_d`` reading the ITCM and
  presenting again only after *K* grants of ``cmp_if`` and a delay, against ``sub``'s reads,
  ``ctrl_if``'s fetches, ``ctrl_d``'s reads or byte stores and the urgent scrubber) fails in
  every line on the arbiter before grants in a holder's place, for example ``L 1 K 1 D 3: cmp_d
  access 00000010 first denied in cycle 1544 not granted by cycle 1592, bound (L + 2 + E) P + R
  = 47 cycles (P 13)``; ``tcm_place_dtcm`` (18 lines: the same for a DTCM access, a block
  access included, while the ITCM's fixed group requests in every cycle) fails in every line
  on the arbiter without the DTCM holding's term, for example ``L 8 K 2 D 5: cmp_if fetch
  presented in cycle 1706 denied 4 cycles while cmp_d holds a DTCM bank (holding 1) by cycle
  1709, bound 3 + B (B 0)``.
* ``make formal``: the arbiter's proof (``dv/formal/tcm_arb``: the arbiter's own assertions and
  a checker written from `Arbitration`_, on the ITCM's arbiter with a free DTCM holding term,
  one DTCM bank's and both DTCM banks' with the block access's rules, *L* from 0 to 3 and free
  to change in any cycle) proved, 2 to 6 s a task; each of the checker's properties was shown
  to fail on a copy with a planted fault (test plan, "Formal proofs"). The checker is also
  bound in ``dv/tb/tcm``.
* ``make synth UNIT=idscp_tcm`` (server-main, ``syn/unit.sdc``): +141.1 ps, below the +250 ps
  margin (synthesis page, "Last runs of single units"), port to port at the 30 % budgets;
  inside the whole top that path is timed end to end (``make synth``: +431.1 ps server-main,
  +465.2 ps bringup-min).
* ``make pnr UNIT=idscp_tcm`` (bringup-min): 19,680 cells, every net routed, no router DRC
  violation, setup +163.0 / +580.4 ps and hold +66.8 / +13.3 ps at WC / BC (synthesis page,
  "Layout of bringup-min, unit by unit").
* The top-level tests of the reservation, every line passed: ``top_itcm_ld_fair``,
  ``top_itcm_fair``, ``top_dtcm_ld_fair`` and ``top_itcm_sub_stream`` (test plan; the last fails
  in every line on the arbiter before grants in a holder's place: ``sub_stream: hart 0 made 0
  iterations in 8000 cycles, at least 5 expected``).
* Not run: ``make coverage``.
