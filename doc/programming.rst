Programmer's guide
==================

This page is for firmware writers: how the control core boots and initializes the complex, and
the sequences of each service, with the registers they use (layouts in :doc:`registers`) and
the driver functions that perform them (``sw/driver/idscp_drv.h``, built on the generated
header ``sw/include/idscp_regs.h``). The driver is plain C, builds for RV32EMC (control core)
and RV32IMAC (compute harts) with ``-Wall -Wextra -Werror`` (``make -C sw driver``, run by
``make lint``), and every waiting function polls with a bound and returns a negative
``IDSCP_DRV_E*`` code on a time-out.

Software view
-------------

* The control core (``mhartid`` 0, RV32EMC, machine and user mode, 4 PMP regions) runs from the
  ITCM and keeps its data in the private DTCM window (the lowest quarter of the DTCM), which
  compute harts can neither read nor write. It reaches the peripheral registers at 0x0200_0000
  through its private port, the only port allowed to kick the watchdog and to write
  ``SUB_LOCK``, the context queue and most configuration registers.
* Compute harts (``mhartid`` 1 + *h*, RV32IMAC, machine mode) run from the memory window
  (cached), may read and write the shared part of the DTCM, and reach the peripheral registers
  through the load-store unit (as ``SrcHart``): their own heartbeat, their own interrupt
  context, their own context-queue window.
* Header constants (prefix ``IDSCP_``): the register offsets, fields and reset values; the
  memory map and per-configuration sizes (``IDSCP_ITCM_BYTES``, ``IDSCP_DTCM_BYTES``,
  ``IDSCP_CTRL_PRIV_BYTES``, ``IDSCP_NUM_HARTS``, ... selected by ``IDSCP_CFG_BRINGUP_MIN``; both
  variants exist with the suffixes ``_SERVER_MAIN`` and ``_BRINGUP_MIN``), the watchdog key, the
  error sources, severities and fixed syndromes, the interrupt cause numbers, the custom CSRs
  (``mtmrerr`` 0x7C0, ``mtmrthr`` 0x7C1, ``mtimeout`` 0x7C2) and the ``dcsr`` fields. The header
  has ``extern "C"`` guards.

Start-up code and linker scripts
--------------------------------

``sw/crt/idscp_start.S`` is the product start-up code for both cores; the linker scripts are
``sw/link/idscp_ctrl_server_main.ld``, ``idscp_ctrl_bringup_min.ld`` (control core: code and
read-only data in the ITCM from 0, ``.data``, ``.bss`` and the stack in the private window,
``.shared`` in the rest of the DTCM) and ``idscp_cmp_server_main.ld``, ``idscp_cmp_bringup_min.ld``
(compute harts: one image in the memory window, a 4 KB stack per hart). The start-up code sets
``gp``, ``mtvec`` (the weak ``idscp_trap_entry``; firmware defines its own), the stack and ``tp``
(0 on the control core, the hart index on a compute hart), clears ``.bss`` (the control core;
compute hart 0, the others wait for its flag) and calls ``main``. ``make -C sw product`` links it
with the driver for both cores and both configurations. The test programs of ``dv/tests/cases``
use their own start-up code (``sw/crt/crt0.S``, ``sw/link/ctrl.ld``, ``cmp.ld``), which adds the
test-end protocol.

Boot image
----------

The control-core image is the ELF file's loadable sections at their hart addresses:
``.text`` and ``.rodata`` in the ITCM (from 0x0000_0000), ``.data`` in the DTCM (from
0x0010_0000). ``.bss``, ``.shared`` and the stack are not loaded (the zero fill after reset and
the start-up code clear them). The project's tools write the image as a Verilog hex file
(``objcopy -O verilog``): a line ``@AAAAAAAA`` gives the hart byte address of the bytes that
follow, then the bytes as two hex digits each, in address order. An equivalent binary form is
one file per memory: ``objcopy -O binary -j .text -j .rodata`` (loaded at the ITCM base) and
``-j .data`` (loaded at the DTCM base).

