TCM subsystem
=============

The TCM subsystem (``rtl/tcm``, top module ``idscp_tcm``) holds the instruction TCM (ITCM) and
the data TCM (DTCM) of the complex, both protected by SECDED ECC, with the arbitration between
the five requester ports, the hardware firewall that keeps the compute harts out of the control
core's memory, and the atomic memory operation (AMO) unit. It refines the TCM port and the
firewall rules of :doc:`../architecture`.

Files
-----

====================  =====================================================================
file                  contents
====================  =====================================================================
idscp_tcm_pkg.sv      port and error-event indices, the number of error-event outputs
idscp_tcm_amo.sv      32-bit AMO arithmetic (combinational)
idscp_tcm_arb.sv      per-bank arbiter: fixed priority, anti-starvation counter, scrubber slot
idscp_tcm_bank.sv     one SECDED bank: arbiter, RAM, read-modify-write, forwarding, ECC event
idscp_tcm.sv          top: port decode and firewall, one ITCM and two DTCM banks, responses
====================  =====================================================================

Parameters
----------

=========  ======================  =============================================================
name       type                    use
=========  ======================  =============================================================
``Cfg``    ``idscp_cfg_t``         ``ItcmBytes`` and ``DtcmBytes`` (powers of two, 1 KB to
                                   1 MB, checked at elaboration); default ``ServerMain``
=========  ======================  =============================================================

Ports
-----

``clk_i``, ``rst_ni``
  Core clock and asynchronous active-low reset.

``cfg_i`` (``idscp_tcm_cfg_t``)
  ``starve_limit``: see `Arbitration`_. ``scrub_en`` and ``scrub_interval`` belong to the
  background scrubber, which is not built yet; they are read by nothing.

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
  ``TcmErrItcm``, ``TcmErrDtcm0``, ``TcmErrDtcm1`` (the ECC result of each bank's read), and
  ``TcmErrFwCmpD``, ``TcmErrFwCmpIf`` (firewall, one per compute port). Each is a single-cycle
  pulse from a register.

Handshake
---------

A request is accepted in the cycle where ``req_valid`` and ``req_ready`` are both high. Its
response (``rsp_valid`` high for one cycle) comes exactly one cycle after acceptance, with no
back-pressure; every request, read, write or AMO, gets one. ``req_ready`` is combinational from
this port's and the other ports' ``req_valid`` and request fields and from registers of the
subsystem; it never depends on a response or on anything outside the requests. A requester must
not derive ``req_valid`` from ``req_ready``. The subsystem does not need a request that was not
accepted to stay stable: a requester may withdraw it (the instruction cache and the load-store
unit answer "not granted" to their own requester and retry later).

Response fields: ``rdata`` is the 64-bit lane. An ITCM read returns the whole corrected 64-bit
word. A DTCM read returns the corrected 32-bit word in its half of the lane (``addr[2]`` = 0:
bits 31:0, ``addr[2]`` = 1: bits 63:32), the other half zero. An AMO returns the old value in
its half. A write returns zero. ``err`` is an access error, ``poison`` an uncorrectable ECC
error of the word read.

Address decode and access rules
-------------------------------

Bits 2:0 of ``addr`` select nothing in the ITCM (``be`` selects the bytes of the 64-bit word).
In the DTCM, ``addr[2]`` selects the bank and therefore the half of the lane; ``be`` of a write or
AMO must lie within that half. A request is answered with ``err`` (and touches no RAM) when:

* its address lies outside the configured ITCM (``0x0000_0000`` + ``ItcmBytes``) and outside
  the configured DTCM (``0x0010_0000`` + ``DtcmBytes``), or in a TCM its port cannot reach;
* it is an AMO (``amo != AmoNone``) to the ITCM;
* it is a DTCM write or AMO with ``be`` bits outside the half selected by ``addr[2]``, or an AMO
  whose ``be`` does not cover the whole 32-bit word;
* it violates the firewall (next section).

Such a request is always accepted at once (``req_ready`` high), whatever the banks are doing.

Firewall
--------

The firewall is a property of the port, not of ``src``: every request on ``cmp_d`` and
``cmp_if`` is checked. A compute request that writes the ITCM (``we`` or an AMO) or that
addresses the control core's private DTCM window (``idscp_pkg::in_ctrl_private_window``: the
lowest quarter of the DTCM) is not performed. It is answered with ``err`` one cycle later and
reported on its port's firewall event output in that same cycle: ``ErrSrcFirewall``,
``SevUncorrectable``, the request address, ``requester = req.src``, syndrome zero.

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
in the same cycle when they address different banks, and the ITCM serves a third one.

