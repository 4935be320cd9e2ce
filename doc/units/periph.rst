Peripheral crossbar and system control
======================================

``rtl/periph`` holds the register-bus crossbar that connects the four register-bus requesters
to the peripheral blocks (``idscp_periph_xbar``) and the system-control register block
(``idscp_sysctrl``). The register layout is in :doc:`../registers`; the bus rules are those of
:doc:`../architecture`, "Register bus".

idscp_periph_xbar
-----------------

Parameters
~~~~~~~~~~

=================  =======================  ======================  ===============================
parameter          type                     default                 meaning
=================  =======================  ======================  ===============================
``Cfg``            ``idscp_cfg_t``          ``ServerMain``          configuration (checked legal)
``TargetPresent``  ``logic [5:0]``          ``6'b00_0011``          targets that are built, by
                                                                    target index
=================  =======================  ======================  ===============================

Ports
~~~~~

Port indices are named in ``idscp_reg_pkg``: requesters ``PeriphReqCtrl`` (0, control-core
private port), ``PeriphReqLsu`` (1, compute load-store unit), ``PeriphReqAxiSub`` (2, AXI4
subordinate), ``PeriphReqDebug`` (3, debug module); targets ``PeriphTgtSysctrl`` (0),
``PeriphTgtHrc`` (1), ``PeriphTgtCtq`` (2), ``PeriphTgtWdt`` (3), ``PeriphTgtEmu`` (4),
``PeriphTgtIntc`` (5).

Clock and reset: ``clk_i`` (core clock), ``rst_ni`` (asynchronous active-low reset).

Requester side, one element per requester *r*:

=======================  =========  =========================================================
signal                   direction  meaning
=======================  =========  =========================================================
``req_valid_i[r]``       in         request; held with its payload until ``req_ready_o[r]``
``req_ready_o[r]``       out        request accepted in this cycle; low while a request of
                                    this requester is outstanding
``req_i[r]``             in         ``idscp_reg_req_t``: address in the peripheral region,
                                    write, byte enables, write data, src
``req_tag_i[r]``         in         request tag (``RegTagW`` bits), held with the request
``rsp_valid_o[r]``       out        response, one or more cycles after acceptance
``rsp_o[r]``             out        ``idscp_reg_rsp_t``: read data, err
``rsp_tag_o[r]``         out        the tag of the request the response answers (kept per
                                    requester from its acceptance; valid with
                                    ``rsp_valid_o[r]``)
``err_event_o[r]``       out        ``ErrSrcPeriph`` event, one cycle after an err response
                                    to requester *r*, with the request address and requester
=======================  =========  =========================================================

Target side, one element per target *t*:

=======================  =========  =========================================================
signal                   direction  meaning
=======================  =========  =========================================================
``tgt_req_valid_o[t]``   out        request to the target, from a register
``tgt_req_ready_i[t]``   in         target accepts
``tgt_req_o[t]``         out        request with the forwarded src
``tgt_rsp_valid_i[t]``   in         target response, in order of acceptance
``tgt_rsp_i[t]``         in         target response payload
=======================  =========  =========================================================

Function
~~~~~~~~

* **Decode.** A request whose address is in the peripheral region (0x0200_0000 to
  0x0200_FFFF) is decoded on ``addr[15:0]`` against the block windows of ``idscp_reg_pkg``
  (``<Block>Base``, ``<Block>Size``: 4 KB each, the interrupt controller 32 KB). The decode is
  one-hot by construction. Offsets 0x5000 to 0x7FFF belong to no block.
* **Answered by the crossbar.** A request outside the peripheral region, in no block, or in a
  block whose ``TargetPresent`` bit is 0 is accepted at once and answered with ``err`` and zero
  read data in the next cycle. No stub module is instantiated for an absent target; its target
  port is tied off (valid and payload zero, inputs unused).
* **Arbitration.** Each present target has a round-robin arbiter (``idscp_arb_rr``) over the
  requesters that decode to it and have nothing outstanding. The arbiter's priority moves past
  the granted requester on every grant. Different targets accept in the same cycle.