The SoC's boot master loads it through the AXI4 subordinate after the release of
``rst_core_ni`` and before raising ``ctrl_fetch_en_i``:

1. Optionally poll ``TCM_INIT_STATUS.DONE`` (system control, 0x0200_0044) over s_axi; accesses
   issued earlier simply wait for the fill.
2. Write every record with INCR bursts of 4-byte beats (size 2; strobes for a partial first or
   last word), AxPROT = 0b000 (unprivileged, secure, data), at most 4 KB per burst and not
   across a memory's end. Each burst answers OKAY; SLVERR or DECERR means a wrong address or a
   locked firewall.
3. Optionally read the image back.
4. Write ``DEV_WIN_BASE`` / ``MEM_WIN_BASE`` if the firmware expects them set, then raise
   ``ctrl_fetch_en_i``. The control core starts at ``boot_addr_i`` (``_start``).

The compute image is placed by the SoC in its own memory at the SoC address that the control
core's ``MEM_WIN_BASE`` maps to hart address 0x8000_0000.

Initialization sequence (control core)
--------------------------------------

===============================  ===========================  =========================
step                             registers                    driver
===============================  ===========================  =========================
wait for the TCM zero fill       ``TCM_INIT_STATUS``          ``idscp_tcm_init_wait``
read the configuration           ``ID``, ``CONFIG``           ``idscp_num_harts``
map the AXI4 windows             ``DEV_WIN_BASE``,            ``idscp_set_windows``
                                 ``MEM_WIN_BASE``
trap vector, interrupt enables   ``mtvec``, ``mie``,
and the access time-out          ``mtimeout`` (CSRs)
select the timebase              ``TIMEBASE_CTRL``
interrupt sources, context 0     ``PRIORITY``,                ``idscp_intc_source``,
                                 ``TRIGGER_LO/HI``,           ``idscp_intc_enable``,
                                 ``ENABLE_*``, ``THRESHOLD``  ``idscp_intc_threshold``
firmware-first causes and        ``IRQ_ENABLE``,              ``idscp_emu_irq``
correctable thresholds           ``CORR_THRESH``
start the watchdog               ``TIMEOUT``,                 ``idscp_wdt_start``
                                 ``SECOND_STAGE``,
                                 ``WINDOW``, ``CTRL``
start the scrubbers              ``SCRUB_CTRL``,
                                 ``CACHE_SCRUB_CTRL``
release the compute harts        ``HART_BOOT_PC``,            ``idscp_hart_release``
                                 ``HART_CTRL``
lock the subordinate's firewall  ``SUB_LOCK``
signal the SoC                   ``DOORBELL``                 ``idscp_doorbell``
===============================  ===========================  =========================

Interrupt flow
--------------