Arbitration
-----------

Each bank has its own arbiter (``idscp_tcm_arb``) and grants at most one request per cycle.
Requesters of a bank, in priority order:

==========  ===========================================  ==============================
group       ITCM                                         DTCM (each bank)
==========  ===========================================  ==============================
fixed       ``ctrl_d``, ``ctrl_if``, ``sub``              ``ctrl_d``, ``sub``
compute     ``cmp_d``, ``cmp_if`` (round-robin)          ``cmp_d``
scrubber    background scrubber (lowest, idle)           background scrubber
==========  ===========================================  ==============================

The control core has fixed priority (its data port over its fetch port), then the AXI4
subordinate, then the compute ports. The anti-starvation counter of a bank counts the cycles in
which a compute request to that bank was denied since the last compute grant to that bank
(cycles without a compute request leave it unchanged, so a requester that withdraws and retries
keeps its count); a compute grant clears it. While the counter is at or above
``cfg_i.starve_limit``, the compute group is served before the fixed group, so a compute port
waits at most ``starve_limit`` cycles of denial plus the cycles the bank is busy with a pending
write. ``starve_limit = 0`` gives the compute group precedence always. The counter saturates at
255. Within the compute group of the ITCM, ``cmp_d`` and ``cmp_if`` alternate (``idscp_arb_rr``).

A bank is busy, for every requester, in the cycle its pending write (below) uses the RAM port;
a request to an erroring address is never held up by a busy bank.

Pipeline timing
---------------

==========  ========================================================================  =========
cycle       work                                                                      stage
==========  ========================================================================  =========
0           port decode and firewall, arbitration, request mux, SECDED encode of a    ``ac_``
            full-word write, RAM address and write (full-word writes are written now)
1           RAM read data, SECDED correction, forwarding from the pending write,      ``rd_``
            lane select and response; merge of a partial write, AMO arithmetic,
            load of the pending-write register; ECC event registered
2           pending write: SECDED encode and RAM write; ECC event output              ``wr_``
==========  ========================================================================  =========

Longest paths (estimated for the slow corner, 2.5 ns): cycle 0, request valid and address to
bank decode (a 12-bit zero compare), arbiter, the one-hot AND-OR request mux and the SECDED
encoder (about four XOR levels) into the RAM inputs; cycle 1, RAM clock-to-data, the SECDED
decoder (syndrome tree, syndrome compare, correcting XOR), the forwarding mux, then the AMO
adder or comparator (about 1.1 ns) and the result mux into the pending-write register. The
response leaves the subsystem after the decoder and the lane select; the requester registers it
(see "Pipelining for the clock" in :doc:`../architecture`).

Writes, read-modify-write and forwarding
----------------------------------------

A full-word write (ITCM ``be = 0xFF``; DTCM ``be`` covering the whole half, not an AMO) is encoded
and written in cycle 0.

A partial write (some bytes of a SECDED word) and an AMO are read-modify-write operations. The
word is read in cycle 0 (data in cycle 1). In cycle 1 the corrected old word is merged with the
written bytes (or combined with the AMO operand) and the result loaded into the bank's
pending-write register; in cycle 2 it is encoded and written, and the bank is busy (``req_ready``
low for all its requesters). The response still comes in cycle 1: for an AMO it carries the old
value. If the old word is uncorrectable, nothing is written, the response carries ``poison`` and
an uncorrectable event is raised; the word keeps its bad check bits, so later reads see the
error as well. A correctable error in the old word is corrected, and the merged word written back
with fresh check bits.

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