* **Request slot.** The granted request is registered in a one-entry slot per target; the
  target sees ``tgt_req_valid_o`` from that flop. The slot reloads in the cycle it empties
  (when the target takes the held request), so a target that is always ready accepts one
  request per cycle.
* **src forwarding.** The crossbar forces ``src.kind`` by port (0 ``SrcCtrl``, 1 ``SrcHart``,
  2 ``SrcAxiSub``, 3 ``SrcDebug``), and forwards ``src.hart`` for the load-store unit (zero for
  the other ports), so that a requester cannot claim another identity. The targets enforce who
  may access (system control and hart run controller: control core, AXI4 subordinate, debug
  module; the watchdog kick: the control core only).
* **One outstanding per requester.** ``req_ready_o[r]`` is low from acceptance to the
  response; a requester may present its next request from the cycle after its response.
* **Responses.** Targets answer in order of acceptance. Each target has an order FIFO
  (``idscp_fifo_sync``, depth 4, two-bit entries) of the requester indices it accepted; a target
  response goes to the requester at the head. Since each requester has at most one request
  outstanding, at most one source answers a requester in a cycle, and the responses are merged
  with an AND-OR.
* **Error events.** The address and forwarded src of each outstanding request are kept per
  requester; an err response (from a target or from the crossbar) raises
  ``err_event_o[r]`` (``ErrSrcPeriph``, ``SevUncorrectable``, syndrome zero) in the next cycle.
  Each requester has its own event port, so no event is lost when several err responses
  coincide.

Timing
~~~~~~

==========  ================================================================================
cycle       what happens (a target that answers in the cycle after acceptance)
==========  ================================================================================
0           ``req_valid_i`` and ``req_ready_o``: decode, arbitration, slot loaded at the edge
1           ``tgt_req_valid_o`` from the slot; the target accepts
2           the target's registered response is routed to ``rsp_valid_o`` / ``rsp_o``
3           ``err_event_o`` for an err response; the requester may issue again
==========  ================================================================================

A request answered by the crossbar itself takes one cycle (response in cycle 1). Longest paths
for the 2.5 ns clock: request side, a 16-bit region compare and a 16-bit window compare, the
four-input round-robin arbiter and the 4:1 payload multiplexer into the slot (about ten gate
levels); ``tgt_req_ready_i`` joins that path only at the slot enable, and every target built
now drives it from a constant or a flop. Response side, from the target's response flops
through a 2-bit compare with the order FIFO head and a six-input AND-OR to the requester, about
five gate levels, so the requester can register the data with its own logic in front.

Assertions
~~~~~~~~~~

Request held while waiting (an assumption on each requester); a response only to a requester
with an outstanding request; no acceptance while outstanding; at most one target grants a
requester and at most one source answers it; every target response has an owner in the order
FIFO, which never overflows; the slot holds its request stable while the target is not ready;
known-value checks on all handshakes and on payloads while valid.

idscp_sysctrl
-------------

A target of the crossbar holding the system-control registers (offset 0x0000). Parameter:
``Cfg``. The accept and response logic is the shared register-target front end
(``idscp_reg_target``); the block decodes the access of the cycle and performs its writes.

========================  =========  ==========================================================
signal                    direction  meaning
========================  =========  ==========================================================
``req_valid_i``           in         request from the crossbar's slot
``req_ready_o``           out        constant 1
``req_i``                 in         ``idscp_reg_req_t``
``rsp_valid_o``           out        one cycle after every accepted request
``rsp_o``                 out        read data (zero for writes and errors) and err
``win_cfg_o``             out        ``idscp_win_cfg_t`` to the AXI4 manager: ``dev_base`` =
                                     ``DEV_WIN_BASE[9:0]``, ``mem_base`` = ``MEM_WIN_BASE[8:0]``
``tcm_cfg_o``             out        ``idscp_tcm_cfg_t`` to the TCM subsystem:
                                     ``starve_limit``, ``scrub_en``, ``scrub_interval``
``ic_inv_req_o``          out        one-cycle pulse: invalidate the instruction cache
``ic_inv_busy_i``         in         instruction cache invalidation in progress
``dc_inv_req_o``          out        one-cycle pulse: invalidate the data cache
``dc_inv_busy_i``         in         data cache invalidation in progress
``sub_lock_o``            out        ``SUB_LOCK.LOCK``, from a flop, to the AXI4 subordinate's
                                     ``sub_lock_i`` (its firewall)
