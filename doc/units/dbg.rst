Debug module
============

Status: built (``rtl/dbg``, file list ``rtl/dbg/dbg.f``), wired into the top level and tested
there by ``top_dbg``, ``top_integ`` and ``top_ndm`` (see `Verification status`_); no unit
testbench of its own.

The debug module (``rtl/dbg``, top module ``idscp_dbg``) gives an external debugger control of
every hart of the complex through an APB4 debug port with the project's own register map: halt,
resume and single step per hart, abstract access to each hart's integer registers, pc and
CSRs, system bus access, and four address triggers per hart. It refines the "debug module" row of
``doc/architecture.rst`` ("Units") and the APB debug port of ``doc/integration.rst``. Its
register map is the ``debug_port`` section of ``doc/regmap.yaml``, an address space of its own
(the debug port is not in the peripheral region); the generator emits it as the ``Dbg*``
constants of ``idscp_reg_pkg``, the ``IDSCP_DBG_*`` macros of the C header and the "Debug port
registers (APB)" section of :doc:`../registers`.

Function and boundary
---------------------

* An APB4 target in the ``clk_core`` domain holding the debug registers.
* One hart controller per hart, ``NumCtx`` = 1 + ``NumHarts``, numbered as ``mhartid``
  (0 the control core, 1 + *h* compute hart *h*), each driving that hart's
  ``idscp_dbg_req_t`` and reading its ``idscp_dbg_rsp_t``.
* A context channel per compute hart through which the context transfer queue's register
  loader reaches the hart (``doc/units/ctq.rst``, "Register loader"), arbitrated against the
  debugger.
* A system bus access engine with three paths: an AXI4 client of the manager (client index 3,
  ID ``{IdClassDebug, 0}``) for the device and memory windows, a register-bus requester
  (the crossbar's ``PeriphReqDebug`` port, ``src.kind`` ``SrcDebug``) for the peripheral
  region, and a TCM requester (``src.kind`` ``SrcDebug``) that reaches the ITCM and the DTCM
  through the TCM subsystem's sub port, ahead of the AXI4 subordinate (an
  ``idscp_tcm_port_mux``, ``u_dbg_tcm_mux``, at the top level).
* ``DBG_CTRL``: the non-debug-module reset (``NDMRESET``, output ``ndmreset_o``) and halt on
  reset per hart.
* The debug-enable input (``dbg_en_i``, synchronized at the top level from the port
  ``dbg_en_i`` of ``idscp_top``), which gates the whole APB port.
* Trigger registers, four per hart, whose configuration goes to the harts, which match and
  halt or take a breakpoint exception.

Authentication: none inside the module; the SoC's debug-enable input (its life-cycle or
authentication logic) decides whether the port works at all (`Debug enable`_).
``apb_pprot_i`` is ignored. Whoever drives the APB port while debug is enabled has full debug
access.