A partial write into a word that was never written may find an uncorrectable word (RAMs power up
with random contents). Software and the boot loader initialise a TCM with full-word writes before
it uses partial writes (the AXI4 subordinate combines two 32-bit beats of a burst into one
64-bit ITCM write, see :doc:`bus_sub`).

ECC events
----------

Each bank reports the ECC result of the word it read in cycle 1 (reads, partial writes and AMOs;
not when the data was forwarded from the pending write), registered, on its event output in
cycle 2: ``ErrSrcItcm`` or ``ErrSrcDtcm``, ``SevCorrectable`` for a corrected single error,
``SevUncorrectable`` for an uncorrectable one (the response carried ``poison``), the byte address
of the word, the syndrome (zero-extended to 8 bits) and ``requester = req.src``. The read path
does not write a corrected word back; the background scrubber will.

Not built yet
-------------

* Background scrubber: its requester slot is in each bank's arbiter, lowest priority, tied
  idle; ``cfg_i.scrub_en`` and ``cfg_i.scrub_interval`` are unused until it is built.
* Error-injection hooks (the error management unit's injection registers).

Assertions
----------

All written with the shared macros; the single-expression ones use ``IDSCP_ASSERT_EXPR`` so that
the formal tools can take them.

* ``idscp_tcm_arb``: grant one-hot or zero, only to a requester, none while busy; some grant
  whenever there is a request and the bank is not busy; a starved compute group wins.
* ``idscp_tcm_bank``: a pending write never coincides with a grant; a response exactly one
  cycle after each grant and at no other time; a pending write only after a read-modify-write;
  RAM control known.
* ``idscp_tcm``: each request has exactly one target (a bank or err); an error request is
  accepted at once; ``req_ready`` only with ``req_valid``; a response exactly one cycle after
  each acceptance; each bank answers exactly the ports it granted; the two DTCM banks and the
  ITCM never grant the same port; no compute-port write reaches the ITCM and no compute access
  to the private window reaches a DTCM bank; a firewall violation is always an error request.
* Known outputs: ``req_ready``, ``rsp_valid``, ``rsp.err`` while valid, the firewall event
  valids. RAM data and what is derived from it (``rdata``, ``poison``, ECC events) are not
  checked for X.

Integration
-----------

Connect ``err_o[i]`` for ``i`` in ``0 .. idscp_tcm_pkg::TcmNumErr - 1`` to the error
management unit. ``cfg_i.starve_limit`` resets to ``Cfg.StarveLimitReset`` in system control.
The AXI4 subordinate connects to the ``sub`` port. A requester that cannot wait (the
instruction cache bypass, the load-store unit) may drop a request that was not accepted.

What was run
------------

* Verilator 5.052 ``--lint-only -Wall`` and slang 11, both configurations (through a wrapper
  that sets ``Cfg = get_cfg(Config)``): no warning in this unit's files (warnings remain in
  shared packages).
* Yosys ``read_slang -D SYNTHESIS``, ``hierarchy -check``, ``proc``, ``check -assert``, both
  configurations: no problem found.
* ``verible-verilog-format`` leaves the files unchanged.
* A designer's random bench, not part of the repository (the committed tests are written from
  this page by the verification engineer): all five ports with random traffic, withdrawals,
  reads, full and partial writes, AMOs, firewall and out-of-range requests, random
  ``starve_limit``, and single and double bit errors injected into the RAM arrays in idle
  cycles, checked against a byte model of this page, including every ECC and firewall event;
  100,000 cycles on several seeds, both configurations, from random initial state with
  assertions on: passing. Forwarding and the dropped pending write were hit, and breaking either
  in a copy of the RTL made the bench fail.
* Not run: formal proofs, coverage, synthesis timing.