========================  =========  ==========================================================

* Registers: ``ID`` (0x1D5C_0100), ``CONFIG`` (compute harts, cache ways, ITCM and DTCM size
  log2, configuration id: 0 server-main, 1 bringup-min), ``DEV_WIN_BASE``, ``MEM_WIN_BASE``
  (reset 0x001, the identity mapping), ``TCM_STARVE_LIMIT`` (reset ``Cfg.StarveLimitReset``),
  ``SCRUB_CTRL`` (enable reset 0, interval reset 0x0100), ``ICACHE_CTRL``, ``DCACHE_CTRL``,
  ``SUB_LOCK`` (0x020, ``LOCK`` reset 0).
* Access rules: a requester kind other than ``SrcCtrl``, ``SrcAxiSub`` or ``SrcDebug``
  (``SysctrlSrcMask``), an offset that is not a register, or a write to ``ID`` or ``CONFIG``
  is answered with err and changes nothing; so is a write to ``SUB_LOCK`` by a requester other
  than ``SrcCtrl`` (its write list in the register map: the control core only). Byte enables
  select the bytes written.
* ``SUB_LOCK.LOCK``: a write with bit 0 set (byte 0 enabled) sets it; writing 0 leaves it; only
  a reset clears it. While it is set the AXI4 subordinate refuses writes, and unprivileged reads,
  to the ITCM and the control core's private DTCM window (:doc:`bus_sub`, "Firewall").
* Writes take effect at the edge ending the accepting cycle, so the configuration outputs
  change in the cycle after acceptance (two cycles after the crossbar accepted the request).
* ``INV``: a write with bit 0 set while the cache is not busy raises the cache's invalidate
  output for one cycle. ``BUSY`` reads ``busy_i`` ORed with that pulse, so software that polls
  ``BUSY`` right after its write never misses the invalidation. A write while busy is ignored.
* Timing: a 12-bit offset compare and a 9:1 read multiplexer in front of the front end's
  response register; the configuration outputs and ``sub_lock_o`` come straight from flops.
* Assertions: response exactly one cycle after each request, invalidate outputs are single
  pulses, the lock never falls out of reset, known-value checks on all outputs; the front end
  checks the request while valid and the response.

Verification status
-------------------

Run so far: ``verilator --lint-only -Wall`` and ``slang`` clean on both modules; Yosys
(``read_slang -D SYNTHESIS``, ``hierarchy -check``, ``proc``, ``check -assert``) clean on the
modules standalone and, through a small wrapper that connects the crossbar to system control and
the hart run controller, in both configurations. The committed top-level tests (``dv/tb/top``,
both configurations, run by ``make test``) reach both blocks through the crossbar from the
control core: ``top_boot`` reads ``ID`` and ``CONFIG`` and checks them, and checks the window
registers' reset values and a write read back; ``top_demo``, ``top_crc4`` and ``top_stream``
set the windows and release harts through the hart run controller. No committed test covers the
error answers (a compute hart's access, a write to ``ID``, absent targets, the hole at 0x5000,
addresses outside the region) or their events, the scrubber and invalidation registers,
simultaneous requests from several requesters, or reset under traffic. After system control was
moved onto ``idscp_reg_target`` and ``SUB_LOCK`` was added: Verilator ``-Wall`` and slang on
the block alone (no warning in its file), Yosys ``hierarchy -check``, ``proc``, ``check
-assert``, no latch: no problem found; Verible format check: unchanged. The top level connects ``sub_lock_o`` to the AXI4 subordinate; the top-level error tests
write ``SUB_LOCK`` (see the test plan).

Targets at the top level
------------------------

``idscp_top`` sets every ``TargetPresent`` bit: system control, the hart run controller, the
context transfer queue, the watchdog, the error management unit and the interrupt controller
are all built and connected. The watchdog target's register accesses cross to ``clk_aon``
inside that unit (``idscp_cdc_handshake``), so its ready and response come several cycles
later; the crossbar needs no change for that. The crossbar's error events go to the error
management unit (inputs 22 to 25 of its input map).
