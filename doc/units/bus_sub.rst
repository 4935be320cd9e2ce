AXI4 subordinate
================

The AXI4 subordinate (``rtl/bus``, top module ``idscp_axi_sub``) lets the SoC reach the TCMs
(boot loading) and the peripheral register blocks of the complex. It is a 32-bit AXI4 port
(32-bit address, 4-bit ID) that turns each burst into single-beat requests on the TCM
subsystem's ``sub`` port and on a register-bus requester port into the peripheral crossbar.

Files
-----

========================  ===============================================================
file                      contents
========================  ===============================================================
idscp_axi_sub_burst.sv    burst tracker: legality and region decode, beat address, count
idscp_axi_sub_rd.sv       read engine: AR and R FIFOs, R credits, beat issue and return
idscp_axi_sub_wr.sv       write engine: AW, W and B FIFOs, beat issue, ITCM write combining
idscp_axi_sub.sv          top: the two engines and the sharing of the TCM and register ports
========================  ===============================================================

Parameters
----------

``Cfg`` (``idscp_cfg_t``, default ``ServerMain``): ``ItcmBytes`` and ``DtcmBytes`` give the
mapped TCM sizes.

Ports
-----

``clk_i``, ``rst_ni``
  Core clock, asynchronous active-low reset of the port; at the top level ``rst_core_ni``
  through the debug module's reset synchronizer, which ``NDMRESET`` does not assert.

``tgt_rst_i``
  The TCM subsystem and the register bus are in reset (at the top level: from the edge that
  sets ``NDMRESET`` until the complex's reset release has passed its synchronizer); a level
  from flops. See `Reset of the targets`_.

``sub_lock_i``
  Firewall lock, a level from system control's ``SUB_LOCK.LOCK`` register (set by the control
  core, cleared only by reset); see `Firewall`_.

``axi_req_i`` (``axi_sub_req_t``), ``axi_rsp_o`` (``axi_sub_rsp_t``)
  The AXI4 subordinate port: AW, W, B, AR, R channels with valid/ready.

