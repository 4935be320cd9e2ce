Test plan
=========

Cores and programs
------------------

This part covers the two cores' own testbenches (``dv/tb/ctrl_core``, ``dv/tb/cmp_core``), the
transaction-level reference model (``dv/model``), the test programs (``dv/tests/cases``), the
start-up code and driver (``sw/``), the random instruction-stream generator (``dv/gen``) and the
commit-stream comparison with QEMU (``dv/scripts/qemu_*.py``).

Trace format
~~~~~~~~~~~~

Every testbench that runs a program writes ``trace.log`` in its run folder: one line per
retirement record (``idscp_pkg::idscp_trace_t``), in retirement order, fields separated by one
space, hexadecimal values with exactly eight lower-case digits and no ``0x``::

   <core> <hartid> <pc> <insn> [x<rd>=<value>] [ld <addr>] [st <addr> <data>] [trap <cause> <tval>]

``core``
  ``ctrl`` for the control core, ``cmp`` for a compute hart.
``hartid``
  decimal ``mhartid``: 0 for the control core, 1 + *h* for compute hart *h*.
``pc``, ``insn``
  the instruction's address and encoding as fetched; a compressed instruction is written in
  the low 16 bits with the upper 16 bits zero (``00004515``).
``x<rd>=<value>``
  present when the instruction wrote a register other than ``x0``; ``rd`` is decimal
  (``x10=00000008``).
``ld <addr>``
  a load, LR or the read half of an AMO; ``addr`` is the byte address.
``st <addr> <data>``
  a store, a successful SC or an AMO; ``data`` is the store data aligned to bit 0 and masked
  to the access size (a ``sb`` of ``0x12345678`` writes ``00000078``); for an AMO it is the
  rs2 operand, not the value the AMO writes. A failed SC has neither ``ld`` nor ``st``.
``trap <cause> <tval>``
  the record is a trap: the instruction at ``pc`` did not commit (exception) or was not
  started (interrupt, ``cause`` bit 31 set). ``cause`` and ``tval`` are the values written to
  ``mcause`` and ``mtval``. A trap line carries no ``x``, ``ld`` or ``st`` field.

Both cores' testbenches and the top-level testbench write the same format, so that one script
(``dv/scripts/qemu_compare.py``) compares any of them with QEMU's commit stream. A compressed
instruction's ``insn`` field on a trap record is the fetched halfword; an instruction access
fault has no fetched instruction: the model and QEMU write ``insn`` as ``00000000``, a DUT
may write what it fetched, and the comparison ignores the field on such records and on
interrupts.

Example::

   ctrl 0 00000000 00004515 x10=00000005
   ctrl 0 00000004 00100297 x5=00100004
   ctrl 0 0000000e 0062a023 st 00100000 00000001
   cmp 1 80000010 0000a503 trap 00000005 00100000

Programs and start-up code
~~~~~~~~~~~~~~~~~~~~~~~~~~

``make -C sw progs`` builds every ``dv/tests/cases/<name>.S`` or ``.c`` into
``build/sw/<name>.elf`` and ``.hex`` (``objcopy -O verilog``), with the flags chosen by the
prefix (``ctrl_``: ``rv32emc``/``ilp32e``; ``cmp_``: ``rv32imac``/``ilp32``; ``top_<n>_ctrl`` and
``top_<n>_cmp``: one image each), then writes the random programs of ``dv/gen/gen_rand.py``
(seeds 1-3) into ``build/gen`` and builds them the same way. One image serves both
configurations:

* control core (``sw/link/ctrl.ld``): code and read-only data in the ITCM from ``0x0``
  (at most 4 KB), tohost at ``0x0010_0000``, data, bss and stack in the 1 KB private window,
  section ``.shared`` above it (3 KB, not private in bringup-min);
* compute harts (``sw/link/cmp.ld``): code from ``0x8000_0000``, tohost at ``0x8001_0000``,
  data and bss after it, a 4 KB stack per hart below ``0x8004_0000``.

