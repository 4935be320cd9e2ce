Peripheral crossbar and system control
======================================

``rtl/periph`` holds the register-bus crossbar that connects the four register-bus requesters
to the peripheral blocks (``idscp_periph_xbar``) and the system-control register block
(``idscp_sysctrl``). The register layout is in :doc:`../registers`; the bus rules are those of
:doc:`../architecture`, "Register bus".

idscp_periph_xbar
-----------------

Files: ``idscp_periph_xbar.sv`` (decode, arbitration, request slots, response time-out,
response routing), ``idscp_periph_xbar_order.sv`` (one per target: the triplicated order FIFO),
``idscp_periph_xbar_port.sv`` (one per requester: the outstanding-request state, the response
path, the tagged requester's response buffer and the error event) and
``idscp_periph_tag_echo.sv`` (used at the top level: the target-side tag of a target that keeps
none, `Response time-out`_).

Parameters
~~~~~~~~~~

=================  =======================  ======================  ===============================
parameter          type                     default                 meaning
=================  =======================  ======================  ===============================
``Cfg``            ``idscp_cfg_t``          ``ServerMain``          configuration (checked legal)
``TargetPresent``  ``logic [5:0]``          ``6'b00_0011``          targets that are built, by
                                                                    target index
``TaggedReq``      ``logic [3:0]``          ``4'b0001``             requesters that tag their
                                                                    requests and may have several
                                                                    outstanding, by requester
                                                                    index (default: the control
                                                                    core)
``RspTimeout``     ``int unsigned``         256                     cycles a target may owe its
                                                                    oldest request an answer
                                                                    before the crossbar abandons
                                                                    it; 4 to 65535 (checked)
=================  =======================  ======================  ===============================

Ports
~~~~~

Port indices are named in ``idscp_reg_pkg``: requesters ``PeriphReqCtrl`` (0, control-core
private port), ``PeriphReqLsu`` (1, compute load-store unit), ``PeriphReqAxiSub`` (2, AXI4
subordinate), ``PeriphReqDebug`` (3, debug module); targets ``PeriphTgtSysctrl`` (0),
``PeriphTgtHrc`` (1), ``PeriphTgtCtq`` (2), ``PeriphTgtWdt`` (3), ``PeriphTgtEmu`` (4),
``PeriphTgtIntc`` (5). Inside, a request has a destination: one of the targets, or the
crossbar's own err answer, destination 6 (``DstLocal``), after the targets.

Clock and reset: ``clk_i`` (core clock), ``rst_ni`` (asynchronous active-low reset).

Requester side, one element per requester *r*:

=======================  =========  =========================================================
signal                   direction  meaning
=======================  =========  =========================================================
``req_valid_i[r]``       in         request; held with its payload until ``req_ready_o[r]``,
                                    or withdrawn (the register bus allows a requester to
                                    drop a request that was not accepted)
``req_ready_o[r]``       out        request accepted in this cycle; low while the request
                                    must wait (`Outstanding requests`_)
``req_i[r]``             in         ``idscp_reg_req_t``: address in the peripheral region,
                                    write, byte enables, write data, src
``req_tag_i[r]``         in         request tag (``RegTagW`` bits), held with the request;
                                    a requester that is not in ``TaggedReq`` ties it to 0
``rsp_valid_o[r]``       out        response, one or more cycles after acceptance (a tagged
                                    requester: two or more, from its response buffer)
``rsp_o[r]``             out        ``idscp_reg_rsp_t``: read data, err
``rsp_tag_o[r]``         out        the tag of the request the response answers (valid with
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
``tgt_rsp_valid_i[t]``   in         target response, in order of acceptance, never
                                    back-pressured
``tgt_rsp_i[t]``         in         target response payload
``tgt_req_tag_o[t]``     out        target-side tag (``RegTgtTagW`` = 4 bits) of the request,
                                    with ``tgt_req_valid_o[t]``
``tgt_rsp_tag_i[t]``     in         the tag of the request the response answers, with
                                    ``tgt_rsp_valid_i[t]``
=======================  =========  =========================================================

Status, one element per target *t* where indexed:

=======================  =========  =========================================================
signal                   direction  meaning
=======================  =========  =========================================================
``timeout_o[t]``         out        the target's oldest request is abandoned in this cycle
                                    (`Response time-out`_); combinational pulse
``late_drop_o[t]``       out        an answer of the target is dropped in this cycle (a late
                                    answer); combinational pulse
``tmr_mismatch_o``       out        level: a copy of a triplicated register disagrees in this
                                    cycle (`Triplicated state`_)
=======================  =========  =========================================================

Function
~~~~~~~~

* **Decode.** A request whose address is in the peripheral region (0x0200_0000 to
  0x0200_FFFF) is decoded on ``addr[15:0]`` against the block windows of ``idscp_reg_pkg``
  (``<Block>Base``, ``<Block>Size``: 4 KB each, the interrupt controller 32 KB). The decode is
  one-hot by construction. Offsets 0x5000 to 0x7FFF belong to no block.
* **Answered by the crossbar.** A request outside the peripheral region, in no block, or in a
  block whose ``TargetPresent`` bit is 0 is accepted at once (when it need not wait, below) and
  answered with ``err`` and zero read data (destination ``DstLocal``) in the next cycle. No stub
  module is instantiated for an absent target; its target port is tied off (valid and payload
  zero, inputs unused).
* **Arbitration.** Each present target has a round-robin arbiter (``idscp_arb_rr``) over the
  requesters that decode to it and need not wait. The arbiter's priority moves past the
  granted requester on every grant. Different targets accept in the same cycle.
* **Request slot.** The granted request is registered in a one-entry slot per target, with
  the target's next target-side tag (a 4-bit count per target, one step per request). The slot
  presents its request (``tgt_req_valid_o``) while the target owes no answer, or in the cycle
  in which the target gives the answer it owes: one request at a time is at a target, so every
  answer is either the owed one or the late answer of a request abandoned earlier. The slot
  reloads in the cycle it empties (when the target takes the held request), so a target that
  is always ready and answers in the next cycle takes one request per cycle.
* **src forwarding.** The crossbar forces ``src.kind`` by port (0 ``SrcCtrl``, 1 ``SrcHart``,
  2 ``SrcAxiSub``, 3 ``SrcDebug``), and forwards ``src.hart`` for the load-store unit (zero for
  the other ports), so that a requester cannot claim another identity. The targets enforce who
  may access (system control and hart run controller: control core, AXI4 subordinate, debug
  module; the watchdog kick: the control core only).
* **Order FIFOs.** Each target has an order FIFO (``idscp_periph_xbar_order``, depth 4) of the
  requester index and target-side tag of every request loaded into its slot and not yet
  answered or abandoned: the request in flight at the target, then the one in the slot, so it
  holds at most two entries. A target response whose tag is the head's belongs to the requester
  at the head; any other response is a late answer and is dropped (`Response time-out`_).

Outstanding requests
~~~~~~~~~~~~~~~~~~~~

* **Untagged requester** (``TaggedReq[r]`` = 0: at the top level the load-store unit, the AXI4
  subordinate and the debug module, which tie their tag to 0): one request outstanding.
  ``req_ready_o[r]`` is low from acceptance to the response; the requester may present its
  next request from the cycle after its response. Its behaviour and timing are those of a
  crossbar without tags.
* **Tagged requester** (``TaggedReq[r]`` = 1: the control core): up to 2^``RegTagW`` = 4 requests
  outstanding, one per tag value, to different targets. The port keeps, in flops, a *busy* bit per
  tag value (set when a request with that tag is accepted, cleared when its response is delivered to
  the requester) and an *owed* bit per destination (set when a request to that target, or one
  answered by the crossbar, is accepted; cleared when that destination's response arrives). A
  request waits (it is not offered to the arbiter and ``req_ready_o[r]`` stays low) while its tag is
  busy or its destination owes this requester a response. So a second request to a target that has
  not yet answered this requester waits, and the responses of one target to one requester stay in
  order; a request to another target goes ahead. The requester's own time-out ends a wait that never
  ends (the control core's request-phase time-out: an access fault, no request sent, no tag used).
* The busy bits are the credits of the response buffer: every accepted request holds one until
  its response leaves the buffer, so the responses in the buffer plus the requests in flight
  never exceed 4. A tagged requester that reuses a tag which is still busy only waits; it
  cannot make the buffer overflow.
* Both conditions are read from flops with the request's tag and decode, beside the decode, so
  they add no gate levels behind the request valid beyond the arbiter's input AND.

Response time-out
~~~~~~~~~~~~~~~~~

A target that never answers, or never takes a request, must not hold its slot or a requester
for ever. Per target a timer counts the cycles in which the head of the order FIFO (the request
in flight, or else the one waiting in the slot) is neither answered nor taken out; it restarts
at every answer or abandonment and stays at zero while the FIFO is empty. When it reaches
``RspTimeout`` the crossbar abandons the head:

* its requester gets an err response with zero read data from the crossbar in place of the
  target, through the target's own response path (so a tagged requester's owed bit and response
  buffer work as for any answer, and the response carries the requester's tag); the requester's
  port raises its ``ErrSrcPeriph`` event with the request's address and src, as for every err
  response: one error record per abandoned request;
* the entry is popped; a head in flight is no longer owed by the target, and a head still in
  the slot (the target never took it) is withdrawn from ``tgt_req_valid_o`` (the only case in
  which the crossbar drops a request it presented): the target never sees it;
* ``timeout_o[t]`` pulses for one cycle.

An answer that arrives in the time-out cycle with the head's tag wins over the time-out. An
answer whose tag is not the head's (the late answer of an abandoned request) is dropped:
nothing is delivered and ``late_drop_o[t]`` pulses. Later requests to the same target, from
every requester and with every tag, are taken and answered as usual; nothing has to be cleared.

Target-side tags. The targets answer in order and one request at a time is at a target, so a
target's answer belongs to the request in flight unless that request was abandoned. A target
returns, with each response, the tag it was given with the request (``tgt_req_tag_o`` to
``tgt_rsp_tag_i``). A target that keeps no tag of its own gets an ``idscp_periph_tag_echo``
beside it, which registers the tag at each acceptance (triplicated) and returns it until the
next acceptance; that is exact for a target that answers each request after its acceptance and
no later than the acceptance of its next request. At the top level every target is of that
kind (the blocks behind ``idscp_reg_target`` answer in the cycle after acceptance and are always
ready; the watchdog takes one access at a time and keeps ``req_ready_o`` low until it has
answered) and each has an echo. Such a target whose answer comes after the time-out and after it
has taken a new request would return the new request's tag with the old answer; at the top level
no target answers later than its bound (the watchdog within its 64-cycle wait and its
handshake, well under ``RspTimeout`` = 256), so that takes a fault of the target itself (listed
in the known issues).

The crossbar's time-out is independent of the control core's own access time-out (``mtimeout``,
reset 1024): with the reset values the crossbar answers first and the core takes an access fault
on the err response; with ``mtimeout`` set shorter, the core abandons the access first and drops
the crossbar's err answer by its tag (the control-core page, "Access time-out").

Timing: the time-out adds, per target, a 9-bit timer with its compare (from flops) and a 4-bit
tag compare of the target's response with the order FIFO head; the compare gates the slot's
offer to the target (``tgt_req_valid_o`` is the slot's valid AND "no answer owed, or the owed
answer now"), a path from the target's response flops through about four gate levels to the
target's request input.

Triplicated state
~~~~~~~~~~~~~~~~~

The crossbar is on the control core's supervisory path: an upset of a slot's payload could change
a restart pc or a queue ``CONFIG`` write, or turn a compute hart's request into the control core's
(its forwarded src); one of an order FIFO or of the control core's response buffer could route a
read result to the wrong requester or tag. Every flop of these is an ``idscp_tmr_reg`` (three
copies, voted, the voted value fed back every cycle, the common cells page): per target the slot's
valid, the in-flight flag, the tag count and the timer; the slot's request and tag; the order
FIFO's entries, pointers and count; the crossbar's own err-answer flags; and in the tagged
requester's port the busy and owed bits, pointers and count, the tag owed by each destination, the
address and src kept per tag and the response buffer. A single upset of one copy changes no
request, response, tag or credit and is overwritten at the next edge. ``tmr_mismatch_o`` is the OR
of their disagreement outputs; the top level turns each rising edge into one ``ErrSrcCtrlVoter``
record (the error management unit page, "Input map", the supervisory voter input).

Not triplicated: the round-robin arbiters' priority (an upset changes only whose turn is next),
the untagged requesters' ports (the load-store unit, the AXI4 subordinate and the debug module:
an upset there changes one response to a requester outside the control core) and the error
event registers (an upset changes the content of one record).

Responses
~~~~~~~~~

* **Untagged requester.** The target response whose order-FIFO head names the requester, or
  the crossbar's own err answer, is routed to ``rsp_valid_o[r]`` / ``rsp_o[r]`` in the same
  cycle (AND-OR of the destinations; at most one answers an untagged requester in a cycle).
  ``rsp_tag_o[r]`` is the tag taken at acceptance.
* **Tagged requester.** Every response goes into the requester's response buffer: a FIFO of 4
  entries (2^``RegTagW``), each the response (read data, err) and the tag of the request it answers
  (kept per destination from acceptance, since each destination has at most one request of this
  requester outstanding). Responses of several destinations arriving in the same cycle are written
  in ascending destination index (system control first, the crossbar's own answer last), behind the
  entries already held. The buffer delivers its head, one response per cycle, from flops:
  ``rsp_valid_o[r]`` is "buffer not empty", ``rsp_o[r]`` and ``rsp_tag_o[r]`` the head entry. A
  response is delivered at the earliest in the cycle after it arrived. The requester has no response
  ready and the targets are never back-pressured: the credits above guarantee room for every
  response that can arrive. Order: responses are delivered in the order they arrive at the crossbar,
  same-cycle arrivals in ascending destination index; nothing is dropped or duplicated (a late
  answer of a request the crossbar abandoned never reaches the port). Recognizing and dropping a
  response to a request the requester itself abandoned (its own time-out) is the requester's
  work; the crossbar delivers it like any other.
* **Error events.** The address and forwarded src of each outstanding request are kept per
  requester (a tagged requester: per tag value); an err response delivered to the requester
  (from a target or from the crossbar) raises ``err_event_o[r]`` (``ErrSrcPeriph``,
  ``SevUncorrectable``, syndrome zero) in the next cycle, with the address and src of the
  request it answers. Each requester has its own event port, so no event is lost when several
  err responses coincide. An err response that the requester drops as late is still logged.

Timing
~~~~~~

==========  ================================================================================
cycle       what happens (a target that answers in the cycle after acceptance)
==========  ================================================================================
0           ``req_valid_i`` and ``req_ready_o``: decode, arbitration, slot loaded at the edge
1           ``tgt_req_valid_o`` from the slot; the target accepts
2           the target's registered response: routed to ``rsp_valid_o`` / ``rsp_o`` of an
            untagged requester; written into a tagged requester's response buffer
3           untagged: ``err_event_o`` for an err response, the requester may issue again;
            tagged: the response delivered from the buffer head (one cycle later if other
            responses are ahead of it)
4           tagged: ``err_event_o`` for an err response; the tag is free again
==========  ================================================================================

A request answered by the crossbar itself takes one cycle to an untagged requester (response
in cycle 1) and two to a tagged one. A tagged requester may issue requests to other targets in
every cycle meanwhile, with other tags.

Longest paths for the 2.5 ns clock: request side, a 16-bit region compare and a 16-bit window
compare, the four-input round-robin arbiter and the 4:1 payload multiplexer into the slot
(about ten gate levels); the tagged requester's wait condition (a 4:1 multiplexer of busy
flops by the tag, a 7-input AND-OR of owed flops by the decode) runs beside the window
compare. ``tgt_req_ready_i`` joins that path only at the slot enable, and every target built
now drives it from a constant or a flop. Response side, untagged: from the target's response
flops through a 2-bit compare with the order FIFO head and a seven-input AND-OR to the
requester, about five gate levels, so the requester can register the data with its own logic
in front. Response side, tagged: the same owner compare, then the rank of each arriving
response among the same-cycle arrivals (a prefix count over at most seven bits), a 2-bit add
to the write pointer, a 2-to-4 decode and a seven-input AND-OR into the buffer entries, about
fifteen gate levels, ending at flops; the requester sees only flops (the buffer head through a
4:1 multiplexer). Not yet synthesized (the synthesis page has no crossbar figure).

Assertions
~~~~~~~~~~

In ``idscp_periph_xbar``: request held while waiting (an assumption on each requester: held
or withdrawn); at most one target grants a requester; no target grants a request that must
wait; the order FIFO never overflows, holds at most 4 entries and exactly the request in flight
plus the slot's; the slot holds its request stable while the target is not ready, unless it is
withdrawn at a time-out, which happens only when its request is the head; the timer never
passes ``RspTimeout``; known-value checks on all handshakes and on payloads while valid. In
``idscp_periph_xbar_order``: no push when full, no pop when empty, the count bound. In
``idscp_periph_tag_echo``: known-value checks on the observed handshake.

In ``idscp_periph_xbar_port``: untagged, a response only while a request is outstanding, no
acceptance while one is, at most one destination answers in a cycle. Tagged (the credit and
FIFO rules): a response arrives only from a destination that owes one; no acceptance of a busy
tag or to a destination that owes; the buffer never overflows, and its occupancy plus the owed
destinations equal
the number of busy tags; a delivered tag is busy and is free in the next cycle. Known-value
checks on the outputs and on the buffer head while valid.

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
``tcm_init_done_i``       in         the TCM subsystem's ``init_done_o`` (from its registers)
``doorbell_o``            out        ``DOORBELL.RING`` from its flop: the top-level
                                     ``doorbell_o``
``timebase_sel_o``        out        ``TIMEBASE_CTRL.SEL`` from its flop: selects the interrupt
                                     controller's mtime increment (every cycle, or the
                                     synchronized ``mtime_tick_i``)
``sub_lock_o``            out        ``SUB_LOCK.LOCK``, from a voter of three flops, to the
                                     AXI4 subordinate's ``sub_lock_i`` (its firewall)
``tmr_mismatch_o``        out        level: a copy of the triplicated registers disagrees
========================  =========  ==========================================================

* Registers: ``ID`` (0x1D5C_0100), ``CONFIG`` (compute harts, cache ways, ITCM and DTCM size
  log2, configuration id: 0 server-main, 1 bringup-min), ``DEV_WIN_BASE``, ``MEM_WIN_BASE``
  (reset 0x001, the identity mapping), ``TCM_STARVE_LIMIT`` (reset ``Cfg.StarveLimitReset``),
  ``SCRUB_CTRL`` (enable reset 0, interval reset 0x0100), ``ICACHE_CTRL``, ``DCACHE_CTRL``,
  ``SUB_LOCK`` (0x020, ``LOCK`` reset 0), and the SoC-facing group: ``DOORBELL`` (0x040,
  ``RING`` rw, reset 0), ``TCM_INIT_STATUS`` (0x044, read only: ``DONE`` and ``CYCLES``, the
  count of cycles from the reset release to ``DONE``, 16 bits, saturating; it equals the fill
  length max(``ItcmBytes``, ``DtcmBytes``) / 8 because the count starts on the same edge as the
  TCM sweeps), ``TIMEBASE_CTRL`` (0x048, ``SEL`` rw, reset 0).
* Access rules: a requester kind other than ``SrcCtrl``, ``SrcAxiSub`` or ``SrcDebug``
  (``SysctrlSrcMask``), an offset that is not a register, or a write to ``ID``, ``CONFIG`` or
  ``TCM_INIT_STATUS`` is answered with err and changes nothing; so is a write to ``SUB_LOCK`` by a requester other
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
* Triplicated: ``SCRUB_CTRL``, ``CACHE_SCRUB_CTRL`` and ``SUB_LOCK`` are ``idscp_tmr_reg``
  registers (voted, the voted value fed back every cycle): an upset of one copy can neither stop
  a scrubber, change its interval, nor open or close the firewall. ``tmr_mismatch_o`` (level) is
  the OR of their disagreement outputs, an input of the supervisory voter event at the top
  level. The window bases and the starvation limit are single registers (known issues).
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
-assert``, no latch: no problem found; Verible format check: unchanged. The top level
connects ``sub_lock_o`` to the AXI4 subordinate; the top-level error tests write ``SUB_LOCK``
(see the test plan).

After the tagged requester port (``idscp_periph_xbar_port``) was added: ``make lint``
(Verilator ``-Wall``, slang, Verible) and ``make elab`` (both configurations) pass. ``top_xbar``
(both configurations, ``python3 dv/run_tests.py --tb top --test top_xbar``) passes: in 26
rounds a watchdog read, answered late but within the watchdog's wait bound (``clk_aon``
paused by the testbench), is abandoned by the control core and its late answer is delivered
with its tag and dropped; meanwhile the other five blocks answer reads with another tag, a
second watchdog read waits in the crossbar for the late answer and is then accepted (3 rounds)
or times out before acceptance (3 rounds), an abandoned interrupt controller ``CLAIM`` read
leaves two tags owed at once (2 rounds), and the crossbar's own err answer (offset 0x5000)
comes as stated. The register-port scoreboard of ``tb_top_xbar.svh`` saw 2 cycles in which two
responses arrived for the control core at once (each configuration), each delivered in the
stated order, and 66 cycles with two requests outstanding; every retired register access took
its own response. With the earlier test, on a copy of the tree with same-cycle arrivals
written in descending target order, the scoreboard failed the test (the test plan, "Crossbar
tests"). Not run: a testbench of the crossbar alone, formal proofs of the credit and FIFO rules
(the two one-expression assertions are written for them), synthesis timing, several tagged
requesters, three or four abandoned requests owed at once at the top level, and reset under
traffic.

Control-core register latency and the hand-overs: with the tagged port every control-core
register response reaches the core one cycle later than through the untagged port (the
response buffer, `Timing`_). ``top_rst_rand`` (server-main) then failed with exit code 23 (no
context start counted). The cause was the program, not a hand-over of the queue or the hart run
controller: its compiled code stored three words of the context (a0, sp, gp) after the queue's
``CONFIG`` write, and the source reader read a0 before that store reached the DTCM once the
response came a cycle later (the test plan, "Context source-buffer ordering"; the rule is the
queue page's, "Source reader"). The program orders its context before the ``CONFIG`` write, and
the top-level testbench now checks that order in every test. After the merge with the design
of 2026-12-19, ``python3 dv/run_tests.py --tb top --test top_rst_rand``: both configurations
pass with the tagged port. With the control core's responses delayed by 1 to 8 cycles more, on
a copy of the tree, it still passes (the test plan, same section). Not run after the merge:
the whole ``--tb top`` through the runner.

After the response time-out, the target-side tags and the triplicated state were added:
``make lint`` passes. ``dv/tb/xbar`` (``python3 dv/run_tests.py --tb xbar``, both
configurations, all pass) drives the crossbar with four requesters (the control core's tagged
port with one process per tag, three untagged ports) and six behavioural targets written from
this page, which answer in order with the target-side tag after a random latency, can stall
their ready, drop a request or answer it late, and check that each request carries its port's
src kind. ``xbar_timeout``: on the tagged and an untagged port, a dropped read, a read answered
``RspTimeout`` + 12 cycles late and a write the target never takes are each answered err
``RspTimeout`` to ``RspTimeout`` + 4 cycles after acceptance with one error event; the late answer
is dropped; eight later accesses to the same target (every tag, reads and writes) get the
target's data; the withdrawn write never reaches the target; other tags go on at other targets
meanwhile; a second requester queued behind a dropped request gets its own answer.
``xbar_random`` (3,000 accesses in server-main, 2,000 in bringup-min): every response has the
target's data and no err, no time-out. ``xbar_upset``: the same traffic with one inverted bit of
one copy of a triplicated register every 20 to 60 cycles (over a hundred upsets per run): no
response changes and the voter output rises exactly once per upset. At the top level:
``top_boot`` passed in both configurations on an intermediate version of the crossbar (the slot
offered only while no answer is owed, not yet in the cycle of the owed answer); ``top_xbar``
passes in both configurations (the test plan, "Crossbar tests"; its "wait" rounds now pause the
watchdog write before the abandoned read, so that the next read reaches the crossbar while the
late answer is owed, which the earlier stimulus left to a cycle or two of margin); the other
top-level tests and the SEU sample lines of the test plan ("Supervisory-path voters") were not
run after the change. Not run: formal proofs of the new assertions, synthesis timing of the
crossbar.

Access rights
-------------

One table for the whole control plane: which requester may read (R) and write (W) each register
block and register. The requester is the kind the crossbar forces by port (``src.kind``: the
control core ``SrcCtrl``, a compute hart ``SrcHart`` with its hart index, the SoC through the AXI4
subordinate ``SrcAxiSub``, the debug module ``SrcDebug``); the per-register masks are the
``<Reg>RdSrcMask`` and ``<Reg>WrSrcMask`` of the register package (the "who" column of the
register description), generated from one register map. A refused access is answered with err,
changes nothing (no write, no read side effect such as a pop or a claim) and leaves one
``ErrSrcPeriph`` record naming the requester and the address (the requester's crossbar event
port); a refusal by the AXI4 subordinate's firewall (the last two columns) is answered SLVERR and
leaves one ``ErrSrcSubordinate`` record, and the request never reaches the crossbar.

=========================  =========  =========  =========  =========  ==================  =====
register (block)           control    compute    SoC        debug      SoC after           SoC
                           core       hart       (AXI4                 ``SUB_LOCK``        non-
                                                 sub.)                                     secure
=========================  =========  =========  =========  =========  ==================  =====
system control: ``ID``,    R          --         R          R          R                   --
``CONFIG``
``DEV_WIN_BASE``,          RW         --         RW         RW         R                   --
``MEM_WIN_BASE``
``TCM_STARVE_LIMIT``,      RW         --         RW         RW         RW                  --
``SCRUB_CTRL``,
``ICACHE_CTRL``,
``DCACHE_CTRL``,
``CACHE_SCRUB_CTRL``
``SUB_LOCK``               RW         --         R          R          R                   --
hart run controller        RW         --         RW         RW         R                   --
(every register; STATUS
read only)
queue ``CONFIG``,          RW         --         R          R          R                   --
``SRC_ADDR``
queue ``DATA``, ``ABORT``  RW         --         --         --         --                  --
queue ``STATUS``           RW         --         RW         RW         RW                  --
queue per-hart ``POP``,    --         RW (own)   --         --         --                  --
``ACK``
queue per-hart ``AVAIL``   RW         RW         RW         RW         RW                  --
watchdog ``CTRL``,         RW         --         R          R          --                  --
``TIMEOUT``,
``SECOND_STAGE``,
``STATUS``, ``WINDOW``
watchdog ``KICK``          RW         --         --         --         --                  --
watchdog ``COUNT``         RW         --         RW         RW         --                  --
watchdog ``HEARTBEAT``     --         RW (own)   --         --         --                  --
error management unit      RW         --         R          RW         R                   --
(every register)
interrupt controller       RW         R          RW         RW         RW                  --
``PRIORITY``, ``TRIGGER``,
``MTIME``
interrupt controller       RW         RW (own    RW         RW         RW; context 0: --   --
context registers                     context)
(``ENABLE``, ``THRESHOLD``,
``PENDING``)
interrupt controller       RW         RW (own)   --         --         --                  --
``CLAIM``
interrupt controller       RW         RW (own)   RW         RW         RW; context 0: R    --
``MTIMECMP``, ``MSIP``
=========================  =========  =========  =========  =========  ==================  =====

W means that the requester may write the register's writable fields; a register whose fields are
all read only answers every write with err (the register description, "Common rules").
"(own)": the block applies the finer rule of its page (a hart reaches only its own queue slot,
heartbeat flag or interrupt context). "SoC after ``SUB_LOCK``": the AXI4 subordinate's register
firewall (the AXI4 subordinate page, "Firewall"), checked on the addresses of the whole burst
before anything reaches the crossbar: once the control core has set ``SUB_LOCK`` the SoC can no
longer write the hart run controller (reset, restart, boot or restart pc), move the AXI4 windows,
reach the control core's interrupt context (0x9000 to 0x90FF, reads included: a ``CLAIM`` read has
an effect) or write its timer context (0xC100 to 0xC10F), or access the watchdog at all. "SoC
non-secure": a subordinate burst with a non-secure AxPROT reaches no register, locked or not.
The AXI4 manager marks every compute access (instruction refill, load-store unit) unprivileged and
non-secure (AxPROT 110 for a refill, 010 for data) whatever the client drives, the debug module's
privileged and secure (001), and the control core's secure with bit 0 the privilege of the
access (the AXI4 manager page, "AxPROT"), so a compute
access that the SoC routes back to the subordinate meets both firewalls as non-secure: it reaches
neither a register nor the ITCM or the control core's private DTCM window.

Not distinguished: the control core's machine and user modes. Both reach the crossbar as
``SrcCtrl``; firmware keeps user-mode code away from the peripheral region with a PMP region (the
control-core page, "PMP"). The crossbar carries no privilege bit yet (known issues).

Targets at the top level
------------------------

``idscp_top`` sets every ``TargetPresent`` bit and ``RspTimeout`` = 256, and puts an
``idscp_periph_tag_echo`` beside every target: system control, the hart run controller, the
context transfer queue, the watchdog, the error management unit and the interrupt controller
are all built and connected. The watchdog target's register accesses cross to ``clk_aon``
inside that unit (``idscp_cdc_handshake``), so its ready and response come several cycles
later; the crossbar needs no change for that. ``TaggedReq`` keeps its default: the control
core is the only tagged requester; the load-store unit, the AXI4 subordinate and the debug
module tie their tags to 0. The watchdog answers every access within its wait bound, with err
when its always-on side does not answer (the watchdog page, "Behaviour across an always-on
reset"), so no target at the top level stays silent; with a slow or paused ``clk_aon`` it is
the target whose answers may come after the control core's time-out, and the control core then
loses only those accesses (``top_xbar``). The crossbar's error events go to the error
management unit (inputs 22 to 25 of its input map).