Every hart has machine external (cause 11, the interrupt controller's context), timer (7) and
software (3) interrupts; the control core also has the firmware-first interrupt (cause 16:
error management unit and watchdog), a compute hart the hand-over interrupt (cause 17: context
transfer queue). Causes: ``IDSCP_IRQ_CAUSE_*``.

External interrupt, on the hart of context *c* (0 the control core, 1 + *h* compute hart *h*):

1. The handler reads ``CLAIM`` of its own context (``idscp_intc_claim``). ``VALID`` 0 means
   nothing is pending above the threshold (another hart's claim or a level that dropped):
   return. Otherwise ``ID`` is the source, now in service: it stays pending but is not offered
   again until completed.
2. Service the device (the SoC's source).
3. Write the source number to ``CLAIM`` (``idscp_intc_complete``); a level source still high is
   offered again, an edge source only after a new edge.
4. Claim again before returning (several sources may be pending), then ``mret``.

Only the context's own hart can claim and complete; a claim returns the best eligible source
(highest priority, then lowest number) above ``THRESHOLD``. Timer: ``mtip`` while ``mtime >=
MTIMECMP`` of the context; write ``MTIMECMP`` (``idscp_intc_timer``, which writes the high half
to all ones first so that no spurious interrupt fires) to clear it. Software: ``MSIP`` of the
context (``idscp_intc_msip``); any hart may set another's.

Error-record handling
---------------------

The error management unit logs every event into a record bank and raises the firmware-first
interrupt for the causes enabled in ``IRQ_ENABLE`` (reset: uncorrectable and fatal).

1. Read ``IRQ_STATUS``; clear the bits being handled (write 1, ``idscp_emu_irq_ack``).
2. Read records while ``STATUS.VALID`` is not zero (``idscp_emu_next``): ``REC_SOURCE`` (source
   ``IDSCP_ERR_SRC_*``, severity ``IDSCP_ERR_SEV_*``), ``REC_ADDR_LO/HI``, ``REC_SYNDROME`` (an
   ECC syndrome, a way and bit, an AXI4 response, or one of ``IDSCP_ERR_SYN_*``), ``REC_HART``
   (requester kind and hart), ``REC_OVERFLOW`` (events of the same source lost meanwhile).
3. Act: a correctable TCM error has been corrected and, with the scrubber on, written back; an
   uncorrectable TCM or cache error poisoned one access (the hart took an access fault: restart
   the hart, see below); a register parity error stopped the hart (restart it); a watchdog hart
   time-out names the hart (restart it); a fatal record (watchdog first stage) also drives
   ``err_fatal_o``.
4. Free the bank (``REC_CLEAR``, ``idscp_emu_clear``). ``err_uncorrectable_o`` and
   ``err_fatal_o`` fall when no such record is held.
5. ``STATUS.OVERFLOW`` means events were not logged: clear it (write 1) and account for it.

Correctable counts per group: ``CORR_COUNT`` (write 0 to clear) with ``CORR_THRESH``; reaching
the threshold sets ``IRQ_STATUS.CORR_THR``. The control core's own voter disagreements are also
counted in ``mtmrerr`` (CSR 0x7C0) with its threshold ``mtmrthr``. Error injection for tests:
``INJ_CTRL`` of the array (``idscp_emu_inject``); the next write into the array takes the
flipped bit(s).

Hart restart and context hand-over
----------------------------------

Hold and release (``HART_CTRL``, ``HART_BOOT_PC``, ``HART_STATUS``):

* ``idscp_hart_release(h, pc)``: ``RST`` = 1, ``HART_BOOT_PC`` = pc, then ``RST`` = 0 with
  ``FETCH_EN`` = 1; waits for ``RUNNING``.
* ``idscp_hart_hold(h)``: a hart already in reset stays in reset (every write keeps ``RST``
  set). Otherwise ``QUIESCE`` = 1 with the fetch enable unchanged, wait for ``QUIESCED``, then
  ``RST`` = 1. If the hart does not quiesce in time it is put into reset all the same (the
  hart run controller cancels its outstanding TCM and AXI4 requests and drops their late
  responses by ID) and the time-out is returned.

Restart (the recovery path after an error or a watchdog time-out): write ``HART_RESTART_PC``,
then ``HART_CTRL.RESTART`` (with ``RESTART_HOLD`` to keep the hart in reset while a context is
prepared); ``HART_STATUS.STATE`` goes QUIESCE, RESET (cancel), then IDLE with the hart running
at the restart pc, or HELD. ``QUIESCE_TIMEOUT`` and ``CANCEL_TIMEOUT`` report a forced
sequence; ``RESTART_TIMEOUT`` bounds both phases. Driver: ``idscp_hart_restart(h, pc, hold)``,
``idscp_hart_restart_release(h)``.

Context hand-over (context transfer queue): ``CONFIG`` names the destination harts
(``HART_MASK``), the word count (1 to 32), broadcast (every destination reads all words) and
the delivery:

* software delivery: the control core pushes ``DATA`` words (``idscp_ctq_handover``; a push
  into a full queue is refused, the driver waits on ``STATUS.LEVEL``), or the source reader
  takes them from a TCM address (``SRC``, ``SRC_ADDR``; ``idscp_ctq_handover_tcm``). Each
  destination hart gets the hand-over interrupt (cause 17), reads ``HART_AVAIL`` and pops
  ``HART_POP`` (``idscp_ctq_avail``, ``idscp_ctq_pop``), then acknowledges ``HART_ACK``
  (``idscp_ctq_ack``);
* register loader (``LOAD``): the queue halts each destination hart through its debug port,
  writes the words into x1 to x31 and the last word into the resume pc, and resumes it; the
  usual pattern is a restart with ``RESTART_HOLD``, the hand-over, then the release.

``idscp_ctq_wait`` waits for ``STATUS.BUSY`` to clear and reports a source error
(``SRC_ERR``); ``ABORT`` (``idscp_ctq_abort``) empties the queue and drops pending hand-over
interrupts, also in the middle of a broadcast.

Watchdog service
----------------

The watchdog runs on ``clk_aon``; its counts are clk_aon cycles and a register access takes 12
to 17 clk_core cycles (the unit page, "Timing"). Start (``idscp_wdt_start``): ``TIMEOUT``,
``SECOND_STAGE``, ``WINDOW`` (with ``CTRL.WIN_EN``), ``CTRL.EN``, ``HART_EN``, ``RST_EN`` and
finally ``LOCK`` (``EN``, ``RST_EN`` and ``LOCK`` are set-only until the always-on reset).

* System stage: the control core kicks with ``KICK`` = ``IDSCP_WDT_KICK_KEY`` (0x4B49_434B), all
  four byte enables, through its private port only (``idscp_wdt_kick``); with the window on, a
  kick while ``COUNT`` is above ``WINDOW`` is early, refused and logged. On expiry
  ``STATUS.STAGE1`` is set, a fatal record is logged (``err_fatal_o``) and the firmware-first
  interrupt is raised; a second expiry with ``RST_EN`` requests the system reset.
* Per hart: compute hart *h* writes its own ``HEARTBEAT[h]`` (``idscp_wdt_heartbeat``), which
  reloads its counter and sets ``STATUS.BEAT[h]``. The control core reads ``STATUS``, kicks only
  when every monitored hart has beaten, clears the ``BEAT`` bits (write 1,
  ``idscp_wdt_clear``) and restarts a hart whose ``HART_TIMEOUT[h]`` is set (an uncorrectable
  ``ErrSrcWatchdog`` record names it). Slots past ``NumHarts`` answer every access with err.

Debug
-----

The debugger uses the APB port (``dbg_en_i`` high), not the peripheral region; the debug module
page describes the registers and their mapping to the RISC-V debug specification. What
firmware sees:

* a halted hart stops retiring; the control core's ``mcycle`` keeps counting;
* ``dcsr`` (abstract register 33) of the control core: ``ebreakm`` / ``ebreaku``
  (``IDSCP_DCSR_EBREAKM``, ``IDSCP_DCSR_EBREAKU``) make an EBREAK enter debug mode instead of
  trapping, ``step`` single-steps every resume, ``cause`` (``IDSCP_DCSR_CAUSE_SHIFT``) tells why
  the hart halted;
* the debugger reads and writes the ITCM and DTCM, the private window included, by system bus
  access; after writing code a compute hart runs from its cache, it invalidates the instruction
  cache (``ICACHE_CTRL``, ``idscp_icache_invalidate``);
* ``DBG_CTRL.NDMRESET`` resets the complex (the firmware restarts from ``boot_addr_i`` after a
  new zero fill; the watchdog keeps counting), with ``HALT_ON_RESET`` to halt harts before
  their first instruction;
* the halted and sleeping state of every hart is also on the SoC's status outputs.
