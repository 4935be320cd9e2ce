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
idscp_axi_mgr_resp.sv     outstanding-transaction table, response routing, local DECERR
                          responses, error events
idscp_axi_mgr.sv          top: arbitration, windows, W lock, credit counter, channel registers
========================  ==================================================================

Parameters
----------

==============  ======================  ========================================================
name            type                    use
==============  ======================  ========================================================
``Cfg``         ``idscp_cfg_t``         ``AxiMaxOutstanding`` (1 to 8); default ``ServerMain``
``NumClients``  ``int unsigned``        client ports, 1 to 8; default 4
==============  ======================  ========================================================

Ports
-----

``clk_i``, ``rst_ni``
  Core clock, asynchronous active-low reset.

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
  output combinationally.

``err_o[AxiMgrNumErr]`` (``idscp_err_event_t``)
  Index ``AxiMgrErrRead``: ``ErrSrcBusRead``; index ``AxiMgrErrWrite``: ``ErrSrcBusWrite``;
  both ``SevUncorrectable``, with the SoC address (the hart address for a local DECERR) and the
  resp (or, for a dropped response, the ID) in the syndrome. The requester is ``SrcHart`` with
  the ID index for the per-hart classes (``IdClassIcacheRefill``, ``IdClassCmpUncached``),
  ``SrcCtrl`` for the control core, ``SrcDebug`` for the debug module and ``SrcCache`` for the
  data cache refills and the store buffer (its ID index is not a hart). One-cycle pulses from
  registers.

Function
--------

Address channels. AR and AW each have a round-robin arbiter (``idscp_arb_rr``) over the
clients. A client is eligible when its address is mapped and a credit is free, or when its
address is unmapped and the local response engine of that channel is free. An AW is granted only
when the W channel is not locked; the grant locks W to that client until the beat with
``last``, and its first beat may pass in the grant cycle, so single-beat writes of one client
go out at one per cycle.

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
``last``, B). An address is granted only if the counter stays at or below
``AxiMaxOutstanding``; the AW arbiter sees the credits left after this cycle's AR grant.

Outstanding table. ``AxiMaxOutstanding`` entries, allocated at the grant, each holding the
direction, the ID, the 40-bit address and an order number among the entries of the same
direction and ID. A response matches the entry of its direction and ID with order number zero
(the oldest: AXI4 returns responses of one ID in order); its release decrements the order numbers
of the other entries of that ID. The table gives the address for the error record. A response
whose ID class is not a known class or that matches no entry is dropped (``ready`` high, not
forwarded, no credit returned) and reported.

Response routing. B and R go to the client named by the ID class (control core
``IdClassCtrlUncached`` to client 0, ``IdClassIcacheRefill`` to 1, ``IdClassDcacheRefill``,
``IdClassStoreBuf``, ``IdClassCmpUncached`` to 2, ``IdClassDebug`` to 3); ``ready`` comes from
that client.

Channel registers. AW, W and AR towards the bus and B and R from the bus each pass a two-entry
``idscp_fifo_sync`` (registered valid, data and ready), so the port keeps one beat per cycle on
every channel and no path runs from an AXI input to an AXI output. Latency through the manager:
one cycle on each direction.

Timing: the longest path is a client's address valid through the round-robin arbiter, the
window multiplexer and the credit check into the AW or AR register (about 1 ns); the response
side is the table compare (eight 7-bit compares) into the client multiplexer.

Assertions
----------

Handshake stability (valid held until ready, payload stable) on every channel of the bus port
(assertions on the outputs AW, W and AR; assumptions on the inputs B and R, which the bus drives,
checked at the response FIFOs' inputs) and of each client port (assumptions on the client's AR, AW
and W, assertions on its B and R); one-hot AR and AW grants, one-hot response routing and table
matches; credit counter at most ``AxiMaxOutstanding``, never incremented past it, never decremented
below zero, and equal to the number of valid table entries; local engines started only when free;
assert-known on the outputs: every valid and ready, the AW, W and AR payloads and each client's B
and R payloads (``client_rsp_o``) while their valid is high, and the error events (``valid`` always,
the whole event while ``valid`` is high). The per-client checks read packed per-client vectors built
at module level: a copy of a client's struct declared inside the generate loop made Verilator 5.052
evaluate the checks of two clients on wrong samples.

Verification status
-------------------

What ran, in the repository: the load-store unit's testbench (``python3 dv/run_tests.py --tb
lsu``) drives the manager as client 2 against an AXI4 memory agent with random latency,
back-pressure and SLVERR/DECERR injection; the top-level tests (``--tb top``) run all three
built clients through it with non-identity windows. ``make lint`` and ``make elab`` cover it in
both configurations.

Not run: a testbench of the manager alone with four clients; the credit limit at eight
outstanding with several clients at once; reordering of responses of different IDs by the bus;
formal proofs; coverage closure.

Not yet built
-------------

* AXI4 exclusive accesses (``lock``) are passed through unchanged; no exclusive monitor.