``sw/crt/crt0.S`` sets gp, a default trap vector (an unexpected trap fails with code
``0x400 + mcause``), sp and tp (hart index, computed without a branch so that compute hart 0
and QEMU's hart run the same instructions), clears bss (compute harts 1-3 wait for hart 0) and
calls ``main``. End of test: ``(code << 1) | 1`` is written to the 8-byte tohost (low word,
then high word), then the hart waits in WFI; code 0 passes. ``sw/lib/idscp_test.h`` gives the
assembly checks (``TEST_NUM``, ``CHECK``, ``CHECK_REG``, ``PASS``), ``SCRATCH`` (a 256-byte area
per hart, so that harts running one program share no data), ``PMP_ALLOW_ALL``,
``DTCM_SHARED`` and the fixed addresses shared with the testbenches. Expected values come from
the program's own arithmetic on independent paths, from constants worked out by hand from the
specification, or from Python (``zlib.crc32`` for CRC32, a replica of the ``ctrl_tmr`` loop);
the model and QEMU check every retirement besides.

Reference model
~~~~~~~~~~~~~~~

``dv/model/idscp_model_pkg.sv`` (one class per ``.svh`` file) is written from
:doc:`architecture`, :doc:`units/ctrl`, :doc:`units/cmp_pipeline`, :doc:`units/lsu`, the
shared packages and the RISC-V specifications, never from the RTL:

* ``idscp_model_mem``: sparse byte image, region decode (``idscp_pkg::decode_region`` with the
  configured TCM sizes), private window, ECC semantics (a poisoned TCM word faults every read
  and every partial write until a whole-word write; ITCM words are 64-bit, DTCM words 32-bit;
  a poisoned memory-window word, a data-cache double-bit error, faults one read and is then
  clean), AXI4 error words, the ``objcopy -O verilog`` loader.
* ``idscp_model_rvc``: RV32C expansion with every reserved encoding.
* ``idscp_model_pmp``: four entries, OFF/TOR/NA4/NAPOT, lock, partial-match failure.
* ``idscp_model_hart``: the instruction-set model (RV32I/E, M, C, A, Zicsr, Zifencei), M and U
  modes, the CSRs, trap entry and MRET, exception priorities, interrupt legality
  (``interrupt()``: enabled in ``mie``, pending in the lines the testbench passes, and
  ``mstatus.MIE`` or user mode).
* ``idscp_model_ctrl`` and ``idscp_model_cmp``: the two cores' memory rules and CSR sets
  (control core: PMP, ``mtmrerr``, WFI illegal in U, precise AXI4 write errors; compute hart:
  firewall, AMO/LR/SC regions, no ``mcountinhibit``/``mstatush``, imprecise AXI4 write errors).
* ``idscp_model_retire``: record comparison and the trace line.
* ``idscp_model_complex``: one control-core and ``NumHarts`` compute-hart models over one image;
  a store clears other harts' reservations.

Values the model cannot know are taken from the DUT record and counted as flagged: ``mcycle``,
``mcycleh``, ``minstret``, ``minstreth``, ``mip``, ``mtmrerr``, loads and LR/AMO results from
the peripheral region and the device window, and the access faults of those accesses.

QEMU comparison
~~~~~~~~~~~~~~~

QEMU stands in for Spike (not served by any package registry here). ``qemu_trace.py`` runs a
program on ``qemu-system-riscv32`` with ``-d in_asm,cpu,nochain,int`` and one instruction per
translation block and derives the commit stream; ``qemu_compare.py`` compares it with a
``trace.log`` record by record. Compute programs run on the ``spike`` machine (HTIF ends QEMU);
control-core programs on the ``none`` machine with 2 MB of RAM from address 0, because the
spike machine has no memory at the TCM addresses (the script stops QEMU after the tohost
write). CPUs: ``rv32e,m,c,u,zicsr,zifencei,pmp`` and ``rv32i,m,a,c,u,zicsr,zifencei``
(priv 1.12). Values QEMU cannot match are accepted and followed through the registers they
feed (the list is in the script's header: counters, ``mip``, identification CSRs,
``mhartid``, ``mtmrerr``, peripheral and device loads). Differences between QEMU and the
specification that keep a program out of the comparison: QEMU does not check the RV32E
register limit (``ctrl_rve``), performs misaligned accesses in RAM and keeps ``mepc`` bit 0
(``*_misaligned``), implements more ``mie`` bits, and has no firewall, testbench devices,
poison or bus errors.

Core testbenches
~~~~~~~~~~~~~~~~

``tb_ctrl_core`` and ``tb_cmp_core`` (``Config`` parameter) load the program into their own
memory and into the model, compare every retirement (``core_scoreboard``) and pass on tohost
= 1 from every running hart with no mismatch. Mechanisms:

* ports not ready in a random ``+stall`` percent of cycles (default 25); AXI4 and register-port
  latencies 1-6 and 1-3 cycles (control core);
* instruction-cache model: cold lines and a random ``+ic_miss`` percent (default 5) answer
  ``hit = 0``; further fetches of that hart miss until ``ic_wake``, which comes 2-12 cycles
  later and never in the cycle of a miss response;
* load-store model: a random ``+lsu_replay`` percent (default 10) answers ``replay`` with
  ``lsu_wake`` 1-8 cycles later; device and peripheral accesses are performed once at the
  first issue and answered from the held result at the re-issue;
* ``+poison=<hex>,...`` and ``+axierr=<hex>,...`` mark words in both memories;
* interrupt register at ``0x0200_7000`` (+ 4 * hart on the compute core): bits 3:0 meip, mtip,
  msip, ferr/handover, bits 15:8 a delay in cycles; the scoreboard checks each interrupt
  record against the lines of the last four cycles (the cores register their lines);
* ``+test=ctrl_tmr_inject``: three register-file copies (``gen_gpr[n].u_gpr_q.copy_x_q``) are
  forced to an inverted bit for one cycle; the test needs every record to match, three voter
  events (``err_o``, ``tmr_mismatch_o``) and ``mtmrerr`` read back as at least 3;
* ``+test=cmp_rf_parity``: the parity bit of hart 0's x10 (``gen_rf[0].u_regfile.mem_q[10]``)
  is inverted after the program wrote it; the test needs one ``ErrSrcRegfile`` event naming
  hart 0 and x10, no further retirement of hart 0, hart 0 reporting halted, and the other
  harts passing;
* a cycle watchdog (``+max_cycles``, default 2,000,000).

Features and tests
~~~~~~~~~~~~~~~~~~

Every program runs in both configurations; ``Q`` marks a QEMU comparison in the core
testbench, ``M`` a model-only run against QEMU in ``dv/tb/model``.

=====================================  ================================================  ==========================
feature                                cover points                                      tests
=====================================  ================================================  ==========================
ALU, LUI, AUIPC                        every R/I operation, x0 destination, overflow     ctrl_alu, cmp_alu (Q, M)
shifts                                 amounts 0, 1, 31, > 31 by register                ctrl_shift, cmp_shift (Q, M)
branches                               six conditions taken/not, back and forward,       ctrl_branch, cmp_branch,
                                       signed/unsigned bounds; data-dependent patterns   cmp_branchy (Q, M)
jumps                                  JAL, JALR bit 0, rd = rs1, C.J/JAL/JR/JALR,       ctrl_jump, cmp_jump (Q, M)
                                       calls and returns; recursion beyond the RAS       cmp_branchy
loads and stores                       every size and sign, byte lanes, ITCM reads and   ctrl_ldst, cmp_ldst (Q, M)
                                       control-core ITCM writes, load-use
M extension                            all eight, divide by zero, overflow, chains       ctrl_mul, cmp_mul (Q, M)
C extension                            every RV32C integer instruction                   ctrl_rvc, cmp_rvc (Q, M)
A extension                            nine AMOs, aq/rl, LR/SC success and failure,      cmp_amo (Q, M),
                                       memory window and DTCM                            cmp_amo_tcm
CSRs                                   each CSR read/write/set/clear, WARL fields,       ctrl_csr, cmp_csr (Q, M),
                                       read-only and unimplemented CSRs                  ctrl_misaligned, ctrl_illegal
exceptions                             causes 1, 2, 3, 4, 5, 6, 7, 8, 11 with mtval and  ctrl_trap, cmp_trap (Q, M),
                                       mepc; MRET to U and M                             ctrl/cmp_misaligned
illegal encodings                      reserved/FP/RV64 compressed, funct fields, CSR    ctrl_illegal, cmp_illegal
                                       rules, U-mode MRET and CSRs                       (Q, M)
RV32E limit                            x16-x31 in every format and in C forms            ctrl_rve
PMP                                    NA4, TOR, NAPOT, OFF, priority, no match in U,    ctrl_pmp (Q, M)
                                       execute-only, lock in M, locked writes ignored
interrupts and WFI                     MSI, MTI, MEI, local (16/17), direct/vectored,    ctrl_irq, cmp_irq
                                       WFI with MIE = 0, mie masking, U-mode
ECC poison                             DTCM/ITCM load, partial store, full-store clear,  ctrl_ecc
                                       poisoned fetch; fetch outside the ITCM
AXI4 paths                             memory and device windows, every size, SLVERR     ctrl_axi, cmp_axi
                                       on load and store (precise on the control core,
                                       imprecise for compute stores)
firewall and map (compute)             ITCM write, private window, AMO regions, fetch    cmp_firewall
                                       from DTCM/device, unmapped
hazards                                ALU/load/mul/div/CSR/link forwarding, younger     cmp_hazard (Q, M),
                                       write wins, store data forwarding                 cmp_hazard_no_replay
division with flushes                  divide after taken branch/jump/trap, before a     cmp_divflush (Q, M),
                                       mispredict, overwritten result, shared divider    cmp_divflush_stress
multithreading                         all harts on one program, stalls, misses and      every compute test,
                                       replays at high rates                             cmp_rand_1_stress
TMR voting                             upset in one copy: no result change, counted      ctrl_tmr_inject, ctrl_tmr
register-file parity                   stop before commit, event contents, halted        cmp_rf_parity,
                                                                                         cmp_rf_parity_clean
CRC32 (reference paper, V.C)           256-entry table, expected from zlib               ctrl_crc32, cmp_crc32,
                                                                                         cmp_crc32_one_hart (Q, M)
streaming loads                        eight independent loads per iteration, 16 KB      cmp_stream (Q, M)
random streams                         dv/gen seeds 1-3 per core, traps, loops           ctrl/cmp_rand_1-3 (Q, M)
=====================================  ================================================  ==========================

Not covered here: debug (halt, resume, step, abstract access), hart reset and quiesce through
``hart_ctrl``, instruction-cache ``err`` from bus errors, compute-hart device-window faults,
and cross-hart data exchange (the model steps harts in retirement order, which is exact only
for harts that share no data while running). The bandwidth and IPC figures are measured by the
top-level benchmarks; ``cmp_stream`` and ``cmp_crc32`` are their kernels.

Top level
---------

The top-level testbench (``dv/tb/top``, module ``tb_top``) runs whole-complex programs on
``idscp_top`` in both shipped configurations. Its tests are listed in ``dv/tb/top/tests.list``.

Testbench
~~~~~~~~~

* ``clk_core`` at 400 MHz and ``clk_aon`` at 100 MHz with a random phase; ``rst_aon_ni`` is
  released first and ``rst_core_ni`` some cycles later.
* ``m_axi``: the AXI4 memory agent (``dv/env``), a sparse memory preloaded with the compute
  image at its SoC addresses (``+mem_win_base``, default ``0x10_8000_0000``: the mapping the
  programs program into ``MEM_WIN_BASE``). Read and write latency ``+axi_lat`` (default 3
  cycles, 20 with ``+bench``); random ready/valid back-pressure on every channel with
  probability ``+axi_bp`` percent (default 80, 100 = none with ``+bench``); responses out of
  order across IDs.
* ``s_axi``: the AXI4 requester agent boot-loads the TCM part of the control image (addresses
  below ``0x8000_0000``) while ``ctrl_fetch_en_i`` is low. The image is padded with zero bytes
  to whole, aligned 8-byte words, so that every beat has full strobes and the subordinate can
  combine beat pairs into whole 64-bit ITCM words; bursts are INCR, 32-bit beats, at most 16
  beats, never crossing 4 KB, four IDs. The TCMs accept nothing until their initialization
  sweep is done; the testbench waits for every write response, reads every burst back and
  compares it, then raises ``ctrl_fetch_en_i``.
* Read-only hierarchical probes of ``u_ctrl.trace_o`` and ``u_cmp.trace_o`` /
  ``trace_hart_o`` (testbench only) write ``trace.log`` in the format of `Trace format`_ and
  drive the console, the end of test, the benchmark markers and the mailbox checks below.
* Cycle watchdog (``+max_cycles``, default 3,000,000 core cycles). The verdict is one line
  ``TEST PASSED`` or ``TEST FAILED: <reason>``.

Conventions (``dv/tests/cases/top_common.h``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* **Images.** A ``top_<name>`` program is two images: ``top_<name>_ctrl.c`` for the control
  core (rv32emc/ilp32e, ``sw/link/ctrl.ld``: ITCM and DTCM) and ``top_<name>_cmp.c`` for the
  compute harts (rv32imac/ilp32, ``sw/link/cmp.ld``: memory window from ``0x8000_0000``),
  built by ``make -C sw progs`` to ``build/sw/top_<name>_ctrl.hex`` and
  ``build/sw/top_<name>_cmp.hex``. The testbench takes them as ``+hex_ctrl=`` (or ``+hex=``)
  and ``+hex_cmp=``, paths relative to the repository root (looked up from the run folder).
* **End of test.** The control core's ``tohost`` (``sw/crt/crt0.S``, fixed at
  ``0x0010_0000`` by ``sw/link/ctrl.ld``) receives ``(code << 1) | 1`` when ``main`` returns;
  the testbench ends at the first such store seen in the control core's trace. Code 0 passes;
  the other codes are the ``TOP_ERR_*`` values of ``top_common.h`` (1 identification, 2
  configuration, 3 window read-back, 4 hart run controller, 5 argument block, 6 a hart did not
  report, 7 wrong result, 8 DTCM read-back, 9 the control core's own CRC32), or
  ``0x400 + mcause`` for an unexpected trap. A store of an odd value to the compute image's
  ``tohost`` (``0x8001_0000``: a compute hart took an unexpected trap and left through
  ``test_exit``) ends the test as failed.
* **Console.** A byte store of the control core to ``TOP_CONSOLE`` (``0x4000_0000``, device
  window) is one character; a newline prints the line as ``CONSOLE: <line>``.
* **AXI windows.** The programs map the memory window to SoC ``0x10_8000_0000``
  (``MEM_WIN_BASE`` = 0x21) and the device window to ``0x10_4000_0000`` (``DEV_WIN_BASE`` =
  0x41) and read both back before any compute hart runs.
* **Argument block.** The control core writes ``struct top_args`` (mailbox address, hart
  count, length, magic) at ``0x8004_0000`` through its uncached AXI4 path (each store waits
  for its write response) and reads it back; the harts read it through the data cache.
* **Mailboxes.** One 16-byte ``struct top_mbox`` per hart from the first DTCM byte outside
  the control core's private window (``0x0010_8000`` in server-main, ``0x0010_0400`` in
  bringup-min): the hart writes ``result`` and then ``done = 0x600D0000 | hart``; the control
  core polls ``done``.
* **Benchmark markers.** Hart *h* stores 1 / 2 to ``0x8004_0100 + 4 h`` around its measured
  CRC32 passes and 3 / 4 around its streaming loop.

Tests
~~~~~

``top_boot`` (both configurations)
  Boot only, no compute image: the control core checks ``SYSCTRL_ID``, that ``SYSCTRL_CONFIG``
  describes a shipped configuration, the reset values of every hart's ``HART_CTRL`` and
  ``HART_BOOT_PC``, the window registers (reset, then written and read back), word, byte and
  half-word stores to DTCM words in the private window, at the first shared word and at the
  last DTCM word, and a table-driven CRC32 of the common 512-byte message against
  ``CRC_EXPECTED`` (``sw/lib/gen_crc32_expected.py``, Python ``zlib``).
``top_demo`` (both configurations; the ``make run`` demonstration)
  The control core probes the configuration, sets the windows, writes the argument block,
  writes hart 0's ``HART_BOOT_PC`` and releases it (``HART_CTRL``: ``RST`` = 0,
  ``FETCH_EN`` = 1). Hart 0 builds a 256-entry CRC32 table and a 512-byte buffer (byte *i* =
  (7 *i* + 3) mod 256) on its stack, runs one warm-up pass and two measured passes, from the
  instruction and data caches (code and data in the memory window), writes the result to its
  mailbox and waits. The control core compares it with ``TOP_CRC_EXPECTED_0``, computed at
  build time by ``dv/tests/cases/top_expected.py`` with Python's ``zlib.crc32`` (0x0f498b0e),
  prints the result and ends.
