Idaho-SCP architecture
======================

Idaho-SCP is the system control complex of a server SoC's management island. It boots the die,
fields the errors the rest of the chip reports and runs power and telemetry firmware. It follows
the full/partial heterogeneous protection scheme of *A RISC-V Fault-Tolerant Soft-Processor Based
on Full/Partial Heterogeneous Dual-Core Protection* (section III, "Heterogeneous dual-core soft
processor architecture"): a small, fully protected core supervises a fast core that is protected
only at its arrays, hands contexts over through a triplicated FIFO and polices it with a
core-controlled watchdog.

This page is the specification every unit is built against. Each unit's own page under
``units/`` refines it; :doc:`integration` lists the top-level ports and :doc:`registers` the
register map.

Block diagram
-------------

::

                  clk_core domain                                          clk_aon domain
   +--------------------------------------------------------------------+  +--------------+
   |  +----------------------+        +-----------------------------+   |  |  watchdog    |
   |  | control core (TMR)   |--if--->|                             |   |  |  (always on) |
   |  | RV32EMC, M/U, PMP    |--d---->|  TCM subsystem              |   |  +------^-------+
   |  +--+-------+------+----+        |  ITCM 64-bit SECDED         |   |         | CDC
   |     |priv   |unc.  |irq/dbg      |  DTCM 2 banks SECDED        |   |         |
   |     v       |      |             |  firewall, AMO, scrubber    |<--+---+     |
   |  +--------+ |      |        +--->|  arbiter + anti-starvation  |   |   |     |
   |  | periph | |      |        |    +-----------------------------+   |   |     |
   |  | xbar   |-+------+--------+--> sysctrl, hart run ctrl, CTQ, WDT, EMU, INTC |
   |  +--------+ |               |                                      |   |     |
   |     ^       |    +----------+---------------------------+          |   |     |
   |     |       |    | compute core: 4 harts, RV32IMAC      |          |   |     |
   |     |       |    | front end (thread select, gshare,    |          |   |     |
   |     |       |    | BTB, RAS, fetch buffers) + 6-stage   |          |   |     |
   |     |       |    | pipeline (scoreboard, mul, div)      |          |   |     |
   |     |       |    +-----+--------------------+-----------+          |   |     |
   |     |       |          |                    |                      |   |     |
   |     |       |    +-----v------+      +------v-----------+          |   |     |
   |     |       |    | I-cache    |      | LSU + D-cache     |---------+---+     |
   |     |       |    | 16 KB 2-way|      | MSHRs, store buf  |          |        |
   |     |       |    +-----+------+      +------+-----------+          |        |
   |     |       v          v                    v                      |        |
   |     |    +---------------------------------------------+           |        |
   |     |    | AXI4 manager: 64-bit, 40-bit address, IDs    |==========> m_axi  |
   |     |    +---------------------------------------------+           |        |
   |  +--+-------------------+     +---------------------+              |        |
   |  | AXI4 subordinate 32b |<====| s_axi (boot, regs)  |              |        |
   |  +----------------------+     +---------------------+              |        |
   |  +----------------------+                                          |        |
   |  | debug module (APB)   |<==== apb                                 |        |
   |  +----------------------+                                          |        |
   +--------------------------------------------------------------------+

Units
-----

==========================  ============  ==========================================================
unit                        RTL folder    boundary
==========================  ============  ==========================================================
control core                rtl/ctrl      TCM fetch and data ports, private register port, AXI
                                          client (uncached), interrupts, debug, trace, error events
compute front end           rtl/cmp       instruction cache port, per-hart fetch buffer heads,
                                          redirects, branch updates, hart fetch gating
compute pipeline            rtl/cmp       fetch buffer heads, load-store port, CSRs, interrupts,
                                          hart control, trace, error events
instruction cache           rtl/icache    front end port, TCM compute fetch port, AXI client
data cache and LSU          rtl/lsu       pipeline port, TCM compute data port, register port,
                                          AXI client, error events
TCM subsystem               rtl/tcm       five requester ports (the sub port shared by the AXI4
                                          subordinate and the queue's source reader), scrubber,
                                          configuration, injection, write snoop, error events
context transfer queue      rtl/ctq       register port (writer: control core; readers: harts),
                                          TCM source reader, per-hart register loader
hart run controller         rtl/hrc       register port, per-hart control and status, restart
                                          sequence (quiesce, cancel, release)
watchdog                    rtl/wdt       register port through a CDC handshake, clk_aon
error management unit       rtl/emu       error events in, register port, interrupts, SoC outputs
interrupt controller        rtl/intc      sources in, register port, per-hart interrupt lines
AXI4 manager, subordinate   rtl/bus       client ports / TCM port and register port
debug module                rtl/dbg       APB port, per-hart debug control, system bus access
peripheral crossbar         rtl/periph    register-bus requesters to register blocks, sysctrl
common cells                rtl/common    FIFO, arbiters, synchronizers, SECDED, TMR register, RAMs
==========================  ============  ==========================================================

Clocks and resets
-----------------

``clk_core`` (400 MHz, 2.5 ns) clocks everything except the watchdog, which runs on ``clk_aon``
(100 MHz) with its own reset so that it keeps counting, and can request a system reset, while
the core domain is stuck. The two clocks are asynchronous. Every signal that crosses goes through
a common cell: ``idscp_sync_2ff`` for levels, ``idscp_pulse_sync`` for events, and
``idscp_cdc_handshake`` for multi-bit values (the watchdog's register accesses).

``rst_core_ni`` and ``rst_aon_ni`` are asynchronous active-low resets, asserted asynchronously
and released in their own domain (bypassed by ``test_mode_i``): the core reset through the
triplicated ``idscp_rst_sync_tmr``, whose output asserts only when two of its three chains do,
so that a single upset in a synchronizer flop cannot reset the control core; the always-on reset
through ``idscp_rst_sync``. The two reset domains meet only in the watchdog, whose core-side
logic takes the always-on reset through ``idscp_rdc_sync`` (asserted and released on clk_core
edges) and whose request handshake raises a request only for a whole access (the watchdog page,
"Reset-domain crossings"). Each
compute hart has a further synchronous reset request owned by the control core through the hart
run controller; after the complex reset every hart is held in reset with fetch disabled, and the
control core releases harts by register write. The control core itself starts fetching at
``boot_addr_i`` once ``ctrl_fetch_en_i`` is high, so the SoC can boot-load the TCMs over the AXI4
subordinate first.

Pipelining for the clock
~~~~~~~~~~~~~~~~~~~~~~~~

Every unit is planned for 2.5 ns at the slow corner of asap7, where a 32-bit add takes about
1.1 ns and a 16x16 multiply about 1.5 ns. Memories are read in the cycle after their address is
registered; the SECDED correction of a TCM read sits in that same cycle and the requester
registers the result before any further logic beyond a lane select.

Memory map
----------

All harts have 32-bit addresses. The map is the same for both cores and for the AXI4
subordinate (which reaches the TCM and peripheral regions only).

=========================  ===========================  =================================================
region                     hart address                 contents
=========================  ===========================  =================================================
ITCM                       0x0000_0000 + ITCM size      64 KB (server-main), 4 KB (bringup-min)
(ITCM region reserve)      up to 0x000F_FFFF            unmapped: access fault / DECERR
DTCM                       0x0010_0000 + DTCM size      128 KB (server-main), 4 KB (bringup-min)
  control-core private     lowest quarter of the DTCM   32 KB / 1 KB: compute harts have no access
(DTCM region reserve)      up to 0x001F_FFFF            unmapped
peripherals                0x0200_0000 - 0x0200_FFFF    register blocks, see below
device window              0x4000_0000 - 0x7FFF_FFFF    AXI4, uncached, strongly ordered
memory window              0x8000_0000 - 0xFFFF_FFFF    AXI4, cacheable for compute harts
everything else            -                            unmapped: access fault
=========================  ===========================  =================================================

Peripheral blocks (offsets from 0x0200_0000):

========  ======================  ============================================================
offset    block                   who may access
========  ======================  ============================================================
0x0000    system control          control core, AXI4 subordinate, debug module
0x1000    hart run controller     control core, AXI4 subordinate, debug module
0x2000    context transfer queue  control core writes; compute harts read their own view
0x3000    watchdog                kick: control core private port only; heartbeat: compute
                                  harts only, each its own flag; configuration: control core
0x4000    error management unit   control core, AXI4 subordinate, debug module
0x8000    interrupt controller    all; a hart claims and completes in its own context only
========  ======================  ============================================================

An access that a block does not allow is answered with an error (access fault on a hart,
SLVERR on the AXI4 subordinate) and reported as an error event with source ``ErrSrcPeriph``.

40-bit SoC addresses
~~~~~~~~~~~~~~~~~~~~

The AXI4 manager alone maps hart addresses to the SoC's 40-bit space, through two window base
registers in system control that only the control core (and the boot path) can write:

* device window: ``axi_addr = DEV_WIN_BASE + (addr & 0x3FFF_FFFF)``, base 1 GB aligned;
* memory window: ``axi_addr = MEM_WIN_BASE + (addr & 0x7FFF_FFFF)``, base 2 GB aligned.

Both reset to the identity mapping (0x00_4000_0000 and 0x00_8000_0000). Every client of the
manager drives the 32-bit hart address zero-extended.

What each core may access
~~~~~~~~~~~~~~~~~~~~~~~~~

===============  ===================================  =========================================
region           control core                         compute harts
===============  ===================================  =========================================
ITCM             fetch, read, write                   fetch and read (uncached, no write)
DTCM             read, write                          read, write, AMO, outside the private
                                                      window
peripherals      through its private port             through the load-store unit, as above
device window    uncached, single beats               uncached, single beats
memory window    uncached, single beats               through the caches (write-through)
===============  ===================================  =========================================

The firewall in the TCM subsystem enforces the compute column for the TCMs in hardware: a
compute write to the ITCM, or any compute load, store or AMO to the private window, is blocked,
answered with ``err`` and reported as a ``ErrSrcFirewall`` event. A compute fetch outside the
ITCM and the memory window never reaches the TCM: it takes an instruction access fault in the
instruction cache, without a record. The control core's own PMP regions and its
machine/user split apply on top of this.

Internal interfaces
-------------------

All interface structs are in ``rtl/pkg``: ``idscp_pkg`` (shared), ``idscp_axi_pkg`` (AXI4) and
``idscp_cmp_pkg`` (compute core). ``idscp_riscv_pkg`` holds the RISC-V encodings both cores'
decoders and compressed expanders use (opcodes, funct3/funct7, the immediates and instruction
formats, standard CSR addresses). The rules below bind every unit.

TCM port (``idscp_tcm_req_t`` / ``idscp_tcm_rsp_t``)
  ``req_valid``/``req_ready``; the request is accepted when both are high. A requester may
  withdraw or change a request that was not accepted; only the request present in the cycle of
  acceptance is performed. The response
  (``rsp_valid``) comes exactly one cycle after acceptance, with no back-pressure; writes get a
  response too. ``rdata`` is the whole 64-bit lane, corrected; ``err`` is an access error
  (firewall, outside the configured size); ``poison`` an uncorrectable ECC error. A partial
  write is a read-modify-write inside the subsystem and is still answered one cycle after
  acceptance; a later read of the same word returns the new data. The DTCM takes at most
  32-bit accesses; AMOs are 32-bit and DTCM-only.

Register bus (``idscp_reg_req_t`` / ``idscp_reg_rsp_t``)
  ``req_valid``/``req_ready`` as above; the response (``rsp_valid``) one or more cycles after
  acceptance, in order, without back-pressure. A requester has at most one request outstanding,
  except a requester that tags its requests (the control core): it may have one per tag value,
  each to a different target, and the responses of different targets may come in any order,
  each with its tag (the peripheral crossbar page, "Outstanding requests").
  Register blocks answer in the cycle after acceptance, except the watchdog (its accesses cross
  to ``clk_aon``) and the interrupt controller's ``CLAIM`` read (held two cycles, answered
  three or five cycles after acceptance); a block may hold ``req_ready`` low meanwhile.
  ``src`` identifies the requester; the
  control core's private port is kind ``SrcCtrl``, compute harts are ``SrcHart`` with the hart
  index, the AXI4 subordinate is ``SrcAxiSub``.

AXI4 clients of the manager (``axi_mgr_req_t`` / ``axi_mgr_rsp_t``)
  Each client (control core, instruction cache, load-store unit, debug module) has a full AXI4
  port with the manager's widths and drives the ID class of its port (``axi_id_class_e``). The
  manager arbitrates round-robin per channel, applies the windows, limits outstanding
  transactions to ``AxiMaxOutstanding``, keeps W beats in AW order, routes B and R back by ID
  class and reports SLVERR and DECERR as error events with the address and hart.

Instruction cache port (``ic_req_t`` / ``ic_rsp_t``)
  One request per cycle (``ic_req_valid``/``ic_req_ready``); the response exactly one cycle
  after acceptance. ``hit = 0`` means the request was not served (a miss, a refill in progress,
  the TCM fetch port not granted). The cache then pulses ``ic_wake[hart]`` when the hart may
  try again, at the earliest one cycle after the ``hit = 0`` response it answers (a wake in the
  same cycle as a ``hit = 0`` answers an older miss); the front end discards that hart's
  younger fetches and re-requests the missed address. A miss of one hart never blocks other
  harts' hits.

Fetch buffer heads (``fe_insn_t``)
  Per hart, ``fe_valid[h]`` with ``fe_insn[h]``; the pipeline pops with ``fe_pop[h]`` (at most
  one hart per cycle). The pipeline's issue select picks among harts whose head is valid and
  whose scoreboard and structural state allow issue.

Redirects (``redirect_t``) and branch updates (``bp_update_t``)
  Two redirect ports, from execute (mispredicts) and writeback (traps, MRET, replays, FENCE.I,
  CSR writes that serialise). A redirect flushes only the named hart, in the front end and in
  the pipeline. Branch updates come from execute, one per cycle.

Load-store port (``lsu_req_t`` / ``lsu_rsp_t``)
  The memory stage issues at most one request per cycle, always accepted; the response comes
  exactly one cycle later. A request that cannot complete now (cache miss, store buffer full,
  TCM not granted, uncached access in progress, FENCE waiting for acknowledgements) is answered
  with ``replay``: the pipeline flushes that hart from the instruction on, parks it, and
  re-issues the instruction after ``lsu_wake[hart]`` pulses. An uncached load is performed
  once: its data waits in the load-store unit for the replay. ``fault`` is a precise access
  fault on that hart only.

Error events (``idscp_err_event_t``)
  A single-cycle pulse per event with source, severity, address, syndrome and requester. Every
  protected array, voter and bus path has one. The error management unit collects them; until
  it is built the top level gathers them in one marked place.

Retirement trace (``idscp_trace_t``)
  One record per committed instruction or trap, per core (the compute core adds the hart
  index), used by the testbench only.

Hart control (``idscp_hart_ctrl_t`` / ``idscp_hart_status_t``)
  From the hart run controller to each compute hart. ``fetch_en`` gates fetch with a one-cycle
  wake; ``rst_req`` holds the hart in reset; ``quiesce_req`` stops issue and drains.

Interrupts (``idscp_irq_t``)
  Level-sensitive lines per hart. ``ferr`` (cause 16) is the error management unit's
  firmware-first interrupt to the control core; ``handover`` (cause 17) is the context
  transfer queue's hand-over interrupt to a compute hart.

Hart numbering
--------------

``mhartid`` is 0 for the control core and 1 + *h* for compute hart *h* (0 to 3). The interrupt
controller's contexts follow the same numbering.

Error handling
--------------

==================  =================================  ==========================================
event               correction                         effect
==================  =================================  ==========================================
TCM single bit      corrected on read, scrubbed        correctable record
TCM double bit      none                               poisoned response: access fault on the
                                                       requester; uncorrectable record
I-cache parity      line invalidated and refetched     correctable record
D-cache single bit  corrected                          correctable record
D-cache double bit  line invalidated and refetched     the write-through line is clean, so memory
                                                       still holds the good data: correctable
                                                       record, the load returns refetched data
AXI RUSER poison    none                               poisoned beat: precise access fault on
                                                       that hart; uncorrectable record
D-cache tag parity  treated as a miss, line refetched  correctable record
register parity     none                               hart stopped before commit; record
register scrub      none (background check of every    uncorrectable record (requester SrcScrub);
                    word, 16-cycle sweep)              the hart stops only if it reads the word
predictor parity    BTB entry invalidated, pattern-    the prediction is not used (only a
                    table row reset                    mispredict can follow); correctable
                                                       record
control core voter  scrubbed on the next edge          counted; correctable record
firewall            access blocked                     access fault; record
AXI SLVERR/DECERR   none                               read: precise access fault; write:
                                                       imprecise record
scrubber            corrected word written back        correctable record (ErrSrcScrub)
watchdog timeout    hart restarted by firmware         hart: uncorrectable record; firmware-
                                                       first interrupt; system stage, first
                                                       expiry: fatal record (err_fatal_o);
                                                       second expiry: system reset request
access time-out     access ended                       control core: access fault; record
==================  =================================  ==========================================