Reset: the debug module is reset by ``rst_core_ni`` only (through its own synchronizer at the
top level); ``NDMRESET`` resets every other unit of the core domain and leaves the debug
module, its registers and any pending halt in place (`Reset control`_). The always-on domain
(the watchdog's counters) is not reset by ``NDMRESET``.

Files:

======================  ==================================================================
file                    contents
======================  ==================================================================
idscp_dbg_pkg.sv        register selects, the write strobe type, error kinds, the abstract
                        register numbering and which numbers each kind of hart implements
idscp_dbg_apb.sv        APB4 target: protocol, offset decode, refusal checks, DBG_STATUS,
                        the read data flop
idscp_dbg_hart.sv       one hart controller: halt, resume, step, the context-channel owner
idscp_dbg_abs.sv        abstract register access engine (ABS_CMD, ABS_DATA, ABS_STATUS)
idscp_dbg_sba.sv        system bus access (SB_* registers, AXI4 and register-bus paths)
idscp_dbg_trig.sv       the four trigger registers of one hart
idscp_dbg.sv            top: read multiplexer, HALT/RESUME/STEP, DBG_CTRL, debug-enable
                        gating, instances
======================  ==================================================================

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

All in ``clk_core``. Clock and reset: ``clk_i``, ``rst_ni`` (the debug module's reset, from
``rst_core_ni`` only).

Reset control and debug enable

=====================  ===  ======  ==========================================================
signal                 dir  width   when it may change
=====================  ===  ======  ==========================================================
``dbg_en_i``           in   1       synchronized debug enable (a flop); any time
``sys_rst_i``          in   1       the complex is in reset (the synchronized reset of the
                                    other units; a flop); any time
``ndmreset_o``         out  1       ``DBG_CTRL.NDMRESET`` from its flop; the top level ANDs
                                    its inverse into the complex's reset synchronizer input
                                    and tells the AXI4 ports from it
=====================  ===  ======  ==========================================================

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
``trig_hit_i[c]``      in   logic [3:0]             one-cycle pulse per trigger that fired on the
                                                    hart
=====================  ===  ======================  ===========================================

``idscp_dbg_trig_t`` (``idscp_pkg``): per trigger ``t`` of 4, ``exec_en[t]``, ``load_en[t]``,
``store_en[t]``, ``action_exc[t]`` (``TRIG_CTRL.ACTION``) and ``addr[t][31:0]``.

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
``tcm_req_valid_o``    out  logic                   from a flop; held with the payload until
                                                    ``tcm_req_ready_i`` (withdrawn only by the
                                                    abort of ``NDMRESET``)
``tcm_req_ready_i``    in   logic                   the TCM accepts
``tcm_req_o``          out  ``idscp_tcm_req_t``     stable while ``tcm_req_valid_o``;
                                                    ``src = {SrcDebug, 0}``, ``amo`` none
``tcm_rsp_valid_i``    in   logic                   exactly one cycle after acceptance
``tcm_rsp_i``          in   ``idscp_tcm_rsp_t``     with ``tcm_rsp_valid_i``
=====================  ===  ======================  ===========================================

Register map
------------

Offsets on the APB port (12-bit address); the generated tables are in :doc:`../registers`,
section "Debug port registers (APB)". Registers are 32 bits; ``apb_pstrb_i`` selects the bytes
written. Hart masks have one bit per hart in ``mhartid`` order (bit 0 the control core); bits of
harts past ``NumCtx`` read zero and are ignored.

A refused access changes nothing, is answered with ``apb_pslverr_o`` and sets
``DBG_STATUS.APB_ERR`` with ``APB_ERR_KIND``: 1 a reserved offset (read or write), 2 a write
to a read-only register (``DBG_ID``, ``DBG_CONFIG``, ``HART_STATE``), 3 a write with
``apb_pstrb_i`` = 0. Reading a write-only register (``HALT``, ``RESUME``, ``ABS_CMD``,
``SB_CMD``) returns zero without error. Byte offset bits 1:0 are ignored.

========  ==============  ======  =======================================================
offset    register        access  fields
========  ==============  ======  =======================================================
0x000     ``DBG_ID``      ro      0x1D5C_DB01: debug module of Idaho-SCP, version 1
0x004     ``DBG_CONFIG``  ro      [2:0] harts under debug (``NumCtx``); [11:8] triggers
                                  per hart (4); [16] system bus access present (1);
                                  [17] system bus access reaches the TCMs (1)
0x008     ``DBG_STATUS``  w1c/ro  [0] APB error (w1c); [5:4] kind of the last one (ro)
0x00C     ``DBG_CTRL``    rw      [0] ``NDMRESET``: 1 holds the complex in reset;
                                  [12:8] ``HALT_ON_RESET``: halt the hart when
                                  ``NDMRESET`` is released
0x010     ``HALT``        w1s     [4:0] write 1: request a halt of the hart (held until
                                  it halts)
0x014     ``RESUME``      w1s     [4:0] write 1: resume the halted hart (with a step if
                                  its ``STEP`` bit is set); ignored for a hart that is
                                  not halted for the debugger
0x018     ``STEP``        rw      [4:0] 1: the next resume executes one instruction
                                  and halts again
0x01C     ``HART_STATE``  ro      [4:0] halted; [12:8] running; [20:16] halt pending;
                                  [28:24] owned by the context channel
0x020     ``ABS_CMD``     wo      write: start an abstract access. [5:0] register
                                  number (`Abstract register numbers`_); [8] write;
                                  [14:12] hart
0x024     ``ABS_DATA``    rw      data written by, or read back by, the access
0x028     ``ABS_STATUS``  ro/w1c  [0] busy (ro); [1] error (w1c); [5:4] kind of the last
                                  error (ro): 1 hart not halted for the debugger (or it
                                  left the halt during the access), 2 register number not
                                  implemented by the hart, 3 command while busy, hart
                                  past ``NumCtx``, or ``ABS_DATA`` written while busy
0x040     ``SB_ADDR``     rw      [31:0] hart address of the next access
0x044     ``SB_DATA``     rw      data written by, or read back by, the access (aligned
                                  to bit 0)
0x048     ``SB_CMD``      wo      write: start an access. [1:0] size (0 byte, 1 half,
                                  2 word); [4] write; [8] increment ``SB_ADDR`` by the
                                  size after a successful access
0x04C     ``SB_STATUS``   ro/w1c  [0] busy (ro); [1] error (w1c); [5:4] error kind (ro):
                                  1 bus or register error, 2 address not reachable,
                                  3 misaligned, size 3, command while busy, or
                                  ``SB_ADDR``/``SB_DATA`` written while busy
0x100     ``TRIG_ADDR``   rw      hart *c*, trigger *t* at 0x100 + 0x20 *c* + 8 *t*:
                                  [31:0] address
0x104     ``TRIG_CTRL``   rw/w1c  at 0x104 + 0x20 *c* + 8 *t*: [0] execute; [1] load;
                                  [2] store; [4] action (0 enter debug mode, 1 breakpoint
                                  exception); [8] hit (w1c)
========  ==============  ======  =======================================================

Trigger instances of harts past ``NumCtx`` (up to offset 0x19F) read zero and ignore writes;
offsets 0x1A0 and above are reserved. Reset values: all zero except ``DBG_ID`` and
``DBG_CONFIG``. The error bits are sticky until cleared; a new error overwrites the kind.

Halt, resume and single step
----------------------------

Handshakes with the hart follow ``idscp_dbg_req_t`` / ``idscp_dbg_rsp_t`` as the two cores
implement them (``doc/units/ctrl.rst``, "Debug"; ``doc/units/cmp_pipeline.rst``, "Hart control
and debug"):

* ``HALT`` sets the hart's halt-pending bit; the controller holds ``halt_req`` high until
  ``halted``, then drops it. A hart in reset, or a control core waiting for
  ``ctrl_fetch_en_i``, keeps the halt pending and halts before its first instruction.
* ``RESUME`` of a hart halted for the debugger (not owned by the context channel, no abstract
  access in progress) raises ``resume_req``, with ``step`` = its ``STEP`` bit at the time of the
  write, until ``halted`` falls. With ``step`` the hart executes one instruction (or takes one
  trap) and halts again by itself; the controller then shows it halted with no request
  outstanding.
* A ``HALT`` while a resume is in progress is taken once the resume completes (``halt_req`` is
  never high together with ``resume_req``). ``HALT`` and ``RESUME`` are separate registers, so
  one transfer cannot write both.
* A hart also halts by itself on a trigger with the enter-debug action, at the end of a step,
  or (control core) on an EBREAK while ``dcsr.ebreakm`` (machine mode) or ``dcsr.ebreaku``
  (user mode) is set; ``HART_STATE`` shows it like any halt. The control core's ``dcsr.step``
  makes every resume a single step, as the hart's ``STEP`` bit does.

Reset control
-------------

``DBG_CTRL.NDMRESET`` = 1 resets every unit of the complex except the debug module and the
logic of the two AXI4 ports: the top level ANDs ``rst_core_ni``'s synchronized reset with
``!ndmreset_o`` into a second triplicated reset synchronizer, whose output resets the control
core, the compute core, the caches, the TCMs (which fill with zero again after the release),
the peripheral crossbar and every register block, and the core side of the watchdog. The
watchdog's always-on side (counters, ``CTRL``, ``STATUS``) is on ``rst_aon_ni`` and is not
reset. The reset asserts in the cycle after the write and is released two to three cycles after
``NDMRESET`` is written 0. The AXI4 subordinate and manager are reset by ``rst_core_ni`` only:
the SoC shares no reset with ``NDMRESET``, so they are told that the complex is in reset (from
the edge of the write of 1 until four to five edges after the write of 0) and answer, finish or
orphan the SoC's transactions in flight (integration guide, "AXI4 ports across NDMRESET"). The
debug module's own registers (``SB_ADDR``, ``SB_DATA``, triggers, ``STEP``, ``DBG_CTRL``) keep
their values.

While the complex is in reset (``NDMRESET`` set, or its synchronized reset not yet released,
``sys_rst_i``), ``SB_CMD`` is refused with kind 2; a system bus access in flight when
``NDMRESET`` is written 1 ends at once with kind 1 (the path it waits on is reset; an AXI4 read
or write left outstanding is orphaned in the AXI4 manager, so its late response reaches no
later access). An abstract access to a hart in reset is refused with kind 1, as always.

``DBG_CTRL.HALT_ON_RESET[c]``: when ``NDMRESET`` is written from 1 to 0, a halt request is made
for every selected hart, as a ``HALT`` write would make it; it stays pending through the rest of
the reset, so the hart halts before its first instruction (the control core at
``boot_addr_i``, ``dcsr.cause`` 3; a compute hart when the hart run controller releases it).
Halt on reset applies to the release of ``NDMRESET`` only: after ``rst_core_ni`` the register
is zero; to halt the control core before its first instruction after a power-on reset, write
``HALT`` while ``ctrl_fetch_en_i`` is low.

Debug enable
------------

``dbg_en_i`` low (the top-level input, synchronized into ``clk_core`` by two flops):

* every APB access (read or write, any offset) is answered with ``apb_pslverr_o`` and read
  data zero, changes nothing and does not set ``DBG_STATUS``;
* the debugger's halt requests are withheld (a halt already pending is held back until
  ``dbg_en_i`` rises again); the context transfer queue's register loader, which uses the
  same hart ports, keeps working;
* every hart halted for the debugger is resumed, without a single step;
* every trigger is disarmed (``trig_o`` all zero), so neither action fires.

So no halt is possible while debug is disabled, except one left by the debugger in the control
core's ``dcsr``: an EBREAK with ``dcsr.ebreakm`` or ``ebreaku`` still set halts the hart, which
is then resumed at the EBREAK and halts again (a debugger clears them before debug is
disabled; see the known-issues list). The registers keep their values; when ``dbg_en_i`` rises,
the port works again.
* A hart also halts by itself on a trigger with the enter-debug action, or at the end of a step;
  ``HART_STATE`` shows it like any halt.
* Every step ends: the hart halts again by itself after its one instruction commits, traps or
  stops the hart, and a step that cannot start (a compute hart stopped by a register parity
  error, or one whose instruction cannot issue, for example while it is quiesced or waits for
  a load-store wake) ends at once (stopped) or at the next halt request. A compute hart
  stopped by a register parity error reports ``dcsr.cause`` 7 at every halt (whatever ended
  its run or step); it executes nothing until a hart reset, so a resume leaves it neither
  halted nor running (``HART_STATE``), and a ``HALT`` halts it again.
* A halt request is honoured in every state of the hart: running, stopped, waiting in WFI,
  in a step whose instruction has not issued (the step ends with ``dcsr.cause`` 3), in a step
  whose instruction is in flight (the hart halts when it leaves the pipeline), and while a
  resume waits for its redirect (the hart halts after it, before its first instruction). A
  compute hart whose device or peripheral access is performed or in flight for an instruction
  that has not yet retired halts after that instruction retires (its re-issue takes the held
  result), and no new such access starts once the halt is requested, so the debugger never
  sees a hart halted before an instruction whose access the device has already seen.
* Interrupts during a step follow ``dcsr.stepie`` (*RISC-V External Debug Support*, ``dcsr``
  field ``stepie``, and "Step Bit In Dcsr"): with 0 (the reset value) both cores take no
  interrupt while a step is in progress, so the step executes the next instruction; with 1 a
  pending enabled interrupt is taken on the stepped instruction, and the hart halts before the
  handler's first instruction (``dpc`` = the handler address, ``mepc`` the interrupted
  instruction, ``dcsr.cause`` 4). The debugger writes ``stepie`` by an abstract write of
  ``dcsr`` while the hart is halted.