``top_crc4`` (both configurations)
  As ``top_demo`` with every hart of the configuration released; hart *h* uses byte *i* =
  (7 *i* + 3 + *h*) mod 256, and each result is checked against ``TOP_CRC_EXPECTED_<h>``.
``top_stream`` (both configurations)
  Every hart sums the 32-bit words of its own 64 KB region from ``0x8010_0000 + h * 68 KB``
  (four times the server-main data cache; 4 KB apart beyond their size so that harts
  streaming in step do not fall into the same cache sets; never written, so the memory agent
  returns its address-derived background pattern) and writes the sum to its mailbox. The testbench
  takes each sum from the hart's mailbox store in the trace and compares it with the sum it
  computes from its own memory model.
``top_bench_ipc1``, ``top_bench_ipc4``, ``top_stream_bench`` (server-main, ``+bench``)
  ``top_demo``, ``top_crc4`` and ``top_stream`` at 20-cycle AXI4 latency without
  back-pressure, with the benchmark lines below. A wrong result fails these tests; a missed
  target does not (it is reported in the log).

Benchmarks
~~~~~~~~~~

All figures are counted by the testbench in ``clk_core`` cycles, one line each:
``BENCH <name> <value> target <target>``.

``crc32_ipc_1hart`` (target 0.55)
  Committed instructions (retirement records that are not traps) of the one hart strictly
  between its CRC32 begin and end markers, divided by the cycles from the first of those
  retirements to the last. The window holds the two measured passes over the buffer (after
  the warm-up pass, so code, table and buffer come from the caches) and the few call and
  compare instructions between them.
