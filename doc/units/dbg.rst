Debug module
============

Status: specified, not built.

The debug module (``rtl/dbg``, top module ``idscp_dbg``) gives an external debugger control of
every hart of the complex through an APB4 debug port with the project's own register map: halt,
resume and single step per hart, abstract access to each hart's integer registers and pc,
system bus access, and four address triggers per hart. It refines the "debug module" row of
``doc/architecture.rst`` ("Units") and the APB debug port of ``doc/integration.rst``. Its
register map is on this page (the debug port is not in the peripheral region, so it is not in
``doc/registers.rst``).

Function and boundary
---------------------

* An APB4 target in the ``clk_core`` domain holding the debug registers.
* One hart controller per hart, ``NumCtx`` = 1 + ``NumHarts``, numbered as ``mhartid``
  (0 the control core, 1 + *h* compute hart *h*), each driving that hart's
  ``idscp_dbg_req_t`` and reading its ``idscp_dbg_rsp_t``.
* A context channel per compute hart through which the context transfer queue's register
  loader reaches the hart (``doc/units/ctq.rst``, "Register loader"), arbitrated against the
  debugger.
* A system bus access engine with two paths: an AXI4 client of the manager (ID class 5,
  ``IdClassDebug``, index 0) for the device and memory windows, and a register-bus requester
  (the crossbar's ``PeriphReqDebug`` port, ``src.kind`` ``SrcDebug``) for the peripheral
  region.
* Trigger registers, four per hart, whose configuration goes to the harts, which match and halt.

Authentication and lock: none. Whoever drives the APB port has full debug access;
``apb_pprot_i`` is ignored. The SoC restricts access to the port (for example in its debug
access port) if it needs to.

It cannot reach the TCMs by system bus access (the AXI4 manager does not map them and the
register bus does not reach them; see `System bus access`_), and it has no reset of its own to
give: it is reset with the core domain.

Files (planned): ``idscp_dbg_pkg.sv`` (offsets, states, proposed trigger type),
``idscp_dbg_apb.sv`` (APB4 target and registers), ``idscp_dbg_hart.sv`` (one hart controller
and its context-channel arbitration), ``idscp_dbg_sba.sv`` (system bus access),
``idscp_dbg.sv`` (top).

Parameters
----------

============  ===============  ==============  ==============  ================================
parameter     type             server-main     bringup-min     use
============  ===============  ==============  ==============  ================================
``Cfg``       ``idscp_cfg_t``  ``ServerMain``  ``BringupMin``  checked with ``cfg_is_legal``;
                                                               ``ItcmBytes``, ``DtcmBytes`` for
                                                               the address decode
``NumHarts``  (from ``Cfg``)   4               2               compute harts
``NumCtx``    derived          5               3               harts under debug
============  ===============  ==============  ==============  ================================

Ports
-----

All in ``clk_core``. Clock and reset: ``clk_i``, ``rst_ni``.

APB4 debug port (the top-level ``apb_*`` ports of ``doc/integration.rst``)

=====================  ===  ============  =======================================================
signal                 dir  width         when it may change
=====================  ===  ============  =======================================================
``apb_psel_i``         in   1             high from the setup phase to the end of the transfer
``apb_penable_i``      in   1             high from the second cycle of the transfer until
                                          ``apb_pready_o``
``apb_pwrite_i``       in   1             stable while ``apb_psel_i``
``apb_paddr_i``        in   12            stable while ``apb_psel_i``; word aligned
``apb_pwdata_i``       in   32            stable while ``apb_psel_i`` and ``apb_pwrite_i``
``apb_pstrb_i``        in   4             byte enables of a write; stable with the data
``apb_pprot_i``        in   3             ignored
``apb_prdata_o``       out  32            from a flop; valid in the cycle ``apb_pready_o`` is
                                          high for a read, zero otherwise
``apb_pready_o``       out  1             from a flop: high in the second access cycle of every
                                          transfer (one wait state)
``apb_pslverr_o``      out  1             from a flop, with ``apb_pready_o``; zero otherwise
=====================  ===  ============  =======================================================

Hart control, per hart *c* (0 to ``NumCtx`` - 1)

=====================  ===  ======================  ===========================================
signal                 dir  type                    when it may change
=====================  ===  ======================  ===========================================
``dbg_req_o[c]``       out  ``idscp_dbg_req_t``     from flops (or the context channel, see
                                                    below): ``halt_req`` held until ``halted``;
                                                    ``resume_req`` (with ``step``) held until
                                                    ``halted`` falls; ``reg_req`` held with
                                                    ``reg_we``, ``reg_addr``, ``reg_wdata``
                                                    stable until ``reg_ack``, next request no
                                                    earlier than the cycle after it
``dbg_rsp_i[c]``       in   ``idscp_dbg_rsp_t``     ``halted``, ``running`` levels;
                                                    ``reg_ack`` one-cycle pulse with
                                                    ``reg_rdata``
``trig_o[c]``          out  ``idscp_dbg_trig_t``    trigger configuration, from the trigger
                                                    registers (levels)
``trig_hit_i[c]``      in   logic [3:0]             one-cycle pulse per trigger that halted the
                                                    hart
=====================  ===  ======================  ===========================================

``idscp_dbg_trig_t`` is a proposed additive type of ``idscp_pkg``: per trigger ``t`` of 4,
``exec_en[t]``, ``load_en[t]``, ``store_en[t]`` and ``addr[t][31:0]``.

Context channel, per compute hart *h* (from the context transfer queue)

=====================  ===  ======================  ===========================================
signal                 dir  type                    when it may change
=====================  ===  ======================  ===========================================
``ctx_req_i[h]``       in   ``idscp_dbg_req_t``     the queue's loader requests, with the rules
                                                    of ``dbg_req_o``; ``step`` always 0
``ctx_rsp_o[h]``       out  ``idscp_dbg_rsp_t``     the hart's response while the channel owns
                                                    the hart; otherwise ``halted`` = 0,
                                                    ``running`` = 0, ``reg_ack`` = 0
=====================  ===  ======================  ===========================================

System bus access

=====================  ===  ======================  ===========================================
signal                 dir  type                    when it may change
=====================  ===  ======================  ===========================================
``axi_req_o``          out  ``axi_mgr_req_t``       an AXI4 client port of the manager (client
                                                    index 3); every valid and payload from a
                                                    flop; ``b_ready`` and ``r_ready`` high
``axi_rsp_i``          in   ``axi_mgr_rsp_t``       by the AXI4 rules
``reg_req_valid_o``    out  logic                   from a flop; held with the payload until
                                                    ``reg_req_ready_i``
``reg_req_ready_i``    in   logic                   the crossbar accepts
``reg_req_o``          out  ``idscp_reg_req_t``     stable while ``reg_req_valid_o``;
                                                    ``src = {SrcDebug, 0}`` (the crossbar forces
                                                    the kind anyway)
``reg_rsp_valid_i``    in   logic                   one or more cycles after acceptance
``reg_rsp_i``          in   ``idscp_reg_rsp_t``     with ``reg_rsp_valid_i``
=====================  ===  ======================  ===========================================

Register map
------------

Offsets on the APB port (12-bit address). Registers are 32 bits; ``apb_pstrb_i`` selects the
bytes written. Hart masks have one bit per hart in ``mhartid`` order (bit 0 the control core);
bits of harts past ``NumCtx`` read zero and are ignored. An unmapped offset, or a write to a
read-only register, is answered with ``apb_pslverr_o`` and changes nothing.

========  ==============  ======  =======================================================
offset    register        access  fields
========  ==============  ======  =======================================================
0x000     ``DBG_ID``      ro      0x1D5C_DB01: debug module of Idaho-SCP, version 1
0x004     ``DBG_CONFIG``  ro      [2:0] harts under debug (``NumCtx``); [11:8] triggers
                                  per hart (4); [16] system bus access present (1)
0x010     ``HALT``        w1s     [4:0] write 1: request a halt of the hart (held until
                                  it halts)
0x014     ``RESUME``      w1s     [4:0] write 1: resume the halted hart (with a step if
                                  its ``STEP`` bit is set); ignored for a running hart
0x018     ``STEP``        rw      [4:0] 1: the next resume executes one instruction
                                  and halts again
0x01C     ``HART_STATE``  ro      [4:0] halted; [12:8] running; [20:16] halt pending;
                                  [28:24] owned by the context channel
0x020     ``ABS_CMD``     wo      write: start an abstract access. [5:0] register
                                  (0-31 GPR, 32 pc); [8] write; [14:12] hart
0x024     ``ABS_DATA``    rw      data written by, or read back by, the access
0x028     ``ABS_STATUS``  ro/w1c  [0] busy (ro); [1] error (w1c): the hart was not
                                  halted, out of range, or the command came while busy
0x040     ``SB_ADDR``     rw      [31:0] hart address of the next access
0x044     ``SB_DATA``     rw      data written by, or read back by, the access (aligned
                                  to bit 0)
0x048     ``SB_CMD``      wo      write: start an access. [1:0] size (0 byte, 1 half,
                                  2 word); [4] write; [8] increment ``SB_ADDR`` by the
                                  size after a successful access
0x04C     ``SB_STATUS``   ro/w1c  [0] busy (ro); [1] error (w1c); [5:4] error kind (ro):
                                  1 bus or register error, 2 address not reachable,
                                  3 misaligned or command while busy
0x100     ``TRIG_ADDR``   rw      hart *c*, trigger *t* at 0x100 + 0x20 *c* + 8 *t*:
                                  [31:0] address
0x104     ``TRIG_CTRL``   rw/w1c  at 0x104 + 0x20 *c* + 8 *t*: [0] execute; [1] load;
                                  [2] store; [8] hit (w1c)
========  ==============  ======  =======================================================

Reset values: all zero except ``DBG_ID`` and ``DBG_CONFIG``. The map is a candidate for
``doc/regmap.yaml`` as a block of its own, so that the header and this table are generated.

Halt, resume and single step
----------------------------

Handshakes with the hart follow ``idscp_dbg_req_t`` / ``idscp_dbg_rsp_t`` as the two cores
implement them (``doc/units/ctrl.rst``, "Debug"; ``doc/units/cmp_pipeline.rst``, "Hart control
and debug"):

* ``HALT`` sets the hart's halt-pending bit; the controller holds ``halt_req`` high until
  ``halted``, then drops it. A hart in reset, or a control core waiting for
  ``ctrl_fetch_en_i``, keeps the halt pending and halts before its first instruction. The
  halted hart's pc (``dpc``) is abstract register 32.
* ``RESUME`` of a halted hart raises ``resume_req``, with ``step`` = its ``STEP`` bit, until
  ``halted`` falls. With ``step`` the hart executes one instruction (or takes one trap) and
  halts again by itself; the controller then shows it halted with no request outstanding.
* ``HALT`` and ``RESUME`` of one hart written together: the halt is ignored (the write resumes).
  A ``HALT`` while a resume is in progress is taken once the resume completes.

Abstract register access
------------------------

``ABS_CMD`` to a halted hart, while not busy: the controller sets busy, presents ``reg_req``
with the register, the write bit and ``ABS_DATA`` in the next cycle, holds it until
``reg_ack``, and in the ack cycle loads ``reg_rdata`` into ``ABS_DATA`` for a read and clears
busy. To a running hart, to a hart past ``NumCtx``, or while busy: no request, ``ABS_STATUS``
error set. The control core has x0 to x15: registers 16 to 31 read zero and ignore writes (its
behaviour, not checked here). The whole access takes three cycles, less than one APB transfer,
so a debugger that reads ``ABS_DATA`` right after writing ``ABS_CMD`` already sees the result;
``busy`` is there for a faster port.

System bus access
-----------------

``SB_CMD`` starts one access at ``SB_ADDR`` (misaligned or while busy: error kind 3, nothing
issued). The address is decoded with ``idscp_pkg::decode_region``:

==============================  ==========================================================
region                          path
==============================  ==========================================================
peripherals                     one register-bus request (word address, byte enables from
                                the size and address, data replicated); ``err`` in the
                                response is error kind 1 (the crossbar raises the
                                ``ErrSrcPeriph`` event). The debug module is ``SrcDebug``:
                                it cannot kick the watchdog or claim an interrupt
device and memory windows       one AXI4 single beat (``len`` 0, ``INCR``, ``size`` the
                                access size), ID ``{IdClassDebug, 0}``, the 32-bit address
                                zero-extended (the manager applies the windows),
                                ``cache`` ``CacheDevice`` or ``CacheNormalNc``, ``prot``
                                privileged data; a write drives AW and W together, each held
                                until its handshake, and waits for B; a read waits for R.
                                SLVERR or DECERR is error kind 1 (the manager raises its
                                bus-error event)
ITCM, DTCM, unmapped            error kind 2, nothing issued
==============================  ==========================================================

One access at a time; ``busy`` until the response. The memory window is accessed uncached: a
debugger that writes memory that a compute hart may hold in its caches invalidates them
afterwards through ``ICACHE_CTRL`` and ``DCACHE_CTRL`` of system control (reachable by system
bus access). The TCMs are loaded by the SoC through the AXI4 subordinate, or by a halted hart
on the debugger's behalf.

Triggers
--------

Four per hart, each an address with three enables. The hart compares, in its pipeline:

* execute: the pc of an instruction equal to ``TRIG_ADDR``; the hart halts before the
  instruction executes (``dpc`` = that pc);
* load, store: ``TRIG_ADDR`` within the bytes of a load or store (AMOs and SC count as both);
  the hart halts before the access is performed (``dpc`` = the instruction's pc).

A hit sets ``TRIG_CTRL.HIT`` through ``trig_hit_i``. A trigger does not fire on the instruction
a resume or step starts with, so resuming from a trigger halt makes progress. The matching is a
requirement on the control core and the compute pipeline; neither implements it yet.

Context channel arbitration
---------------------------

For compute hart *h* the controller chooses, in a registered owner state, between the debugger
and the context channel:

* The channel owns the hart from the cycle its ``halt_req`` is passed until its
  ``resume_req`` completes (``halted`` falls) or its ``halt_req`` falls without a halt; while it
  owns, ``dbg_req_o`` is ``ctx_req_i`` through a multiplexer whose select is a flop (no added
  cycle, so the queue's two cycles per register write hold) and ``ctx_rsp_o`` is ``dbg_rsp_i``.
* The channel's ``halt_req`` is passed only when the debugger has no halt pending, no resume in
  progress and the hart is not halted by the debugger; otherwise the channel waits (it sees
  ``halted`` = 0).
* A ``HALT`` of a hart the channel owns stays pending until the channel releases the hart, then
  halts it (the hart may execute a few instructions at its restart pc first). An ``ABS_CMD`` or
  ``RESUME`` to such a hart sets the error (``ABS_STATUS``) or is ignored (``RESUME``).

Pipeline timing
---------------

==========  ===================================================================================
cycle       APB transfer (one wait state)
==========  ===================================================================================
0           setup phase (``apb_psel_i``, ``apb_penable_i`` low)
1           first access cycle: decode, register update at the end of the cycle for a write;
            read multiplexer into the ``apb_prdata_o`` flop
2           second access cycle: ``apb_pready_o`` high with ``apb_prdata_o`` and
            ``apb_pslverr_o``; a halt, resume or command request reaches the hart
==========  ===================================================================================

A halt request reaches the hart two cycles after the setup phase of the ``HALT`` write; an
abstract access completes three cycles after its ``ABS_CMD`` write; a register-bus system bus
access takes about five cycles (the crossbar's request slot, the target's response, the
response register); an AXI4 access about three cycles plus the bus latency. Longest paths: the
12-bit offset decode and the read multiplexer over about 60 registers into the ``apb_prdata_o``
flop (about 1.2 ns); the region decode of ``SB_ADDR`` (the constant compares of
``decode_region``); the context-channel multiplexer sits between flops of the queue and the
hart's input register.

Corner cases
------------

* Halt of a hart in WFI: the hart is drained, so it halts at once; the control core retires the
  WFI first.
* Halt of a hart whose restart is in progress through the hart run controller: pending through
  the reset; halts before the first instruction.
* Single step over an instruction that traps: the hart halts at the handler's first instruction.
* Single step of a compute hart whose instruction is replayed by the load-store unit: the hart
  pipeline guarantees one instruction per step (``doc/units/cmp_pipeline.rst``).
* System bus access to a peripheral while the same target is busy with a hart's access: the
  crossbar arbitrates; the access waits.
* An AXI4 access whose response never comes: ``busy`` stays high; the manager's outstanding
  limit and the SoC's bus time-outs apply; the debug module has no time-out.
* Core-domain reset: every debug register is reset, pending halts are lost.

Error events
------------

The unit raises none itself: a register-bus error of a system bus access is reported by the
crossbar (``ErrSrcPeriph``, requester ``SrcDebug``), an AXI4 error by the manager
(``ErrSrcBusRead``/``ErrSrcBusWrite``). APB errors answer ``apb_pslverr_o`` only.

Assertions
----------

APB: ``apb_pready_o`` only in an access phase, exactly once per transfer; per hart:
``halt_req`` and ``resume_req`` never together, ``reg_req`` only while halted and held stable
until ``reg_ack``, the owner select one-hot or idle and changed only while the hart is idle;
system bus: one access at a time, AW and W of one write issued together, requests held until
their handshake; known outputs.

Not built
---------

Everything on this page. No RTL, no tests. The trigger matching in the two cores and the
proposed types are requirements on other units.