Abstract register access
------------------------

``ABS_CMD`` is checked in the cycle it is accepted. While busy, to a hart past ``NumCtx``, to a
hart that is not halted for the debugger (running, in reset, resuming or owned by the context
channel), or with a register number the hart does not implement: no request, ``ABS_STATUS``
error set with its kind. Otherwise the engine sets busy, presents ``reg_req`` to that hart in
the next cycle with the number, the write bit and ``ABS_DATA``, all from flops, holds it until
``reg_ack``, and in the ack cycle loads ``reg_rdata`` into ``ABS_DATA`` for a read and clears
busy. If the hart stops being halted before it answers (a reset by the hart run controller),
the access ends with kind 1 instead of waiting. With the control core's one-cycle answer the
access ends three cycles after the ``ABS_CMD`` write, less than one APB transfer, so a debugger
that reads ``ABS_DATA`` right after writing ``ABS_CMD`` already sees the result; ``busy`` is
there for a faster port or a slower hart.

Abstract register numbers
~~~~~~~~~~~~~~~~~~~~~~~~~

``reg_addr`` of ``idscp_dbg_req_t`` is 6 bits. The numbering is shared by the debug module and
both cores; a number a hart does not implement is refused by the debug module (kind 2), so the
hart never sees it.

=======  ========================  ======================  ======================================
number   register                  control core            compute harts
=======  ========================  ======================  ======================================
0-15     x0-x15                    yes (x0 reads 0)        yes
16-31    x16-x31                   no (RV32E)              yes
32       dpc                       yes                     yes (the pc of the next instruction)
33       dcsr                      yes (see below)         yes
34-48    mstatus, misa, mie,       yes                     yes
         mtvec, mscratch, mepc,
         mcause, mtval, mip,
         mcycle, mcycleh,
         minstret, minstreth,
         mhartid, mcountinhibit