``crc32_ipc_4hart`` (target 0.85)
  Committed instructions of all harts strictly between the last hart's begin marker and the
  first hart's end marker, divided by the cycles strictly between those two markers: the
  interval in which every hart is in its measured passes.
``stream_bytes_per_cycle`` (target 4)
  Bytes of AXI4 read data accepted by the design (``RVALID`` and ``RREADY``, 8 bytes per beat)
  on IDs of the data-cache refill class (ID bits 5:3 = 2), strictly between the last hart's
  streaming begin marker and the first hart's streaming end marker, divided by the cycles
  strictly between those markers.

What ran
~~~~~~~~

On 2026-12-18, each test built with the runner's Verilator command (``--binary --timing --assert``,
``--x-assign unique --x-initial unique``, ``+verilator+rand+reset+2``, the runner's fixed seed per
test) and run from a folder under ``build/``: all eleven lines of ``dv/tb/top/tests.list`` passed in
both configurations. A deliberately wrong ``+mem_win_base`` made ``top_demo`` fail (watchdog), as it
should. ``make test`` runs the same lines through the runner (``python3 dv/run_tests.py --tb top``).
Figures measured by the three benchmark tests that ``make bench`` runs (``python3 dv/run_tests.py
--tb top --test bench``), here built and run with the runner's command as above (server-main,
20-cycle latency, no back-pressure):

==========================  ========  ======  ==============================================
figure                      measured  target  counts
==========================  ========  ======  ==============================================
``crc32_ipc_1hart``         0.712     0.55    10,268 instructions in 14,422 cycles
``crc32_ipc_4hart``         1.000     0.85    40,971 instructions in 40,973 cycles
``stream_bytes_per_cycle``  1.939     4       286,848 refill bytes in 147,963 cycles (missed)
==========================  ========  ======  ==============================================

In the streaming run the data cache issued 8,974 refill requests for 8,202 distinct lines
(about one line in ten fetched twice); the streaming target is missed. The figures move
while the load-store unit is being finished (an earlier run of the same test gave 2.126).
Not run: a comparison of the top-level trace with QEMU (the top-level programs use the
complex's registers, which QEMU's spike machine does not have).

SEU campaign
~~~~~~~~~~~~

The campaign applies the time-frame span method of "A RISC-V Fault-Tolerant Soft-Processor Based
on Full/Partial Heterogeneous Dual-Core Protection" (section V.B) to the CRC32 program pair
``top_seu`` (``dv/tests/cases/top_seu_*.c``): the control core computes the bitwise CRC32 of one
buffer while every compute hart computes the table-driven CRC32 of its own; each result is
checked by the control core against Python's ``zlib`` value and the run ends through tohost.

* Injection (``dv/tb/top/tb_top_seu.svh``): ``+seu_target=<i> +seu_bit=<b> +seu_cycle=<c>``
  captures register *i* after the rising edge of cycle *c*, forces it with bit *b* inverted and
  releases it at the falling edge; the register keeps the upset until its next rising edge
  (checked just before that edge: "upset held for one cycle", otherwise the test fails).
