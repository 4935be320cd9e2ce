AXI4 manager
============

The AXI4 manager (``rtl/bus``, top module ``idscp_axi_mgr``) connects the complex's AXI4
clients (control core, instruction cache, load-store unit, debug module) to the 64-bit AXI4
manager port of the top level. It arbitrates the address channels, keeps the write data in
address order, maps the 32-bit hart addresses to the 40-bit SoC address through the two
windows, limits the outstanding transactions, routes the responses back by ID class and reports
SLVERR and DECERR as error events. It refines "AXI4 clients of the manager" and "40-bit SoC
addresses" of :doc:`../architecture`.

Files
-----

========================  ==================================================================
file                      contents
========================  ==================================================================
idscp_axi_mgr_pkg.sv      unit-local types (outstanding-table entry, error-port indices)
idscp_axi_mgr_resp.sv     outstanding-transaction table, response routing, per-client response
                          buffers, local DECERR responses, error events
idscp_axi_mgr_wbuf.sv     write buffer of one client: its AW and W FIFOs and the offer of a
                          buffered AW once its W data is buffered
idscp_axi_mgr.sv          top: client write buffers, arbitration, windows, W order FIFO, credit
                          counter, channel registers
========================  ==================================================================

Parameters
----------

===============  ======================  =======================================================
name             type                    use
===============  ======================  =======================================================
``Cfg``          ``idscp_cfg_t``         ``AxiMaxOutstanding`` (1 to 8); default ``ServerMain``
``NumClients``   ``int unsigned``        client ports, 1 to 8; default 4
``RspBuffered``  ``logic [NumClients]``  clients whose ``b_ready``/``r_ready`` may be low: their
                                         responses are buffered (default ``4'b1001``: control
                                         core and debug module); every other client must keep
                                         ``b_ready`` and ``r_ready`` high (assumed)
===============  ======================  =======================================================

Ports
-----

``clk_i``, ``rst_ni``
  Core clock, asynchronous active-low reset of the manager; at the top level ``rst_core_ni``
  through the debug module's reset synchronizer, which ``NDMRESET`` does not assert.