49-53    pmpcfg0, pmpaddr0-3       yes                     no
54-56    mtmrerr, mtmrthr,         yes                     no
         mtimeout
57-63    -                         no                      no
=======  ========================  ======================  ======================================

A CSR number accesses that CSR with the core's own CSR write rules (read-only fields and
locked PMP entries are not written). ``dcsr`` of both kinds of hart: bits 31:28 ``xdebugver`` =
15 (external debug that does not follow the RISC-V debug specification's register map), 11
``stepie`` (rw: interrupts are taken during a single step only while it is set), 8:6 ``cause`` of
the last halt (1 EBREAK, 2 trigger, 3 halt request, also halt on reset, 4 step, 7 stopped by a
register parity error, compute harts only; a trigger wins over an EBREAK, an EBREAK over a halt
request, a halt request over a step), 1:0 ``prv`` (the privilege the hart halted in, read only).
The control core's ``dcsr`` also has 15 ``ebreakm`` and 12 ``ebreaku`` (rw: an EBREAK in machine
or user mode enters debug mode at the EBREAK's own pc instead of raising a breakpoint exception)
and 2 ``step`` (rw: every resume runs one instruction and halts again); a compute hart's
``dcsr`` has these three bits at zero, its EBREAK always traps, and it is single-stepped through
the debug module's ``STEP``. The writable fields are written only by an abstract write while the
hart is halted, and reset to 0. Both cores implement the whole table for their kind.

System bus access
-----------------

``SB_CMD`` starts one access at ``SB_ADDR`` (while busy, with size 3 or misaligned: error kind
3, nothing issued). The address is decoded with ``idscp_pkg::decode_region``:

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
ITCM, DTCM (the configured      one TCM request on the sub port (``be`` from the size and
sizes)                          address in the 64-bit lane, data replicated, no AMO), held
                                until accepted; the response comes in the next cycle; ``err``
                                or ``poison`` is error kind 1 and a read's data is then not
                                loaded. A byte or half-word write is a read-modify-write
                                inside the bank, as for every partial write
unmapped, a TCM region past     error kind 2, nothing issued
its configured size, or the
complex in reset
==============================  ==========================================================

Firewall rules for debug: the system bus access reaches the whole ITCM and DTCM, the control
core's private DTCM window included, for reads and writes. The TCM firewall binds only the
compute ports, and the subordinate's ``SUB_LOCK`` only the AXI4 subordinate: neither applies
to the debugger, whose reach is governed by ``dbg_en_i`` alone. A TCM access of the debugger
is arbitrated with the other requesters of the bank (the control core first); it waits during
the zero fill after reset. A write to the DTCM is snooped like the subordinate's (LR/SC
reservations of the compute harts on that word are cleared). A debugger that writes the ITCM
with code that a compute hart runs from its instruction cache invalidates the cache afterwards
(``ICACHE_CTRL``); the control core fetches the ITCM directly and sees the new word on its next
fetch of it (after a resume, which refetches from ``dpc``).