* Targets (``dv/tb/top/seu_targets.tsv`` and ``tb_top_seu_targets.svh``, generated by
  ``util/gen_seu_targets.py`` from Yosys netlists after ``proc``, ``make seu-targets``): for the
  control core the three copies of every ``idscp_tmr_reg`` inside ``u_ctrl`` (6,807 bits); for
  the compute core every flip-flop register of ``idscp_cmp_core`` (3,917 bits in bringup-min;
  arrays kept as memories, such as the register files, are protected arrays and not flop
  targets).
* Run (``make seu``, ``dv/scripts/seu_campaign.py``, bringup-min): one golden run gives the
  program's run time from fetch enable to tohost, split into m = 10 uniform frames. With a fixed
  seed, 50 control-core and 130 compute-core (bit, cycle) pairs are drawn per frame (the bit
  uniformly over the core's flop bits, the cycle uniformly inside the frame): 1,800 runs, one
  injection per sampled bit and frame, about 3 h on 8 idle cores at the measured 45 s a run
  (the script prints its projection from the golden run and warns past 4 h). All
  bits times all frames (107,240 runs) do not fit. A run fails on a wrong CRC32, a bad tohost
  code, an assertion or the watchdog (twice the golden run time: a hang). P_FAIL is the
  failing fraction of the sampled pairs (the sample estimate of the sum over bits of
  m_F(j) / (m NFF)), printed with the sample size and the Wilson 95 % interval. A control-core
  failure fails the campaign.
* Compute-core P_FAIL is reported before watchdog recovery: ``top_seu`` has no restart
  firmware, so a run that needs a hart restart counts as failed. The figure after recovery
  (firmware restarting a hung hart, as ``top_rst_wdt`` does) is not measured.
* Protected arrays: ``+seu_tcm_cycle=<c>`` inverts one stored bit of the ITCM word holding the
  control core's last retired instruction (the ``mem_q`` array of the RAM model); the test
  fails unless a new error-management record follows.
* ``make test`` runs ``dv/tb/top/tests_seu.list``: five control-core upsets (copies A, B and C
  of the fetch PC, a general-purpose register, an execute-stage operand, a memory-stage
  instruction register and, in server-main, the fetch address, in frames 0, 3, 5, 8 and 1),
  each of which must pass with unchanged results, two ITCM upsets that must be logged, and one
  compute-core upset (hart 0's fetch PC, ``+seu_outcome_only``) whose outcome is printed as
  an "SEU outcome" line.

What ran (2026-12-19, bringup-min, on a shared machine): the six lines of ``tests_seu.list``
passed (the compute-core line reports a wrong hart result, control-core exit code 7; the same
line without ``+seu_outcome_only`` fails, as it should). The full campaign was not run; a
reduced one (``seu_campaign.py --ctrl-per-frame 1 --cmp-per-frame 2``, 30 runs, 62 s a run)
gave control core 0 failures in 10 (P_FAIL 0, interval [0, 0.28]) and compute core 2 wrong
results in 20 (P_FAIL 0.10, interval [0.03, 0.30]). At 62 s a run the full 1,800 runs take
about 3.9 h on 8 cores.

Environment and units
---------------------

This part covers the verification environment (``dv/env``), the unit testbenches of the
common cells, the SECDED codes, the TCM subsystem, the AXI4 subordinate and the load-store unit
with the AXI4 manager (``dv/tb/<unit>``), and the test runner (``dv/run_tests.py``). Every
expected value comes from a reference model or an independent implementation written from the
unit pages under ``units/`` and from :doc:`architecture`; no test reads the design's internal
state to predict a result. The only hierarchical accesses into the design are the fault
injections the pages name: the copies ``copy_a_q``/``copy_b_q``/``copy_c_q`` of
``idscp_tmr_reg`` (forced for one cycle) and the ``mem_q`` array of the ``idscp_ram_1p`` model
inside each TCM bank (``u_itcm.u_ram``, ``gen_dtcm_bank[b].u_bank.u_ram``), whose stored code
words get bits flipped.

Environment (``dv/env``)
~~~~~~~~~~~~~~~~~~~~~~~~

``idscp_dv_pkg`` holds small base classes of our own, one class per file: transaction,
sequence, driver, monitor, agent, scoreboard, environment and test, and a static report class
through which every checker reports (one line per error, ``DV ERROR @<time> <who>: <msg>``).
A test ends with one verdict line, ``TEST PASSED`` or ``TEST FAILED: <first error>``; a test
that checked nothing fails. There is no factory, no phasing and no configuration database:
a testbench builds its objects with ``new()``, connects mailboxes and starts the agents.
``idscp_dv_watchdog`` (``+max_cycles``) ends every testbench that hangs with ``TEST FAILED``.

Randomization follows the simulator's limits: ``randomize()`` is called once per transaction,
on scalars only, and payload arrays are sized and filled in ``post_randomize()``; no per-cycle
code calls it (per-cycle choices use ``$urandom``). All runs use fixed seeds.

=========================  =====================================================================
component                  function
=========================  =====================================================================
``idscp_axi_if``           AXI4 channels at the widest port widths; ``idscp_axi_mgr_conn`` and
                           ``idscp_axi_sub_conn`` connect the design's struct ports. Concurrent
                           assertions: valid held until ready, payload stable, known valids and
                           payloads, and the burst rules (reserved type, size above the bus,
                           WRAP length and alignment, FIXED length, INCR across 4 KB); the
                           burst rules are switched off by tests that send malformed requests
AXI4 memory agent          responder for the design's 64-bit manager port: sparse memory whose
(``idscp_axi_mem_*``)      untouched bytes read as an address-derived background pattern,
                           read and write latency (``read_latency``/``write_latency``), random
                           ready and response gaps on every channel, responses in order per ID
                           and in random order across IDs, SLVERR/DECERR by address range
                           (whole burst) and per-beat data errors (the beat's data inverted and
                           SLVERR), outstanding limit; checks WLAST placement and that write
                           strobes stay inside each beat's lanes
AXI4 requester agent       manager for the design's 32-bit subordinate port: single beats and
(``idscp_axi_req_*``)      bursts of every type and size with strobes, up to
                           ``max_outstanding`` in flight with several IDs, random valid gaps and
                           ready back-pressure, an address hazard check (overlapping
                           transactions, one of them a write, are never in flight together),
                           malformed requests sent as given; reset under traffic ends open
                           transactions as aborted; ``idscp_axi_boot_seq`` loads a program hex
                           (``objcopy -O verilog``) as INCR bursts and can read it back
``idscp_axi_monitor``      passive, on either port: rebuilds transactions, checks the
                           subordinate's side (B/R for an ID with nothing outstanding, B before
                           the data, RLAST), publishes them and samples ``idscp_axi_cov``
APB agent                  APB4 requester driver (setup and access phases, wait states,
(``idscp_apb_*``)          PSLVERR), monitor, random sequence; ``idscp_apb_if`` asserts the APB
                           transfer rules
Interrupt agent            level sources (held until the source's acknowledgement) and edge
(``idscp_irq_*``)          sources (pulses of 1 to 3 cycles) with random delays, one at a time
                           per source, monitor of rising edges and acknowledgements
``idscp_mem_scoreboard``   AXI4 traffic against a reference memory: every response against a
                           response model (``idscp_axi_resp_model``, extended per testbench),
                           every read byte the reference knows against it; writes answered
                           with an error or cut by reset make their bytes unknown
``idscp_err_scoreboard``   every ``idscp_err_event_t`` must match an expected entry (source,
                           severity, address under a mask, optionally requester and syndrome)
                           or a source allowed to report freely; every expected entry must be
                           seen by its deadline
``idscp_secded_model``     the SECDED codes from their parity-check tables and the decode rules
                           of :doc:`units/common` (syndrome zero, a data column, a unit vector,
                           anything else uncorrectable)
=========================  =====================================================================

Coverage
~~~~~~~~

Covergroups use plain coverpoints and crosses only and are read from each run's
``coverage.dat`` (``--coverage-user``), never through ``get_coverage()``;
``dv/run_tests.py --coverage`` merges the bins of the tests that ran.

======================  ======================================================================
covergroup              cover points
======================  ======================================================================
``cg_axi_txn``          direction, burst type (FIXED, INCR, WRAP), length class (1, 2-4, 5-8,
                        9-16, more), size (1, 2, 4, 8 bytes), response (OKAY, SLVERR, DECERR);
                        crosses direction x burst, direction x response, direction x size
``cg_axi_stall``        back-pressure seen on each channel (AW, W, B, AR, R)
``cg_axi_outstanding``  transactions outstanding at an address handshake (1, 2-3, 4-7, 8+)
``cg_err_event``        error source (ITCM, DTCM, D-cache data and tag, firewall, bus read and
                        write, subordinate, scrubber) x severity (correctable, uncorrectable)
``cg_tcm_conflict``     memory (ITCM, DTCM bank 0, bank 1) x winning port, memory x number of
                        ports requesting it in one cycle (2, 3, 4-5)
``cg_tcm_starve``       a compute port granted over a requesting control-core or subordinate
                        port (anti-starvation)
======================  ======================================================================

Runner (``dv/run_tests.py``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The runner implements the test registration contract of the project: it reads every
``dv/tb/<tb>/tests.list``, builds each testbench once per configuration named there (Verilator
``--binary --timing --assert --x-assign unique --x-initial unique --coverage-user``, ``-j`` the
number of processors, ``-GConfig=N``, into ``build/test/<tb>-<config>/obj``; the testbench's
own waivers, each with its reason, are in its ``tb.f``), runs each line in its own folder
``build/test/<tb>-<config>/<test>/`` with a seed fixed per test name and
``+verilator+rand+reset+2``, builds the programs first (``make -C sw progs``) when a line has
``prog=``, and runs ``dv/scripts/qemu_compare.py`` after a passing ``qemu`` line. A test passes
on exit code 0 with ``TEST PASSED`` and no ``ASSERT FAILED`` or ``%Error`` in its log. A failing
test named in the "Known failing tests" section of :doc:`known-issues` is reported as a known
failure and does not fail the run; a testbench that does not build fails all its tests. The
last line is ``N passed, N failed``. Options: ``--tb <name>`` (repeatable), ``--test <text>``,
``--jobs N`` (builds and tests in parallel), ``--coverage``.

Agent self-tests (``dv/tb/agents``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``axi_loopback``, ``axi_loopback_narrow``
  The requester agent drives 400 random legal bursts (eight IDs, up to eight outstanding, 64-
  and 32-bit data) into the memory agent on the same interface, both with back-pressure, the
  memory reordering across IDs and answering DECERR in one range and per-beat SLVERR in
  another. The memory scoreboard checks every response and read byte; at the end its reference
  memory equals the agent's storage byte for byte.
``apb_selftest``
  300 random APB reads and writes with strobes against a trivial completer (16 registers,
  random wait states, PSLVERR above 0x3C); reads against a register model, PSLVERR against the
  map, the monitor's count against the driver's.
``irq_selftest``
  150 random interrupts on 64 sources (random level/edge split) against a trivial servicer:
  every raise seen once by the monitor and claimed once, every source low at the end.

SECDED and TMR register (``dv/tb/secded``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``secded_39_32``, ``secded_72_64``
  The tables are checked against the specified column properties (distinct, odd weight, not a
  unit vector, consistent with the masks). For 2,000 data words (all-zero, all-one, two
  alternating patterns, then random): the encoder against ``idscp_secded_model``; the clean
  word; every single-bit error of the code word (data and check bits): corrected data,
  ``err_single_o``, no ``err_double_o``, the model's syndrome; every double-bit error of the
  first 40 (39,32) / 20 (72,64) words and 64 random double errors of every other word:
  ``err_double_o``, never ``err_single_o``, the model's syndrome.
``tmr_reg``
  300 upsets: random loads against a plain register model; one copy, chosen at random, forced
  to a different value between two edges: ``q_o`` keeps the model value and ``mismatch_o`` is
  high; after the next edge all three copies hold the model value (scrubbed, with or without
  ``en_i``) and ``mismatch_o`` is low.

Common cells (``dv/tb/cells``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``fifo``
  Three FIFOs (16 x 4 registered, 8 x 3 fall-through, 8 x 1 registered) for 20,000 cycles of
  random pushes (held until accepted), random pop back-pressure with phases of different
  rates, and flushes, against a queue model: ``pop_valid_o``, ``pop_data_o``, ``push_ready_o``
  and ``count_o`` in every cycle.
``arb``
  Round-robin arbiter (five requesters) against a model of the specified rotation under random
  requests and ``advance_i``, one-hot and grant-to-requester checks, and a fairness phase (all
  requesting, every index granted exactly 100 times in 500 advanced grants); fixed-priority
  arbiter (six requesters): lowest requesting index.
``cdc``, ``cdc_fast_dst``
  Pulse synchronizer and four-phase handshake between two unrelated clocks (2.5 ns source and
  10 ns destination with a random phase, and 10 ns source with 2.7 ns destination): 400 pulses
  spaced at least three destination cycles, each seen once, one destination cycle wide, within
  four destination edges; 400 random values with random source gaps and destination ready,
  each received once, in order.
``rst_sync``
  200 resets asserted and released at random times: the output falls at once, is still low
  after the first edge after the release and high after the second; in test mode it follows
  the input.

TCM subsystem (``dv/tb/tcm``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

One engine drives all five ports in every cycle and checks them against ``tcm_model``: address
decode and access rules (configured sizes, ports that cannot reach a TCM, AMOs to the ITCM,
strobes outside the DTCM half, partial AMO strobes), the firewall (compute writes to the ITCM,
compute accesses to the private window: ``err`` and an ``ErrSrcFirewall`` event with address,
requester and zero syndrome), the per-bank arbitration (fixed order ``ctrl_d``, ``ctrl_if``,
``sub``, then the compute group, ``cmp_d``/``cmp_if`` alternating, the anti-starvation counter
against ``starve_limit``), the bank busy in the cycle of a read-modify-write's pending write,
every response exactly one cycle after acceptance (``err``, ``poison``, ``rdata`` in its lane),
and the contents in acceptance order (partial writes, AMOs, forwarding). Error requests must be
accepted at once. ECC errors are injected by flipping one or two bits of a stored code word;
the model predicts the decode (corrected data or poison), the ECC event (source, severity,
word address, requester, syndrome) and that a read does not write back while a partial write
or AMO does. After every reset the banks zero-fill: no request may be accepted meanwhile, and
every word reads zero afterwards.

``tcm_random``
  Windows initialised with full-word writes; one cycle with a request on each of the three
  memories (all three granted together); 20,000 cycles (15,000 in bringup-min) of random
  traffic on all ports with random valid patterns, random injections and ``starve_limit``
  changes (0, 1, 3, 8, 20).
``tcm_reset``
  As ``tcm_random`` with resets under traffic.
``tcm_starve``
  ``ctrl_d`` and ``sub`` read DTCM bank 0 and ``ctrl_if`` the ITCM in every cycle while
  ``cmp_d`` and ``cmp_if`` request the same memories; for ``starve_limit`` 0, 1, 4, 8 and 30 the
  longest run of denials of a compute port must not exceed ``starve_limit``.
``tcm_ecc``
  Directed single and double errors on the ITCM and both DTCM banks: reads (twice: no
  write-back), partial writes and AMOs over single errors (merged word written clean), double
  errors on reads, partial writes and AMOs (poison, nothing written), cleared by a full-word
  write; the number of events per case is checked.

AXI4 subordinate (``dv/tb/axi_sub``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``idscp_axi_sub`` with ``idscp_tcm`` on its TCM port and ``tb_reg_responder`` (64 registers,
random ready, one to three cycles of latency, err outside them, and a check that at most one
request is outstanding) on its register port, driven by the requester agent. The memory
scoreboard applies ``tb_axi_sub_resp_model`` (the error table of :doc:`units/bus_sub`:
DECERR for an unmapped start, SLVERR for size, reserved type, WRAP, FIXED and INCR rules and
for register errors, B the worst of its beats); the error-event scoreboard expects one
``ErrSrcSubordinate`` event (start address, response code as syndrome) per burst the
subordinate rejects and none from the TCM; responses of each direction must come back in
request order. Every test first loads 4 KB of ITCM and DTCM with full-strobe INCR bursts.

``sub_bursts``
  Random legal bursts of every type, narrow beats and sparse strobes, up to six outstanding
  with eight IDs, over the ITCM, DTCM and register windows.
``sub_backpressure``
  The same with 50 % valid gaps and ready back-pressure on every AXI channel, a register block
  ready 30 % of the cycles and TCM port conflicts from random ``ctrl_d`` reads.
``sub_errors``
  Eleven malformed or unmapped bursts (reserved type, size 3, WRAP of 3 beats, unaligned WRAP,
  FIXED of 17 beats, INCR across 4 KB, INCR out of the ITCM, unmapped, ITCM region reserve,
  device and memory windows), as reads and writes, shuffled into legal traffic, six rounds.
``sub_regs``
  Register traffic only, with register errors and a slow register block.
``sub_reset``
  Random traffic with six resets under traffic; after each the TCM zero-fill is expected.

Load-store unit and AXI4 manager (``dv/tb/lsu``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``idscp_lsu`` with ``idscp_axi_mgr`` (client 2) and the memory agent on its port, ``idscp_tcm``
on its TCM port and ``tb_reg_responder`` on its register port. Each hart of the configuration
runs a random stream of operations; the testbench follows the pipeline contract (at most one
request per cycle, the response one cycle later, a replayed request re-issued after the hart's
wake pulse, a hart never woken within 20,000 cycles is an error) and checks every response
against ``lsu_model``: an answered request takes effect when it is answered, in request order;
loads with sign or zero extension, stores, LR/SC with the reservation rules of
:doc:`units/lsu`, AMOs, fences; faults for unmapped addresses, the private window, ITCM
stores, atomics outside the DTCM and the memory window, register errors and AXI4 read errors.
At the end every memory-window byte the harts wrote must be in the memory agent's storage.

``lsu_random``
  Loads and stores of every size, LR/SC pairs, AMOs and fences over shared memory-window lines
  (three tags of one set), a 16 KB region, the DTCM, ITCM reads, each hart's own device-window
  and register slots, and faulting accesses; the memory agent with random latency (3 to 20),
  70 % back-pressure and reordering.
``lsu_conflict``
  All harts on four shared lines: LR/SC races, line conflicts and evictions, stores to lines
  under refill.
``lsu_errors``
  As ``lsu_random`` with an AXI4 read-error line (loads, LR and AMOs there fault) and a
  write-error range (imprecise write errors; bus error events allowed).
``lsu_stream``
  Every hart loads consecutive words of its own region at 20-cycle AXI4 latency without
  back-pressure; the refill bandwidth (R bytes on data-cache refill IDs per cycle, counted as
  the top-level benchmark counts it) is checked against the specified 4 bytes per cycle.

Not covered yet
~~~~~~~~~~~~~~~

* Data-cache ECC and tag-parity injection, ``hart_cancel_i`` and reset under traffic in the
  load-store unit testbench.
* The APB and interrupt agents are exercised by their self-tests only, until the debug module
  and the interrupt controller exist.

Instruction fetch
-----------------

Three testbenches check the fetch path at the unit boundaries, written from the architecture
specification ("Instruction cache port", "Fetch buffer heads", "Redirects"), the instruction
cache and front end pages and the RISC-V C extension; every expected value comes from a model
of the testbench. All run from random initial state with assertions on, in both
configurations, on fixed seeds (the runner's).

Instruction cache at its ports (``dv/tb/icache``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``idscp_icache`` alone: the AXI4 memory agent on its AXI4 port (memory preloaded with random
words, random latency 1-30 cycles and back-pressure changed every 500 cycles, reordering across
IDs, SLVERR/DECERR lines), a TCM responder on its TCM port (random grant, random ``err`` and
``poison``) and a front-end driver that keeps the port contract: at most one request per cycle,
the response checked exactly one cycle after acceptance, after ``hit = 0`` the hart requests
again only after its ``ic_wake`` pulse (and, as the front end may, once in the response cycle
itself). ``tb_icache_ref`` holds the memory map and contents.

==================================  ==========================================================
cover point                         check
==================================  ==========================================================
memory-window hit                   ``rdata`` equals the reference word of the address
other regions (DTCM, peripherals,   ``hit = 1, err = 1``; no TCM request, no AR
device window, unmapped, ITCM past
its size)
ITCM granted / refused              TCM request exactly for accepted ITCM fetches, fields
                                    (``we = 0``, ``be = FF``, src hart); granted: TCM data,
                                    ``err = err | poison``; refused: ``hit = 0`` and the wake
                                    in the next cycle
AR requests                         ID class and hart, line address, ``len = 3``, ``size = 3``,
                                    INCR, ``cache = 1111``, ``prot = 100``; only for a line the
                                    hart missed on; one refill per hart; no AW/W
refill SLVERR and DECERR            first answer ``hit = 0``, then ``hit = 1, err = 1``; the line
                                    is not kept (the next fetch misses and refetches: AR count);
                                    after the error is removed the refetched line is kept
wakes                               every ``hit = 0`` woken within 20,000 cycles; a wake in the
                                    cycle of a newer ``hit = 0`` is ignored
hit under miss                      with an 80-cycle latency, every fetch of the other harts
                                    during hart 0's refill hits: other sets, and (two ways) the
                                    same set; a second miss to the line being refilled waits and
                                    hits after its wake without a second refill
invalidation                        ``inv_busy_o`` from *i* to *i* + Sets, ready low from *i* + 1
                                    to *i* + Sets, back at *i* + Sets + 1; every line cached
                                    before misses afterwards; a refill in flight during the walk
                                    is not validated (the retry misses, two refills)
parity upsets                       one bit of a tag or data RAM word flipped by hierarchical
                                    reference (``gen_way[w].u_way.u_tag_ram/u_data_ram.mem_q``):
                                    tag of the hit way, data of the hit way, tag of the other
                                    way; exactly one ``SevCorrectable`` event of
                                    ``ErrSrcIcacheTag``/``ErrSrcIcacheData`` with the line
                                    address, hart and syndrome (way mask; halves and way); the
                                    fetch misses, the refetched data is right, the line is
                                    cached again
reset under traffic                 two resets during random traffic; ready within Sets + 2
                                    cycles after reset
==================================  ==========================================================

Tests: ``icache_random`` (random traffic of all harts, invalidations, resets under traffic;
counts the hits made while another hart's refill was in flight and requires some),
``icache_errors`` (bus errors, ITCM err/poison, 18 parity upsets, then random traffic with error
lines), ``icache_inv`` and ``icache_hum`` (measured counts printed).

Front end (``dv/tb/frontend``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``idscp_cmp_frontend`` with a behavioural instruction cache at the ``ic_*`` port (random ready
stalls, random ``hit = 0`` with a wake 1-12 cycles later, stale wakes in the cycle of a newer
``hit = 0``, ``err`` for marked fetch words) and a pipeline model. ``tb_fe_prog`` generates a
random legal RV32IC program per hart (ALU, loads, stores, illegal compressed parcels, 32-bit and
compressed branches, JAL, C.J, C.JAL, returns, indirect jumps and calls; 32-bit instructions
straddle fetch words) with a deterministic true control flow: backward branches taken
*trip* - 1 times (trip 2-6), forward branches with a fixed choice per pc, returns to the
model's call stack, indirect jumps through a small table.

==================================  ==========================================================
cover point                         check
==================================  ==========================================================
every popped head                   ``pc`` is where the hart's path continues (no lost or
                                    duplicated instruction), ``insn_raw``, ``is_rvc``, ``insn``
                                    = the reference expansion, ``pred_target`` = next
                                    sequential pc when not predicted taken, no taken prediction
                                    of a non-control instruction
fetch errors                        ``fetch_err`` exactly for instructions in (or straddling
                                    into) a marked word, ``fetch_tval`` pc or pc + 2; the trap
                                    redirect resumes the hart
mispredicts                         ``redirect_i[0]`` with ``bp_update_i`` (kind, target, ghr)
                                    when ``pred_taken``/``pred_target`` differ from the truth;
                                    wrong-path instructions popped before the redirect (execute
                                    delay 0-5 cycles) are checked against memory and dropped
traps                               ``redirect_i[1]`` at random, also in the cycle of a
                                    ``redirect_i[0]`` of the same hart (port 1 wins)
other harts                         streams of the other harts stay exact across every redirect,
                                    reset, fetch-enable and sleep change
hart control                        no request of a hart with fetch enable low in the previous
                                    cycle, sleeping or in reset; no valid head in reset; after
                                    reset the first instruction is the boot pc
one-cycle wake                      with every other hart disabled, the first request of a hart
                                    whose ``hart_fetch_en_i`` rose in cycle *t* is in *t* + 1
progress                            a hart that may run pops within 3,000 cycles
predictor accuracy                  printed for hart 0 alone on a loop-heavy program
==================================  ==========================================================

Tests: ``fe_random`` (per-hart programs, toggles, traps, then the accuracy measurement),
``fe_redirect`` (traps in 6 % of the cycles, longer execute delay, more misses and stale
wakes), ``fe_harts`` (one shared program, frequent hart resets and fetch-enable/sleep changes,
then the one-cycle wake).

Compressed expander (``dv/tb/rvc``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``rvc_exhaustive``: all 49,152 parcels with bits 1:0 not 11 are applied to
``idscp_cmp_fe_rvc_expand`` and compared with ``tb_rvc_ref_pkg::rvc_expand``, written from the
RISC-V C extension listings for RV32C without F/D: ``insn_o`` equal, ``illegal_o`` exactly
for the all-zero (reserved or illegal) result; HINTs expand to their base instruction. Four
32-bit parcels must give zero and not illegal.