``tcm_req_valid_o``, ``tcm_req_ready_i``, ``tcm_req_o``, ``tcm_rsp_valid_i``, ``tcm_rsp_i``
  TCM port requester (to the TCM subsystem's ``sub`` port), ``src.kind = SrcAxiSub``.

``reg_req_valid_o``, ``reg_req_ready_i``, ``reg_req_o``, ``reg_rsp_valid_i``, ``reg_rsp_i``
  Register-bus requester (to the peripheral crossbar), ``src.kind = SrcAxiSub``; at most one
  request outstanding.

``rd_err_o``, ``wr_err_o`` (``idscp_err_event_t``)
  One registered single-cycle event per read or write burst that the subordinate itself
  answers with an error (unmapped, malformed or refused by the firewall, or on ``wr_err_o`` a
  write burst whose WLAST disagrees with its length, see `WLAST`_): ``ErrSrcSubordinate``,
  ``SevUncorrectable``, the burst start address, syndrome = the AXI response code (SLVERR for
  a WLAST error),
  ``requester.kind = SrcAxiSub``. A burst already answered as unmapped or malformed raises no
  second event for a WLAST error. Errors reported by a target (TCM ECC, register access errors)
  are logged by that target.

Channel registers and outstanding transactions
----------------------------------------------

Every AXI channel goes through an ``idscp_fifo_sync`` without fall-through: AW and AR depth 2,
W depth 2, B depth 2, R depth 4. ``aw_ready``, ``w_ready`` and ``ar_ready`` are the FIFOs' "not
full" flags ANDed with a flop that the first edge after the release of ``rst_ni`` sets, so they
are low while the port is in reset (and a FIFO in reset discards no handshaken transfer); the
same flop gates the FIFOs' pushes. ``aw_ready`` and ``ar_ready`` are also low while
``tgt_rst_i`` is high. B and R come from FIFO registers, so no combinational path runs from an
AXI input to an AXI output, and back-pressure is honoured on every channel.

Bursts accepted and not yet answered: a write burst is loaded into its engine only with one of
the two B FIFO entries reserved, and keeps it until its B is taken, so at most four write
bursts (two in the AW FIFO, two in the engine or answered in the B FIFO); a read burst leaves
the engine once its last beat is issued, so besides the two in the AR FIFO and the one in the
engine, every burst whose beats all wait in the four-beat R FIFO (up to seven single-beat
reads while ``r_ready`` is low).

Reads and writes have separate engines that progress independently. Each engine serves its
bursts one at a time in acceptance order, so responses of one ID (and of all IDs) come back in
request order. The engines share the TCM port and the register port: each of the two ports has a
round-robin arbiter (``idscp_arb_rr``) between the read and the write engine, so a read and a
write proceed in the same cycle when they go to different targets.

Bursts
------

A burst is checked when its engine takes it from the address FIFO:

The length limits are AXI4's: a WRAP burst has 2, 4, 8 or 16 beats, a FIXED burst at most 16
(named constants in ``idscp_axi_sub_burst``).

======================================================  ========================================
condition                                               answer
======================================================  ========================================
start address outside the configured ITCM, DTCM and     DECERR on every beat
peripheral region (``idscp_pkg::decode_region``)
``size`` above 2 (wider than the 32-bit bus)            SLVERR on every beat
``burst`` = 3 (reserved)                                SLVERR on every beat
WRAP with ``len`` not 1, 3, 7 or 15, or an address      SLVERR on every beat
not aligned to ``size``
FIXED with ``len`` above 15                             SLVERR on every beat
INCR crossing a 4 KB boundary or into another region    SLVERR on every beat
refused by the firewall (`Firewall`_)                   SLVERR on every beat
======================================================  ========================================

The conditions are checked in the order of the table: an unmapped burst gets DECERR even when it
is also malformed, and the firewall applies to well-formed bursts.

An error burst touches no target: a read returns ``len + 1`` beats with the error response and
``last`` on the final one; a write consumes its W beats (``len + 1`` of them when WLAST is where
it belongs, otherwise as in `WLAST`_) and answers one B with the error. The subordinate stays
usable afterwards.

WLAST
~~~~~

The W beats of a write burst are its ``len + 1`` next W beats, and the last of them must carry
WLAST (AXI4). The write engine checks WLAST on every W beat against the burst's own count. A
burst whose WLAST disagrees is answered with SLVERR (DECERR stays DECERR on an unmapped burst)
and raises one ``wr_err_o`` event, in the cycle after the engine handles the disagreeing beat.
The W stream realigns on WLAST: the next burst's first W beat is the one after the
first W beat with WLAST. Exactly:

* The beats before the disagreeing one are performed normally (TCM and register writes). The
  disagreeing W beat is not written. If it is the second word of a held ITCM pair (see
  `Beats`_), the held word is first written alone as a 32-bit partial write.
* Early WLAST (WLAST on a beat before the burst's last): the disagreeing beat is the one with
  WLAST. The burst's remaining beats take no W beat and write nothing; they are counted off one
  per cycle, then B (SLVERR) follows.
* Missing WLAST (the burst's last beat has no WLAST): the disagreeing beat is that last beat.
  The W beats after it are stray: each is consumed and discarded, without any write, up to and
  including the next W beat with WLAST; B (SLVERR) follows that beat, so B never precedes the W
  beat with WLAST. The next burst is loaded only after it.

A manager that sends WLAST correctly sees none of this. The B of a burst always carries its
own ID, and B order stays burst order.

Beat addresses: INCR adds the transfer size to the size-aligned address (the first beat may be
unaligned, its strobes select the bytes); WRAP wraps inside the ``(len + 1) * size`` aligned
container; FIXED repeats the address. ``lock`` (exclusive access) is not supported and answered
as a normal access (OKAY, which tells the manager that the exclusive failed). ``cache``,
``qos`` and the instruction bit of ``prot`` are not used; the privilege and security bits of
``prot`` feed the firewall.

Firewall
~~~~~~~~

The *protected windows* are the ITCM and the control core's private DTCM window (the lowest
quarter of the DTCM, ``idscp_pkg::in_ctrl_private_window``). A burst is refused when it starts in
a protected window and

* its AxPROT is non-secure (``prot[1]`` = 1), read or write, whether locked or not: only a
  secure agent (the boot loader, a secure debugger) may touch the control core's code and data;
* or ``sub_lock_i`` is set and it is a write (any ``prot``), or a read with ``prot[0]`` = 0
  (unprivileged). A privileged secure read still passes, so a secure monitor can read the
  firmware back after the lock.

A secure access of either privilege passes while unlocked, so a boot loader that drives
``prot`` = 0 loads the TCMs as before, and the control core sets ``SUB_LOCK`` when boot is done.
The public part of the DTCM is not protected. The peripheral region has a register firewall of
its own (the crossbar page, "Access rights"): a burst to it is refused when its AxPROT is
non-secure (compute traffic leaves the AXI4 manager non-secure, so a compute access that the SoC
routes back here reaches no register), and, while ``sub_lock_i`` is set, when any byte of its
container (start to last beat for INCR, the aligned wrap container for WRAP, the start word for
FIXED; compared on address bits 15:0) lies in a locked window: for any access the watchdog
(0x3000 to 0x3FFF) and the control core's interrupt context (0x9000 to 0x90FF); for writes also
the hart run controller (0x1000 to 0x1FFF), ``DEV_WIN_BASE`` and ``MEM_WIN_BASE`` (0x008 to
0x00F) and the control core's timer context (0xC100 to 0xC10F). The register blocks make their
own requester checks behind that. A burst reaches a TCM protected window exactly when its start address
does: INCR bursts run upwards and stay in one region, the private window is the bottom of the
DTCM and ends on a 1 KB boundary, and WRAP and FIXED bursts stay inside an aligned container of
at most 64 bytes; so the check is made on the start address at load, beside the region decode,
from ``prot``, the direction of the engine (a parameter of the tracker) and the lock register.
A refused burst is an error burst like a malformed one: SLVERR on every beat (B for a write, after
its W beats), no TCM access, and one ``rd_err_o`` or ``wr_err_o`` event with syndrome SLVERR.

Beats
-----

TCM beats (ITCM or DTCM address): the request carries the byte address, ``we``, ``be`` = the
write strobes on the half of the 64-bit lane selected by ``addr[2]`` (reads: the whole half),
``wdata`` = the W data on both halves. A read beat returns the half of ``rdata`` selected by
``addr[2]``. ``err`` or ``poison`` in the TCM response gives SLVERR on that beat.

ITCM write combining: in an INCR burst of 32-bit beats, a beat with full strobes at an address
with ``addr[2:0] = 0`` is held, and when the next beat of the burst also has full strobes the two
go to the ITCM as one 64-bit full-word write (no read-modify-write, and valid check bits even over
an uninitialised word). If the next beat has partial strobes, the held beat is issued alone first.

Register beats (peripheral region): ``addr`` word-aligned, ``be`` = the strobes (reads: all
four), the register's 32-bit ``rdata`` on R. ``err`` gives SLVERR. One register request is
outstanding at a time; an engine issues its next beat after the register response.

Write responses: B carries the worst response of the burst's beats (DECERR above SLVERR above
OKAY) once the last beat's response is back.

Reset of the targets
--------------------

While ``tgt_rst_i`` is high the TCMs and the register bus cannot answer, but the SoC keeps its
bursts: the subordinate stays out of reset and answers every burst it has accepted.

* No TCM or register request is offered (``tcm_req_valid_o`` and ``reg_req_valid_o`` are low
  from the first cycle of ``tgt_rst_i``), and no ITCM word is held for write combining (a held
  word is dropped and written by neither half of its pair).
* The request in flight, whose answer would come at an edge at which ``tgt_rst_i`` is high (a
  TCM beat accepted at the edge that raised it, or the outstanding register request), is
  answered SLVERR with read data zero; a response that the target gave before keeps its value.
* The burst in each engine, and every burst loaded while ``tgt_rst_i`` is high (those still in
  the address FIFOs), becomes an error burst: each beat not yet issued is answered SLVERR in the
  engine, reads return their remaining beats, writes take their W beats and answer one B with
  the worst response of the burst (SLVERR at least). No ``rd_err_o`` or ``wr_err_o`` event is
  raised for them.
* No burst is accepted (``aw_ready``, ``ar_ready`` low); ``w_ready`` follows the W FIFO, so the
  W beats of accepted bursts keep flowing. R and B already in their FIFOs stay valid until
  taken.

When ``tgt_rst_i`` falls, new bursts are accepted and served as usual (TCM beats then wait for
the TCM zero fill). The first edge of ``tgt_rst_i`` may be the edge at which the targets are
reset asynchronously: every target input is ignored at that edge and after it until
``tgt_rst_i`` falls, which it does only after the targets have left reset.

Timing
------

Each engine issues at most one beat per cycle. A TCM read burst streams one beat per cycle
while the TCM takes every beat (the subordinate is the last requester of the TCM's fixed group
and has no bound of its own against the control core and the compute core's reservations: TCM
subsystem page, "Arbitration"; the known-issues list): the beat is accepted in cycle *t*, its data pushed into the R FIFO in *t* + 1 and presented on R in
*t* + 2. The R FIFO space is reserved by a credit counter before a beat is issued, so TCM responses
(which cannot be back-pressured) always find room; the credit loop is three cycles long and the
FIFO four deep, so back-to-back beats do not wait for credits. An AR or AW burst reaches its
engine one cycle after acceptance and is loaded as the previous burst's last beat issues, so
bursts follow each other without a gap. A register beat takes the register block's latency plus
one cycle. Write combining sustains one beat per cycle (hold, then the 64-bit write); a
partial 32-bit ITCM write is a read-modify-write in the TCM subsystem (two in four cycles).

Longest paths (slow corner, 2.5 ns): the burst check at load (two region decodes and the
private-window compare, a 16-bit end-offset add); and the beat issue loop, from the engine
registers through the read/write arbiter, out on ``tcm_req_valid_o``, through the TCM
subsystem's port decode and bank arbiter, back on ``tcm_req_ready_i`` and into the FIFO pop,
the burst counters and the beat address register. The loop crosses two units in one cycle; it
is the path to watch in synthesis.

Assertions
----------

Assumptions on the inputs (checked in simulation): the AXI4 manager holds AW, W and AR valid
with a stable payload until ready; out of ``tgt_rst_i``, a TCM response comes exactly in the
cycle after a TCM acceptance and a register response only while a register request is
outstanding. Assertions on the reset of the targets: no TCM or register request while
``tgt_rst_i``, no ready while the port is in reset, no accepted address while ``tgt_rst_i``. Assertions: B and
R held with a stable payload until ready; a return never meets a full R or B FIFO; R credits
plus stored and in-flight beats equal the FIFO depth; B credits never exceed the free entries;
at most one register request outstanding; an engine's TCM beat is answered in the next cycle;
the write-combining steps are exclusive and only on the ITCM, a refused burst is an error
burst, a held word only while the W
stream is aligned; while aligned, every W beat a beat takes has WLAST exactly on the burst's
last beat (the normal case), a burst that ends on a W beat ends on one with WLAST, and no W beat
is taken while the rest of an early-WLAST burst is counted off; the tracker's event and the
WLAST event never coincide; arbiter grants one-hot; the burst tracker loads only when free;
known outputs (ready and valid signals, request fields while valid, B, R control while valid,
event valids, the W alignment state).

What was run
------------

* Verilator 5.052 ``--lint-only -Wall`` and slang 11, both configurations (through a wrapper
  that sets ``Cfg = get_cfg(Config)``): no warning in this unit's files.
* Yosys ``read_slang -D SYNTHESIS``, ``hierarchy -check``, ``proc``, ``check -assert``, both
  configurations: no problem found.
* ``verible-verilog-format`` leaves the files unchanged.
* The committed tests (``dv/tb/axi_sub``, written from this page, run by ``make test``) cover
  the behaviour of this page on a TCM subsystem and a register responder, every beat checked
  against a model: ``sub_bursts``, random INCR, WRAP and FIXED bursts with narrow beats,
  sparse strobes and eight IDs over the ITCM, DTCM and register windows, after loading the
  ITCM through write combining; ``sub_backpressure``, the same with valid gaps, back-pressure
  on every channel, a slow register block and TCM conflicts from the control core's port;
  ``sub_errors``, malformed and unmapped bursts of every kind, each answered with the
  specified error on every beat and one error event each; ``sub_regs``, register traffic with
  register errors; ``sub_reset``, resets under traffic; ``sub_firewall``, bursts into the ITCM,
  the private DTCM window and the public DTCM with all eight ``prot`` values, unlocked and
  locked (the testbench drives ``sub_lock_i``): each refused burst answered with SLVERR on every
  beat and one event, the refused writes leaving the words as they were (read back by a
  privileged secure read and compared with the words written before), the allowed bursts
  completing. No committed test reads a TCM word
  with a double-bit error through the subordinate or measures the cycles of a burst.
* After WLAST checking was added (and the WRAP and FIXED length limits named): Verilator
  ``-Wall``, slang and Yosys (``hierarchy -check``, ``proc``, ``check -assert``, no latch) on
  the unit with the TCM subsystem, server-main, bringup-min and a 1 MB ITCM/DTCM configuration:
  no warning in this unit's files, no problem found; Verible format check: unchanged; ``make
  lint-verilator lint-slang elab`` on the committed design with these files: passing. The
  committed tests (``dv/tb/axi_sub``, all eight) and the top-level tests (``dv/tb/top``, all
  eleven) on the committed design with this unit's and the TCM subsystem's files: passing. No
  committed test sends an early or a missing WLAST (the testbench's AXI4 driver always places
  WLAST on the last beat), so the WLAST checks are not covered by a committed test.
* After the firewall was added: Verilator ``-Wall``, slang and Yosys (``hierarchy -check``,
  ``proc``, ``check -assert``, no latch) on the unit through a wrapper, server-main and
  bringup-min: no warning in this unit's files, no problem found; Verible format check:
  unchanged. ``python3 dv/run_tests.py --tb axi_sub``: all ten pass (the eight earlier ones and
  ``sub_firewall`` in both configurations). Not run on the whole design: the top level does not
  connect ``sub_lock_i`` yet. No test sets the lock through system control's register.
* After the reset of the targets (``tgt_rst_i``) and the ready flop were added: ``make lint``
  and ``make elab`` pass; ``python3 dv/run_tests.py --tb axi_sub``: all fourteen pass (the unit
  testbench ties ``tgt_rst_i`` low: the reset of the targets is tested at the top level only);
  the top-level tests ``top_ndm_sub_hold``, ``top_ndm_sub_cut`` and ``top_rst_sub_edge`` (test
  plan) pass in both configurations and fail on the design before the change (an address taken
  during ``NDMRESET`` and never answered; a B withdrawn before BREADY; a read taken at the first
  edge after the release and never answered). Not synthesized with the change.
* Not run: formal proofs, coverage, layout. Synthesis timing of the unit alone: the
  ``idscp_axi_sub`` row of the synthesis page (``make synth UNIT=idscp_axi_sub``).

Not built
---------

* Merging of two 32-bit beats into a 64-bit ITCM write outside INCR bursts (WRAP, FIXED, or
  across bursts): those are read-modify-write partial writes.