One access at a time; ``busy`` until the response. ``SB_ADDR`` and ``SB_DATA`` written while
busy are not changed (error kind 3), so the request payload stays stable. The memory window is
accessed uncached: a debugger that writes memory that a compute hart may hold in its caches
invalidates them afterwards through ``ICACHE_CTRL`` and ``DCACHE_CTRL`` of system control
(reachable by system bus access).

Triggers
--------

Four per hart, each an address with three enables and an action. The hart compares, in its
pipeline:

* execute: the pc of an instruction equal to ``TRIG_ADDR``; the hart acts before the
  instruction executes (``dpc`` or ``mepc`` = that pc);
* load, store: ``TRIG_ADDR`` within the bytes of a load or store (AMOs and SC count as both);
  the hart acts before the access is performed (``dpc`` or ``mepc`` = the instruction's pc).

Action 0 halts the hart (``dcsr.cause`` 2); action 1 takes a breakpoint exception (``mcause``
3, ``mtval`` the pc for an execute match, the access address for a load or store match). A hit
of either action sets ``TRIG_CTRL.HIT`` through ``trig_hit_i``. A trigger does not fire on the
instruction a resume or step starts with, so resuming from a trigger halt makes progress. Both
cores implement the matching (the control core page, "Triggers"; the compute pipeline page,
``idscp_cmp_trig``).

Context channel arbitration
---------------------------

For compute hart *h* the controller chooses, in a registered owner state, between the debugger
and the context channel:

* The channel takes the hart in the cycle after its ``halt_req`` comes while the debugger has
  no halt pending, no resume and no abstract access in progress and the hart is not halted;
  otherwise the channel waits (it sees ``halted`` = 0). The debug module thus keeps its own
  halt until the loader has resumed the hart.
* The channel keeps the hart until the hart is not halted and the channel drives none of
  ``halt_req``, ``resume_req`` and ``reg_req`` (its resume completed, or its ``halt_req`` was
  withdrawn without a halt). While it owns, ``dbg_req_o`` is ``ctx_req_i`` through a
  multiplexer whose select is a flop (no added cycle, so the queue's two cycles per register
  write hold) and ``ctx_rsp_o`` is ``dbg_rsp_i``; otherwise ``ctx_rsp_o`` is all zero.
* A ``HALT`` of a hart the channel owns stays pending until the channel releases the hart, then
  halts it (the hart may execute a few instructions at its restart pc first). An ``ABS_CMD`` to
  such a hart is refused (kind 1) and a ``RESUME`` is ignored.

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
flop (about 1.2 ns); the region decode of ``SB_ADDR`` and the command checks (the constant
compares of ``decode_region``); the context-channel multiplexer sits between flops of the queue
and the hart's input register.

Corner cases
------------

* Halt of a hart in WFI: the hart is drained, so it halts at once; the control core retires the
  WFI first.
* Halt of a hart whose restart is in progress through the hart run controller: pending through
  the reset; halts before the first instruction.
* A hart reset during an abstract access: the access ends with ``ABS_STATUS`` kind 1.
* Single step over an instruction that traps: the hart halts at the handler's first instruction.
* Single step onto an instruction whose source register fails its parity check (compute
  harts): the instruction does not commit, the hart stops and halts with ``dcsr.cause`` 7 and
  ``dpc`` = that instruction's pc.
* Single step of a compute hart whose instruction is replayed by the load-store unit: the hart
  pipeline guarantees one instruction per step (``doc/units/cmp_pipeline.rst``).
* System bus access to a peripheral while the same target is busy with a hart's access: the
  crossbar arbitrates; the access waits.
* An AXI4 access whose response never comes: ``busy`` stays high; the manager's outstanding
  limit and the SoC's bus time-outs apply; the debug module has no time-out.
* ``rst_core_ni``: every debug register is reset, pending halts are lost. ``NDMRESET``: the
  debug registers stay; an access in flight ends with kind 1.

Error events
------------

The unit raises none itself: a register-bus error of a system bus access is reported by the
crossbar (``ErrSrcPeriph``, requester ``SrcDebug``), an AXI4 error by the manager
(``ErrSrcBusRead``/``ErrSrcBusWrite``). APB errors answer ``apb_pslverr_o`` and set
``DBG_STATUS``.

Assertions
----------

APB: ``apb_pready_o`` only in an access phase, never two cycles in a row, ``apb_pslverr_o`` only
with it, address and direction stable in the transfer; per hart: ``halt_req`` and
``resume_req`` never together, ``reg_req`` starts only while the hart is halted for the
debugger and its payload is stable until ``reg_ack``, the owner changes only while no abstract
access is requested and no abstract access while the channel owns; abstract engine: one hart
requested at a time, only while busy, acknowledges only from the requested hart; system bus:
legal state, AXI valids only in the request state, AW and W raised together, every request
held stable until its handshake, responses only when awaited and with the debug ID; known
outputs.

Integration
-----------

``idscp_dbg #(.Cfg(Cfg))`` in the ``clk_core`` domain with the core-domain reset; file list
``rtl/dbg/dbg.f`` after the packages and common cells. Top-level connections:

* ``apb_*``: the top-level APB debug port of :doc:`../integration`.
* ``dbg_req_o[0]`` / ``dbg_rsp_i[0]`` / ``trig_o[0]`` / ``trig_hit_i[0]``: the control core's
  ``dbg_req_i``, ``dbg_rsp_o``, ``trig_i``, ``trig_hit_o``; index 1 + *h*: compute hart *h*'s
  debug port, trigger configuration and trigger hits.
* ``ctx_req_i[h]`` / ``ctx_rsp_o[h]``: the context transfer queue's register loader of hart *h*.
* ``tcm_req_*`` / ``tcm_rsp_*``: the first requester of an ``idscp_tcm_port_mux``
  (``u_dbg_tcm_mux``), whose second requester is the AXI4 subordinate and whose output is the
  first requester of the TCM sub port's ``idscp_tcm_port_mux`` (``u_tcm_port_mux``).
* ``dbg_en_i``: the top-level ``dbg_en_i`` through ``idscp_sync_2ff``; ``sys_rst_i``: the
  complex's reset state, a flop of the complex's reset domain (``idscp_rst_state``, released
  one edge after the complex's reset), through the same synchronizer (inverted);
  ``ndmreset_o``: into the complex's reset synchronizer input. These cells sit in the top
  level's glue unit (``idscp_top_glue``, instance ``u_glue``).
* ``axi_req_o`` / ``axi_rsp_i``: AXI4 manager client index 3 (``ClientDbg``).
* ``reg_req_*`` / ``reg_rsp_*``: crossbar requester port ``PeriphReqDebug`` (``ReqDbg``).

Verification status
-------------------

What ran: Verilator ``-Wall`` and slang clean in both configurations (through a wrapper that
sets ``Cfg`` from the configuration number), Verible format and lint clean, Yosys
``read_slang; hierarchy; proc; check -assert`` with no latch in both configurations, and a
scratch smoke simulation of the APB port against behavioural harts, a register responder and an
AXI4 responder (identification, every APB refusal kind, halt, resume, halt pending through a
reset, abstract reads and writes and every refusal kind, system bus accesses on both paths with
each error kind and the increment, trigger configuration and hit, context-channel ownership
with a pending debugger halt taken after the release). The smoke test is not in the
repository, nor is a second scratch run of the debug module driving a real control core
(``idscp_ctrl_core`` fetching a two-instruction loop over the APB port: halt, ``dcsr`` causes
halt request, step and trigger, abstract reads of ``misa``, ``mhartid`` and ``mtimeout``,
abstract writes and reads of ``mscratch``, x5 and ``dpc``, the refusal of x20, single step,
an execute trigger with the enter-debug action, its hit bit, and the resume that executes the
triggering instruction once). Mapped with Yosys and ABC to the asap7 slow-corner cells and timed with OpenSTA
against ``syn/unit.sdc`` (outside the project's synthesis flow, whose file list does not
include ``rtl/dbg``; server-main, before placement): about 5,000 cells, worst setup slack
+493 ps, on the path from ``apb_pstrb_i`` (port delay 750 ps) through the write decode into a
register.

At the top level ``top_dbg`` (both configurations) halts, steps and resumes compute harts and
the control core through the APB agent, reads and writes registers by abstract command, tests
triggers on both cores with both actions, system bus access with its errors and every bad-input
case, and checks the halted status outputs at each halt and resume; ``top_integ`` checks the
system bus access to the ITCM and DTCM (image words, a byte merged into a word, a half word,
an ITCM write, the private window, the refusals past the sizes), the control core's
``dcsr.ebreakm`` and ``dcsr.step`` with their causes and ``dpc``, and debug enable (refused
accesses, a halted core resumed, a refused halt); ``top_ndm`` checks ``NDMRESET`` with halt on
reset (the debug registers kept, system bus access refused in reset, the halt at the boot
address with cause 3, the zero fill, a boot load and resume); the test plan lists the checks.
Not run: a unit testbench with a reference model of the
register map, and a comparison of the harts' commit streams with the reference model during the
random halts (the test checks the final results and each step's effect).

Mapping to the RISC-V debug specification
-----------------------------------------

The register map is the project's own, on an APB port, not the debug module interface of the
RISC-V External Debug Support specification (its chapters "Debug Module" and "Core Debug
Registers"); a debugger needs a small target description for it. Concept by concept:

===============================  ================================================================
specification                    this debug module
===============================  ================================================================
``dmcontrol.dmactive``           none: the module is active whenever ``rst_core_ni`` is
                                 released; ``dbg_en_i`` plays the role of the authentication
                                 gate (``dmstatus.authenticated``)
``dmcontrol.hartsel``,           none: ``HALT``, ``RESUME`` and ``STEP`` carry one bit per hart,
hart array mask                  so any set of harts is halted or resumed by one write
``dmcontrol.haltreq``            ``HALT`` (write 1 per hart), pending until the hart halts
``dmcontrol.resumereq``          ``RESUME`` (write 1 per hart)
``dmcontrol.ndmreset``           ``DBG_CTRL.NDMRESET`` (level, as in the specification)
``setresethaltreq`` /            ``DBG_CTRL.HALT_ON_RESET`` (a level per hart instead of a set
``clrresethaltreq``              and a clear command); applies to the release of ``NDMRESET``
``dmcontrol.hartreset``          none: a compute hart is reset by the hart run controller
                                 (firmware), the control core only with the complex
``dmstatus`` (allhalted,         ``HART_STATE`` (halted, running, halt pending, owned by the
anyrunning, ...)                 context channel) per hart
``abstractcs`` / ``command``     ``ABS_STATUS`` / ``ABS_CMD``: "access register" only, with the
(access register)                project's register numbering (`Abstract register numbers`_);
                                 no program buffer, no "quick access"
``command`` (access memory)      none: memory is reached by system bus access
``data0``                        ``ABS_DATA``
``sbcs``, ``sbaddress0``,        ``SB_STATUS`` and ``SB_CMD``, ``SB_ADDR``, ``SB_DATA``: 8, 16 and
``sbdata0``                      32-bit accesses, auto-increment, no read-on-address, one access
                                 at a time; reaches the TCMs, the peripheral region and both
                                 AXI4 windows
``dcsr``, ``dpc``                abstract registers 33 and 32; ``dcsr`` with ``ebreakm``,
                                 ``ebreaku``, ``step``, ``cause``, ``prv`` on the control core
                                 (``xdebugver`` 15: not the specification's debug module)
trigger module (``tselect``,     ``TRIG_ADDR`` / ``TRIG_CTRL`` on the APB port (not CSRs):
``tdata1`` match control,        four address-match triggers per hart, execute, load and store,
``tdata2``)                      action enter debug mode or breakpoint exception
===============================  ================================================================