``cli_rst_i``
  The clients are in reset (at the top level: from the edge that sets ``NDMRESET`` until the
  complex's reset release has passed its synchronizer); a level from flops. See `Reset of the
  clients`_.

``win_cfg_i`` (``idscp_win_cfg_t``)
  Window bases from system control; sampled when an address is granted.

Client ports ``client_req_i[NumClients]`` (``axi_mgr_req_t``), ``client_rsp_o[NumClients]``
  Client ports (``client_rsp_o`` is ``axi_mgr_rsp_t``). At the top level: 0 control core (uncached),
  1 instruction cache, 2 load-store unit, 3 debug module (tied idle until it exists). A client
  drives the 32-bit hart address zero-extended and the ID class of its port. Each client must have
  at most one transaction in flight per ID for which it may receive a local DECERR (see below); the
  clients of this complex do (the store buffer's single write ID only addresses the memory window).

``mgr_req_o`` (``axi_mgr_req_t``), ``mgr_rsp_i`` (``axi_mgr_rsp_t``)
  The top-level AXI4 manager port. Every output comes from a register; no input reaches an
  output combinationally. ``mgr_rsp_i.r.user`` carries the SoC's RUSER bits
  (``MgrRUserW`` = 1): bit ``RUserPoison`` (bit 0) set on an R beat marks its data poisoned. The
  top level drives it from the port ``m_axi_ruser_i`` (tied to 0 where the SoC has no poison);
  the manager forwards it to the client with the beat.

``err_o[AxiMgrNumErr]`` (``idscp_err_event_t``)
  Index ``AxiMgrErrRead``: ``ErrSrcBusRead``; index ``AxiMgrErrWrite``: ``ErrSrcBusWrite``;
  both ``SevUncorrectable``, except a read of a data-cache prefetch (``IdClassDcacheRefill``
  with ID index bit ``RefillIdPrefetch``, 2), whose error is ``SevCorrectable``: no access
  asked for that data, the load-store unit drops the line, and the access that needs it reads
  it again and gets its own record (load-store unit page, "Miss handling"). With the SoC address (the hart address for a local DECERR) and in
  the syndrome the first error resp in bits 1:0 and, for reads, RUSER poison in bit 2 (or, for
  a dropped response, the ID). A read is reported once, at its last beat, when any beat had an
  error resp or the poison bit; a response that matches no entry once per beat (`Function`_,
  "Outstanding table"); a response of an orphaned entry not at all. The requester is ``SrcHart`` with the ID index for the
  per-hart classes (``IdClassIcacheRefill``, ``IdClassCmpUncached``, ``IdClassStoreBuf``),
  ``SrcCtrl`` for the control core, ``SrcDebug`` for the debug module and ``SrcCache`` for the
  data cache refills (their ID index is an MSHR). One-cycle pulses from registers.

Function
--------

Write buffers. Each client's AW enters a one-entry and its W a two-entry fall-through FIFO of
its own (``idscp_axi_mgr_wbuf``). The client's ``aw_ready`` and ``w_ready`` are "FIFO not full",
from registers: a client's write handshakes depend on nothing any other client does in the same
cycle, and a client may offer AW and W in either order and at any distance. The AW at the head
of a buffer (or arriving into an empty one) is offered to the AW arbiter only with the W data of
its burst at hand: its last beat is buffered or arrives in this cycle, or the W FIFO is full of
the burst's first beats (a burst of more than two beats then streams its remaining beats behind
the issued AW; no client of this complex writes bursts). The offer depends on the client's own
requests and registered counts only. So a client that sends AW early and W late holds up no
other client's writes: its AW waits in its own buffer, and every AW that reaches the W order has
its data at hand. A write offered with its W and granted at once passes in the cycle it
arrives; one that is not granted waits in the buffer, whose ``aw_ready`` is then low until it
is issued.

The AW register towards the bus is loaded when it is empty or when the bus takes its AW in the
same cycle (the bus ``aw_ready`` enters the AW eligibility, never an output), so a client's
write buffer and this register together hold as many AWs as one two-entry FIFO: the depth of the
write path seen by a client that the bus back-pressures is that of a two-entry FIFO.

Address channels. AR (from the client port) and AW (from the write buffers' offers) each have a
round-robin arbiter (``idscp_arb_rr``) over the clients. A client is eligible when its address
is mapped and a credit is free, or when its
address is unmapped and the local response engine of that channel is free (for writes: no
unmapped write between its AW grant and its local B); a client in ``RspBuffered`` also needs
room in its response buffer for every beat of the answer (reads: ``len + 1`` beats; at most two
beats of each channel in flight per buffered client, so such a client issues single beats).

W order. Every AW grant pops the client's buffered AW and pushes the client (with the
local-answer flag, ID and address) into a two-entry W order FIFO (fall-through: the beats of a
write granted in this cycle may pass in the same cycle); W beats are taken from the write
buffer of the client at the head until the beat with ``last``, which pops it. AW is eligible
while the W order FIFO has room. W leaves in AW order, as AXI4 requires, and the head's beats
are buffered already, so the W channel waits for no client. Single-beat writes of one client go
out at one per cycle.

Windows, applied to the granted address:

==================================  ==========================================================
hart address                        SoC address
==================================  ==========================================================
0x4000_0000 - 0x7FFF_FFFF           ``{dev_base, addr[29:0]}``
0x8000_0000 - 0xFFFF_FFFF           ``{mem_base, addr[30:0]}``
anything else (or bits 39:32 set)   not sent; answered locally with DECERR
==================================  ==========================================================

A local DECERR write takes the client's W beats up to ``last`` and discards them, then answers
one B; a local DECERR read answers ``len + 1`` R beats with ``last`` on the final one. Local
responses use the client's response channel only in cycles where no bus response is presented
on it. A local DECERR can overtake an earlier transaction of the same ID, hence the client rule
above.

Outstanding limit. A credit counter counts the transactions sent out (AR and AW grants of mapped
addresses, two in one cycle when both channels grant) minus the completed ones (R with
``last``, B). The eligibility of both channels comes from the registered count: with two or
more credits free both channels may take one; with exactly one free, the channel whose turn it
is (a bit toggled every cycle) may take it. So neither channel's grant depends on the other
channel's requests in the same cycle, and neither can starve the other of the last credit.

Outstanding table. ``AxiMaxOutstanding`` entries, allocated at the grant, each holding the
direction, the ID, the 40-bit address and an order number among the entries of the same
direction and ID. A response matches the entry of its direction and ID with order number zero
(the oldest: AXI4 returns responses of one ID in order); its release decrements the order numbers
of the other entries of that ID. The table gives the address for the error record. A response
whose ID class is not a known class or that matches no entry is dropped (``ready`` high, not
forwarded, no credit returned) and reported: one ``ErrSrcBusRead`` event per R beat (syndrome
the ID), one ``ErrSrcBusWrite`` event per B. Each entry also has an orphan bit (`Reset of the
clients`_): a response that matches an orphaned entry releases it and its credit like any other
but is not forwarded and raises no event.

Response routing. B and R go to the client named by the ID class (control core
``IdClassCtrlUncached`` to client 0, ``IdClassIcacheRefill`` to 1, ``IdClassDcacheRefill``,
``IdClassStoreBuf``, ``IdClassCmpUncached`` to 2, ``IdClassDebug`` to 3). The response side
never waits for a client: each client's response goes either straight to the client (which
keeps ``ready`` high) or into that client's two-entry B and R buffers (``idscp_fifo_sync``),
whose room was reserved at the address grant, so the bus B and R FIFOs pop in every cycle
and a client that is not ready holds up nobody else. Each client port carries its own
payload, so responses to different clients leave in the same cycle.

Local DECERR responses take the client's response channel in any cycle in which no bus
response goes to the same client; when a local beat and a bus beat want the same client in
one cycle, they take turns (the one that lost wins the next cycle), so a stream of bus reads
cannot starve a local DECERR and a local burst cannot block bus responses (which wait in the
bus FIFO for that cycle).

Channel registers. W and AR towards the bus and B and R from the bus each pass a two-entry
``idscp_fifo_sync`` (registered valid, data and ready); AW leaves from the register above. The
port keeps one beat per cycle on every channel and no path runs from an AXI input to an AXI
output. Latency through the manager: one cycle on each direction (a write granted in the cycle
its AW and W arrive), one more for the responses of a buffered client.

Timing: the longest paths are a client's AR valid through the round-robin arbiter, the window
multiplexer and the credit check into the AR register (about 1 ns), and on the write side a
client's AW and W valid through its buffer's offer, the AW arbitration (with the bus
``aw_ready``, an input at 30 % of the cycle, in the eligibility), the fall-through W order and
the W multiplexer into the bus W FIFO (about 1.8 ns, estimated, not synthesized); the response
side is the table compare (eight 7-bit compares) into the client multiplexer.

Assertions
----------

Handshake stability (valid held until ready, payload stable) on every channel of the bus port
(assertions on the outputs AW, W and AR; assumptions on the inputs B and R, which the bus drives,
checked at the response FIFOs' inputs) and of each client port (assumptions on the client's AR, AW
and W, assertions on its B and R); one-hot AR and AW grants, one-hot response routing and table
matches; credit counter at most ``AxiMaxOutstanding``, never incremented past it, never decremented
below zero, and equal to the number of valid table entries; local engines started only when free;
a buffered AW is issued only when offered, the W FIFO of a client is popped only when it holds
a beat, no complete burst is counted while an issued burst is open (``idscp_axi_mgr_wbuf``);
a local beat that lost its turn leaves in the next cycle (``LocalRNotStarved``,
``LocalBNotStarved``); no beat is pushed into a full client buffer (``SinkBRoom``,
``SinkRRoom``) and a buffered client's reserved beats stay within its buffer; clients without a
buffer keep ``b_ready`` and ``r_ready`` high (assumed, ``DirectBReady``, ``DirectRReady``); at
most one unmapped write between AW grant and local B; W accepted only for the W order head;
assert-known on the outputs: every valid and ready, the AW, W and AR payloads and each client's B
and R payloads (``client_rsp_o``) while their valid is high, and the error events (``valid`` always,
the whole event while ``valid`` is high). The per-client checks read packed per-client vectors built
at module level: a copy of a client's struct declared inside the generate loop made Verilator 5.052
evaluate the checks of two clients on wrong samples.

Reset of the clients
--------------------

While ``cli_rst_i`` is high the clients are in reset (the debug module's system bus access has
abandoned its access), while the SoC keeps every transaction the manager has sent. The manager
stays out of reset and:

* grants no AR or AW (the clients' requests are ignored, and the client-side handshake
  assumptions are not checked); ARs and AWs already granted leave from the channel registers
  as usual;
* empties the client side: the write buffers (AWs not granted and their W beats), the buffered
  clients' response FIFOs and their room counts, and the local DECERR engines (no local answer
  is given);
* completes on W every AW it has granted: while ``cli_rst_i`` is high, and afterwards until the
  W order FIFO is empty, the beats of the W order head come from a filler (``wdata`` 0,
  ``wstrb`` 0, ``wlast`` on the beat counted from the AW's length), and no AW is granted until
  then; an unmapped write's entry is popped after its beats are counted, without a B;
* sets the orphan bit of every valid table entry (an entry is allocated without it); the
  orphaned transactions' responses are dropped as they come, each releasing its entry and
  credit when complete, and no event is raised (the clients that would log or use them are
  reset);
* raises no error event.

A transaction granted after ``cli_rst_i`` falls has no orphan bit and takes the order number
after the orphaned entries of its ID, so the SoC's late responses of that ID are matched to the
orphaned entries first. An orphaned entry that the SoC never answers stays valid until
``rst_ni``: it holds one credit, and later transactions of its ID wait behind it.

AxPROT
------

The manager drives AxPROT by client. The control core's accesses are secure data accesses
(bits 2:1 = 00) whose bit 0 is the control core's own: 1 when the access is made with machine
privilege, 0 with user privilege, the privilege being that of the load or store (MPP while
``mstatus.MPRV`` is set in machine mode; the control-core page, ``mstatus.MPRV``); so 001 in
machine mode and 000 in user mode or under MPRV with MPP = U. The other clients get a constant,
whatever they drive: the debug module 001 (privileged, secure, data); instruction refills 110
(unprivileged, non-secure, instruction); the load-store unit 010 (unprivileged, non-secure,
data). The compute core is not trusted on the control plane: a compute access that the SoC
routes back to the AXI4 subordinate is non-secure there and meets both of its firewalls (the
AXI4 subordinate page, "Firewall").

Verification status
-------------------

What ran, in the repository: the load-store unit's testbench (``python3 dv/run_tests.py --tb
lsu``) drives the manager as client 2 against an AXI4 memory agent with random latency,
back-pressure and SLVERR/DECERR injection, and client 0 from its directed test ``lsu_mgr``:
client 0 holds ``r_ready`` low with two reads outstanding for 600 cycles while client 2's
responses keep flowing (the same test fails on a manager with one shared response FIFO: no R
beat reached client 2), then receives both words; unmapped reads of client 0 under streaming
refills of client 2 are answered within 16 cycles and reported; writes of client 0 with W
offered five cycles after AW complete while client 2 stores. ``lsu_mgr_wlate``: client 0 sends
AW and withholds W for 400 cycles, three times, while client 2 stores; at least 20 B responses
reach client 2 in each window (the manager of before the write buffers let 5 through in
server-main, 2 in bringup-min: every write waited for client 0's W). ``lsu_mgr_wgrant``: during
60 writes of client 0 the AW and W ready of clients 0 and 2, sampled within the cycle, do not
change when clients 1 and 3 raise and withdraw random requests (before the write buffers client
0's AW ready fell). ``lsu_burst`` sets the RUSER poison
bit on refill and device-read beats and checks the manager's event (syndrome bit 2). Lint
(Verilator ``-Wall``, slang), Yosys elaboration (``hierarchy -check; proc; check -assert``, no
latch) of the manager alone and the Verible format check ran in both configurations.

``python3 dv/run_tests.py --tb lsu``: every test passes in both configurations except the
8-byte ones (known-issues list), which do not involve the manager's change.

``top_axprot`` (both configurations) checks AxPROT of every AR and AW at the top-level port
while the control core accesses a device-window and a memory-window word in machine mode,
under ``mstatus.MPRV`` with MPP = U and in user mode (the test plan).

Not run: a testbench of the manager alone with four clients; write bursts of more than one beat
(no client issues them); the credit limit at eight
outstanding with several clients at once; reordering of responses of different IDs by the bus;
formal proofs; coverage closure; synthesis of the manager with its write buffers. Top-level
tests run with it: ``top_crc4``, ``top_demo``, ``top_dbg`` (system bus access through client 3)
and ``top_err_poison`` in both configurations and the benchmarks (``--tb top --test bench``)
pass; ``top_err_cache`` fails in bringup-min, its data-cache injection landing on a prefetch
refill that the changed timing put first (known-issues list).

Reset of the clients: ``top_ndm_mgr_orphan`` (a system bus write whose W beat the SoC holds
over ``NDMRESET``, then a late response of a system bus read) and ``top_ndm_mgr_orphan_cmp``
(a late response of compute hart 0's uncached load) pass in both configurations and fail on
the manager before the change (the W beat withdrawn; the late response given to the new
transaction of the same ID); ``lsu_mgr``, ``lsu_mgr_wlate``, ``lsu_mgr_wgrant`` and
``lsu_burst`` (``cli_rst_i`` tied low) and the top-level ``top_dbg``, ``top_err_poison``,
``top_crc4`` pass in both configurations. Not run: the W filler (no test has a granted
write's W beat still in a client's write buffer at ``NDMRESET``; the held write above waits in
the bus W FIFO), the manager alone; not synthesized with the change.

Not yet built
-------------

* AXI4 exclusive accesses (``lock``) are passed through unchanged; no exclusive monitor.
