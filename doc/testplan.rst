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

   <core> <hartid> <pc> <insn> [x<rd>=<value> [x<rd+1>=<value>]] [ld <addr>]
          [st <addr> <data> [<data_hi>]] [trap <cause> <tval>]

(one line in the file; broken here for the page width).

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
``x<rd+1>=<value>``
  a Zilsd ``LD`` (compute harts) that wrote its register pair: the second field names the odd
  register and the word loaded from ``addr + 4`` (``x18=11223344 x19=55667788``); from the
  record's ``rd_pair_we`` and ``rd_wdata_hi``. An ``LD`` with ``rd = x0`` writes no register
  and has neither field.
``ld <addr>``
  a load, LR or the read half of an AMO; ``addr`` is the byte address.
``st <addr> <data>``
  a store, a successful SC or an AMO; ``data`` is the store data aligned to bit 0 and masked
  to the access size (a ``sb`` of ``0x12345678`` writes ``00000078``); for an AMO it is the
  rs2 operand, not the value the AMO writes. A failed SC has neither ``ld`` nor ``st``.
  A Zilsd ``SD`` adds ``data_hi``, the word stored at ``addr + 4`` (``rs2 + 1``, from the
  record's ``mem_wdata_hi``): ``st 80010028 600d0001 600d0002``.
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

PMP locks in the random control-core programs (``ctrl_rand_1`` to ``_3``, ``ctrl_rand_1_stall``,
both configurations, compared with the model and QEMU): each program locks three entries of
three modes over the top of its scratch area, with random permissions that are never R and W
together: entry 1 TOR over bytes 224-255, entry 2 NAPOT over bytes 208-223, entry 3 NA4 over
bytes 204-207. The stream loads (with a consumer of the result) and stores all three areas and
the rest of the scratch area, and tries to rewrite the locked configuration bytes and all four
``pmpaddr`` registers, reading them back. So a machine-mode access there faults by the lock
alone, and every ignored write is compared.

Deliberate test bug, 2026-12-19: on a copy of the tree, the PMP check was changed so that a
lock no longer applies to machine mode (``idscp_ctrl_pmp``: ``applies[i] = cfg_i[i].lock ||
(priv_i != PrivMachine)`` became ``applies[i] = (priv_i != PrivMachine)``), and
``python3 dv/run_tests.py --tb ctrl_core --test ctrl_rand`` was run: all eight random lines
failed (975 to 1265 mismatches each; the first, a store or load into a locked area, retired in
the design where the model trapped), with the programs before the NAPOT and NA4 entries were
added and again with them. The same lines pass on the product.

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
* ``idscp_model_hart``: the instruction-set model (RV32I/E, M, C, A, Zicsr, Zifencei, and on
  the compute harts Zilsd ``LD``/``SD``: pair order, rd = x0 and rs2 = x0, odd registers
  illegal, 8-byte alignment, a fault in either word writing nothing), M and U
  modes, the CSRs, trap entry and MRET, exception priorities, interrupt legality
  (``interrupt()``: enabled in ``mie``, pending in the lines the testbench passes, and
  ``mstatus.MIE`` or user mode).
* ``idscp_model_ctrl`` and ``idscp_model_cmp``: the two cores' memory rules and CSR sets
  (control core: PMP; the custom CSRs of :doc:`units/ctrl`, that is ``mtmrerr`` at 0x7C0 (read
  from the DUT), ``mtmrthr`` at 0x7C1 and ``mtimeout`` at 0x7C2 (reset 1024), both 16-bit
  read/write; ``mstatus.TW`` and ``MPRV``; precise AXI4 write errors, the trigger configuration
  (``set_trigger()``; only the breakpoint-exception action is visible to the model); compute
  hart: firewall, AMO/LR/SC regions, no ``mcountinhibit``/``mstatush``, imprecise AXI4 write
  errors, an 8-byte access to the peripheral region faults).
* ``idscp_model_retire``: record comparison (with ``rd_pair_we``, ``rd_wdata_hi`` and, for
  ``SD``, ``mem_wdata_hi``) and the trace line.
* ``idscp_model_complex``: one control-core and ``NumHarts`` compute-hart models over one image;
  a store clears other harts' reservations.

Values the model cannot know are taken from the DUT record and counted as flagged: ``mcycle``,
``mcycleh``, ``minstret``, ``minstreth``, ``mip``, ``mtmrerr``, loads (both words of an ``LD``)
and LR/AMO results from the peripheral region and the device window, and the access faults of those accesses (bus
errors and access time-outs).

QEMU comparison
~~~~~~~~~~~~~~~

QEMU stands in for Spike (not served by any package registry here). ``qemu_trace.py`` runs a program
on ``qemu-system-riscv32`` with ``-d in_asm,cpu,nochain,int`` and one instruction per translation
block and derives the commit stream; ``qemu_compare.py`` compares it with a ``trace.log`` record by
record. Compute programs run on the ``spike`` machine (HTIF ends QEMU); control-core programs on the
``none`` machine with 2 MB of RAM from address 0, because the spike machine has no memory at the TCM
addresses (the script stops QEMU after the tohost write). CPUs: ``rv32e,m,c,u,zicsr,zifencei,pmp``
and ``rv32i,m,a,c,u,zicsr,zifencei`` (priv 1.12). Values QEMU cannot match are accepted and followed
through the registers they feed (the list is in the script's header: counters, ``mip``,
identification CSRs, ``mhartid``, the custom CSRs 0x7C0 to 0x7C2, peripheral and device loads).
Differences between QEMU and the specification that keep a program out of the comparison: QEMU does
not check the RV32E register limit (``ctrl_rve``), performs misaligned accesses in RAM and keeps
``mepc`` bit 0 (``*_misaligned``), implements more ``mie`` bits, and has no firewall, testbench
devices, poison or bus errors.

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
  first issue and answered from the held result at the re-issue; 8-byte requests
  (``LsuSizeDouble``) as :doc:`units/lsu` "Requests of 8 bytes (Zilsd)" defines them (both
  words in one access, poison or a bus error in either word faults the access, one 8-byte beat
  in the device window, an access fault on the 32-bit register bus); a request of a hart that
  arrives in the cycle of a replay, fault or FENCE.I completion answered to that hart is
  discarded with no side effect and answered ``replay`` ("Request after a replay or fault");
  a random ``+lsu_retry`` percent (default 0) of memory-window loads, LR and AMOs answers
  ``retry`` (the data-like bit of a double-bit error: no effect, garbage data, no wake; the
  hart's request of the next cycle is discarded as after a replay); the ``_retry`` lines
  (``cmp_rand_1``, also on a hart alone and with stalls, ``cmp_ldst``, also on a hart alone,
  ``cmp_amo``, and ``cmp_zl_b2b`` on a hart alone) run with it, and fail when no response
  carried ``retry``;
* ``+poison=<hex>,...`` and ``+axierr=<hex>,...`` mark words in both memories;
* interrupt register at ``0x0200_7000`` (+ 4 * hart on the compute core): bits 3:0 meip, mtip,
  msip, ferr/handover, bits 15:8 a delay in cycles; the scoreboard checks each interrupt
  record against the lines of the last four cycles (the cores register their lines);
* control-core register responder (``tb_ctrl_reg_responder``), besides the interrupt
  register: trigger registers at ``0x0200_7100 + 8 t`` (address, control: exec 0, load 1,
  store 2, action 4) driven to ``trig_i``, standing in for the debug module; a voter self-test
  injection register at ``0x0200_7200`` that holds ``inj_o`` until ``inj_done_i`` and counts
  the requests, standing in for the error management unit; a scratch register at
  ``0x0200_7300``; a target at ``0x0200_7F00`` that accepts and never answers, one at
  ``0x0200_7F04`` that answers 80 cycles late and one at ``0x0200_7F08`` 40 cycles late. The
  responder stands in for the crossbar seen by a tagging requester: it answers every accepted
  request on its own, with the request's tag, in any order; on the AXI4 port the word at
  ``0x4000_0F00`` answers after 100 cycles;
* control-core debug host (``tb_ctrl_dbg_host``): for each trigger halt it checks one hit pulse
  in the cycle before ``halted``, dpc equal to the model's next pc, dcsr (xdebugver 15, cause 2)
  and mscratch equal to the model's, writes x10 and mscratch by abstract access, reads both
  back (the model takes the same writes) and resumes;
* compute-core debug driver (``tb_cmp_dbg_driver.svh``), to the request rules of the debug
  module page ("Hart control"): halt request held until halted, resume (with step) held until
  halted falls, abstract register accesses answered exactly one cycle later, two cycles a word
  as the context transfer queue's loader presents them; a broken rule is a scoreboard error;
* ``+test=ctrl_tmr_inject`` (``tb_ctrl_tmr_inject.svh``): from cycle 200 on, two rounds visit
  every ``idscp_tmr_reg`` instance of the core (the control-core rows of the SEU target table,
  ``tb_ctrl_tmr_targets.svh``, generated by ``util/gen_seu_targets.py``: control state, CSRs,
  pipeline registers, register file) once each in a random order; one copy and one bit, both
  random, are inverted at a falling edge and held to the next rising edge, 6 to 14 cycles
  apart. Each upset needs exactly one voter event (``err_o`` with ``ErrSrcCtrlVoter`` and one
  ``tmr_mismatch_o`` pulse) before the next one and the three copies equal again by then; at
  the end every instance's copies agree, ``mtmrerr``, read by the program after the last upset,
  equals the number of upsets, and every retirement matches the model. Deliberate test bug, on a
  copy of the tree (not in the product): with scrubbing removed from ``idscp_tmr_reg`` (a copy
  that is not enabled reloads its own value instead of the vote) the test fails, see
  `TMR test bug`_ below;
* ``+test=ctrl_tmr_stuck`` (``tb_ctrl_tmr_stuck.svh``, program ``ctrl_tmr``): the counting
  rule of the control-core page ("Counting rule"). From cycle 200 on, copy C of ``mtimeout``
  (constant in the program) is forced to a wrong value for the rest of the run; then 16 groups
  of upsets of other registers (random copy-inversion targets among the registers whose copies
  agree at that moment), 8 to 16 cycles apart, in turn a single upset, two upsets in
  consecutive cycles, three in consecutive cycles, and two in one cycle (32 upsets in 28
  cycles). The test builds, from its own schedule, the list of expected voter events (one per
  cycle with upsets, syndrome the number of registers upset in it, and one for the stuck copy)
  and the expected
  ``mtmrerr`` (1 + the number of upsets); it compares them with every ``err_o`` event in order
  (syndrome), the ``tmr_mismatch_o`` pulses and the program's ``mtmrerr`` read after the last
  upset, and every retirement with the model. On a copy of the tree with the previous rule
  (one event when the OR of all mismatches rises) it fails, see `TMR test bug`_;
* ``+test=cmp_rf_parity``: the parity bit of hart 0's x10 (word 5 of its register file's even
  bank, ``u_harts.gen_hart[0].u_regfile.u_even.mem_q[5]``) is inverted after the program wrote it; the test needs one ``ErrSrcRegfile`` event naming
  hart 0 and x10 from the read (requester ``SrcHart``), no further retirement of hart 0, hart 0
  reporting halted, and the other harts passing; the other register-file upsets are listed
  under ``cmp_rf_<kind>`` below;
* every compute test: a hart stopped by a register parity error sends no load-store request
  from its marked instruction on (MEM, two cycles before the event) and no fetch request from
  the cycle of the event on; the divider fairness rule below holds on every claim;
* every compute test: each register-file scrubber event (requester ``SrcScrub``) must have the
  format of :doc:`units/cmp_pipeline` "Register-file scrubber" (``ErrSrcRegfile``,
  uncorrectable, address zero, syndrome {0, hart, register}) and name a register whose stored
  word the test upset (a write into the array or a completed injection) and that was not
  rewritten since, or rewritten at most five cycles before the event (a failure registered
  before the write is still reported); one upset gives at most one event; a scrubber event
  never counts as a stop. In the upset tests below the scrubber may thus report the upset
  register once, before or after the read's stop, depending on where its sweep is;
* a cycle watchdog (``+max_cycles``, default 2,000,000).

Directed checks by test name, besides the retirement comparison (expected values from
:doc:`units/ctrl`, the compute pipeline and debug module pages, and the error management unit
page):

``ctrl_trig`` (program ``ctrl_trig``)
  The trigger configuration the program stores to the testbench trigger registers reaches the
  model when the store retires. Expected: four breakpoint traps (execute, load, half-word
  load, store) and two enter-debug halts (execute, load), each with one trigger hit pulse and
  no other hit; every halt is checked by the debug host as above.
``ctrl_tmr_cnt`` (program ``ctrl_tmr_cnt``)
  Eight voter self-test injections requested through the testbench injection register (each
  voted register, and with two bits): each must give one ``err_o`` event, one
  ``tmr_mismatch_o`` pulse and one ``inj_done_o`` pulse. A CSR write of ``mtmrerr`` (0x7C0)
  restarts the count; while the model's ``mtmrthr`` (0x7C1) is nonzero and the events since
  that write reach it, the firmware-first line (``mip`` bit 16) is expected and given to the
  scoreboard's interrupt check.
``ctrl_timeout`` (program ``ctrl_timeout``)
  Eight access time-out events in order: a register read answered late (``0x0200_7F04``), an
  AXI4 store and an AXI4 load answered late (``0x4000_0F00``), four register reads never
  answered (``0x0200_7F00``), and a register read of the scratch register held back because all
  four register tags are owed. Each must be uncorrectable, from the control core, syndrome 0xFF,
  with the access address and source (``ErrSrcPeriph``, ``ErrSrcBusWrite``, ``ErrSrcBusRead``);
  an accepted access's event must come between ``mtimeout`` (0x7C2, from the model) and
  ``mtimeout`` + 2 cycles after the request was accepted. The program itself checks the reset
  value 1024, that the next access gets its own answer, also when the late answer of the
  abandoned access comes while it waits (a read of ``0x0200_7F08`` right after the time-out of
  ``0x0200_7F04``), that register accesses to other targets (scratch register stores and loads,
  a byte store, the interrupt register) succeed after each of the first three dead-target reads
  (the register-port rule of :doc:`units/ctrl`, "Access time-out"), the access fault of the
  held-back access, and that a late answer is taken with the time-out disabled.
``ctrl_stepie`` (program ``ctrl_stepie``)
  Interrupts during a single step follow ``dcsr.stepie`` (*RISC-V External Debug Support*,
  ``dcsr`` and "Step Bit In Dcsr"; :doc:`units/ctrl`, "Debug"). The testbench drives the debug
  port itself (the debug host is off): it halts the core in the program's loop once the model
  holds ``mstatus.MIE`` and ``mie.MSIE`` set, raises msip and reads ``mip.MSIP``,
  ``mie.MSIE`` and ``mstatus.MIE`` as 1. ``stepie`` reads 0. Two steps with ``stepie`` = 0
  each retire exactly the next instruction with no interrupt record (``dpc`` the model's pc,
  ``dcsr.cause`` 4); ``dcsr`` written with ``stepie`` = 1 reads it back; one step then gives
  exactly one record, an interrupt with ``mcause`` 0x8000_0003, and halts with ``dpc`` =
  ``mtvec`` (the handler's first instruction, the model's pc), ``mepc`` the pc the step
  started at and cause 4. ``stepie`` written back to 0, msip dropped and the core resumed, the
  program checks that the handler ran exactly once.
``cmp_restart``, ``cmp_restart_stress`` (programs ``cmp_crc32``, ``cmp_rand_2``)
  The last hart is quiesced and restarted three times (the third from a debug halt) while the
  other harts run, as the hart run controller's restart sequence does it: ``quiesce_req`` until
  ``HART_STATUS.QUIESCED``, ``rst_req`` for three cycles (the load-store model drops the hart's
  held results and reservation as ``hart_cancel`` would), release at the boot pc. Expected:
  QUIESCED within 64 cycles, no retirement and no fetch of the hart while quiesced, the other
  harts retiring throughout, the hart no longer halted after its restart, and its commit
  stream equal to the model's from a reset at the boot pc. The stress line adds 40 % stalls,
  20 % cache misses and 30 % replays.
``cmp_dbg`` (program ``cmp_dbg``)
  Hart 0 has ``halt_req`` high through its reset and must halt before its first instruction.
  Abstract reads of the pc (the boot pc) and x1-x31 (zero), writes of x1-x31 and the pc at two
  cycles a word, resume: the written s6 shows in the first commit (checked by the model, which
  takes the same writes). Then a halt in the middle of the loop: every abstract read equals the
  model's register and pc; three single steps retire exactly one instruction each; dcsr reads
  xdebugver 15, the cause (3 halt request, 4 step) and privilege M; the machine CSRs (abstract
  registers 34-47) read as the model holds them, mhartid 1 + hart and misa 0x4010_1105; an
  mscratch write reads back.
``cmp_trig`` (program ``cmp_dbg``)
  Hart 0's triggers, each kind (execute on the loop's increment, load and store on its scratch
  words, addresses learnt from its checked commit stream) with each action, on a different
  trigger index each time. Enter debug: the hart halts before the matching instruction (the
  model's next instruction matches, the abstract pc equals the model's pc, a store's word is
  unchanged), one hit pulse with the trigger's bit, and resuming with the trigger still set
  retires the instruction and halts at its next instance. Breakpoint: the instruction traps
  with mcause 3 and mtval its pc or the access address, with one hit pulse. The match is
  predicted from the specification over the model's state; a predicted trap record is checked
  by the test instead of the scoreboard.
``cmp_dbg_perr`` (program ``cmp_rf_parity``)
  Every single step ends halted and a halt request is honoured in every state (the debug
  module page, "Halt, resume and single step"; :doc:`units/cmp_pipeline`, "Hart control and
  debug"). Hart 1, halted in its loop, is quiesced and resumed with a step: for 100 cycles it
  neither halts nor retires; a halt request must then halt it within 50 cycles with no
  retirement, ``dcsr.cause`` 3 and ``dpc`` the model's pc. Hart 0, halted in its loop, gets
  the parity bit of x10 inverted and is stepped; before each step the instruction at the
  model's pc is decoded from the model's memory (compressed ones through the model's
  expansion): a step over an instruction that does not read x10 retires exactly it (cause 4,
  ``dpc`` the model's next pc), the step onto the reader of x10 must halt within 100 cycles
  with no retirement, cause 7, ``dpc`` its pc and ``hart_status.halted``. Then a step of the
  stopped hart halts at once with cause 7, a resume leaves it neither halted nor running with
  no retirement for 100 cycles, a halt request halts it with cause 7; the end of the test
  checks the single ``ErrSrcRegfile`` event naming x10 and no request after the stop.
``cmp_stepie`` (program ``cmp_irq_one``)
  As ``ctrl_stepie``, on compute hart 0 through its debug port: halted in its loop with msip
  enabled, msip raised; two steps with ``stepie`` = 0 retire the next instruction each with no
  interrupt record; with ``stepie`` = 1 one step gives exactly the interrupt record (``mcause``
  0x8000_0003) and halts at ``mtvec`` with ``mepc`` the step's pc; the handler then clears
  msip after the resume and the program finishes under the model.
``cmp_rf_inject`` (program ``cmp_rf_parity``)
  Register-file injection through ``inj_i`` as the error management unit drives it (arm held
  until ``inj_done``). Hart 0 with ``bit_a`` = 5: its next register write stores the word with
  data bit 5 inverted (read back from the register-file array), ``inj_done`` pulses once in the
  cycle after that write, and the parity check stops hart 0 with an ``ErrSrcRegfile`` event
  naming that register when it is next read, while the other harts finish. Hart 1 with
  ``bit_a`` = 40 (past the 33-bit word): stored unchanged, ``inj_done`` still pulses once, the
  hart runs to its end with every commit checked. The scrubber may report hart 0's injected
  register once (above).
``cmp_rf_store``, ``cmp_rf_branch``, ``cmp_rf_jalr``, ``cmp_rf_div`` (programs ``cmp_rf_<kind>``)
  The workload ``cmp_rf_use.inc`` reads x10 in a loop by one kind of instruction only: store
  data, a branch's rs2, a JALR base, a divisor. The parity bit of hart 0's stored x10 is
  inverted 200 cycles after the program wrote it. Expected, from :doc:`units/cmp_pipeline`
  "Register files": one ``ErrSrcRegfile`` event naming hart 0 and x10, no further retirement
  of hart 0, no load-store or fetch request of hart 0 after it (above), no EX redirect or
  branch update of hart 0 in the three cycles before the event, and the other harts finishing
  (for ``cmp_rf_div``, through the shared divider). The ``_clean`` lines run the programs
  without an upset and compare them with QEMU.
``cmp_rf_fwd`` (program ``cmp_rf_fwd``, one hart)
  x10 is written by ``li`` and read by the ``add`` right behind it, in the same fetch word, so
  every read is forwarded. For 300 cycles the stored x10 is given a wrong parity bit at every
  falling clock edge. Expected: no parity event of a read (a forwarded value is not checked),
  no stop, and the program's sum. The stored word is wrong whenever the scrubber reads it, so
  the scrubber may report x10 once per corrupted value (each of the program's writes of x10 is
  followed by a new corruption); the log prints their number.
``cmp_rf_valid``, ``cmp_rf_valid2`` (program ``cmp_rf_parity``)
  The valid bit of hart 0's x10 is inverted in the first copy (the one that selects the word,
  so x10 would read as zero) or in the second: the whole valid vector of that copy is written
  once with that one bit changed, as an upset of one flop changes it, and then left to the
  design. Expected: the disagreement of the copies reported as a parity error of the next
  read, as for ``cmp_rf_parity``. Both fail on today's design (see the known-issues list).
``cmp_rf_scrub`` (program ``cmp_rf_scrub``, every hart), ``cmp_rf_scrub_clean``
  The register-file scrubber on registers the program writes and never reads (s8, s9, t6),
  expected from :doc:`units/cmp_pipeline` "Register-file scrubber": an upset is reported once,
  within the bound of 17 cycles after it (18 counted from the testbench's falling-edge flip),
  and the hart is not stopped. Hart 0: data bit 3 of s8 inverted in the array, one event naming
  hart 0 x24 within the bound, hart 0 not halted and retiring 48 cycles later, no second event
  in three more sweeps; then the second copy of the valid bit of s9 inverted, one event naming
  x25, none more; the program's write of s8 ends its upset (no event in the 48 cycles after
  it), and bit 17 of the rewritten s8 inverted gives one new event. Hart 1: its injection armed
  (``bit_a`` = 7) when it writes a0 = 7 before a NOP sled, so that its next write, t6 = 0x70F,
  stores bit 7 inverted (read back from the array, ``inj_done`` once); one event naming hart 1
  x31 within the bound of ``inj_done``, hart 1 not stopped. At the end exactly those four events
  (both configurations run hart 1), no read's parity event, every hart's result right.
  ``cmp_rf_scrub_clean`` runs the program without upsets, compared with QEMU.
``cmp_zilsd``, ``cmp_zilsd_one_hart``, ``cmp_zilsd_stress`` (program ``cmp_zilsd``)
  Zilsd ``LD`` and ``SD`` (written with ``.insn``), checked by the program and by the model,
  from :doc:`units/cmp_pipeline` "Register-pair loads and stores (Zilsd)": the pair order, a
  consumer of rd and one of rd + 1 right behind the load, a younger write of rd + 1 right
  behind it, store data in rs2 and rs2 + 1 forwarded from the instructions just before (ALU,
  multiply and load results), ``LD`` with rd = x0 (x1 unchanged), ``SD`` with rs2 = x0 (eight
  zero bytes), odd rd and odd rs2 (illegal, nothing written), 4-byte-aligned and byte-aligned
  addresses (misaligned, mtval the address, nothing written), access faults (unmapped, the
  private DTCM window, the register bus, ``SD`` to the ITCM, poison in the lower or upper word
  of a DTCM pair: no register written, nothing stored), the memory window, the DTCM, the ITCM
  (``LD``) and the device window, mixed with ``LW``, ``SW`` and ``SH`` of the same words. The
  random ``cmp_zilsd_rand_<seed>`` programs (``dv/gen/gen_rand.py``) add ``LD`` and ``SD`` to
  the compute streams. Not compared with QEMU (no Zilsd there).
``cmp_mispred`` and ``cmp_mispred4`` (programs ``cmp_mispred``, ``cmp_mispred4``)
  ``cmp_mispred``: every hart takes about one data-dependent mispredict per iteration; at least
  20 cycles in which every running hart had an EX redirect within the last 8 cycles.
  ``cmp_mispred4``: every hart runs its own code (hart *h*'s loop in its own 256-byte block,
  with its own registers and increments, the same instruction sizes and offsets in the block
  on every hart, so that the loops index the BTB as one shared loop would) in 16 rounds. A
  round starts in step: the hart clears its ``msip`` line in the testbench register, waits
  until ``mip.MSIP`` reads clear and waits in WFI with the software interrupt enabled in
  ``mie`` (``mstatus.MIE`` clear); once every running hart sleeps, the testbench raises
  ``msip`` of all of them in one cycle, so they leave the WFI together. Then each runs 6
  iterations of a JALR whose target alternates between two blocks (the BTB, last target,
  predicts it wrong every time): one mispredict per iteration and hart, in step until the
  harts drift apart, and the next round aligns them again. The line runs without port stalls,
  cache misses after the first fetch of a line or load-store replays, whose random delays
  would break the step. Checks: one raise per round (the harts really slept and woke 16
  times), at least 20 cycles in which every running hart had an EX redirect within the last
  ``NumHarts`` cycles (the flushes of all harts overlap), each hart's sum of block counts
  (16 x 6 / 2 runs of each block, worked out by hand) and the retirement comparison with the
  model, which shows that each flush removed only its own hart's instructions. Measured at
  the runner's seed (``python3 dv/run_tests.py --tb cmp_core --test mispred4``, 2026-12-19):
  125 such cycles in server-main and 187 in bringup-min.

  Planted bug, on a copy of the tree (not in the product), 2026-12-19: a mispredict kills the
  RR and issue instructions of every hart (``idscp_cmp_pipeline``: ``issue_kill`` and
  ``rr_kill`` became ``hart_bit(wb_flush_hart | hart_rst, ...) || (ex_flush_hart != '0)``).
  With the RTL's assertions on (the runner's build), ``cmp_mispred4`` fails in bringup-min
  with 928 retirement mismatches (the first in the start-up code: a hart's killed
  instruction missing from its stream) and in server-main at the cycle watchdog (harts lost
  their tohost stores and never ended). With the assertions off (``SYNTHESIS`` defined in the
  copy's ``dv/tb/cmp_core/tb.f``) the same: 928 mismatches in bringup-min, the cycle watchdog
  in server-main; ``cmp_mispred`` fails too (46,425 mismatches in bringup-min, the watchdog in
  server-main). Each line passes on the product.
``cmp_divfair``, ``cmp_divkill``, ``cmp_divkill_stress`` (programs ``cmp_divfair``, ``cmp_divkill``)
  Divider fairness (:doc:`units/cmp_pipeline`, "Issue select"), checked on every claim of every
  compute test: a hart whose head was a division waiting for the divider when hart *c* claimed
  it, and that kept waiting, must be served before *c* claims again. ``cmp_divfair``: hart 0
  runs 48 divisions back to back, hart 1's one division must complete within 400 cycles.
  ``cmp_divkill``: hart 0 runs divisions and takes 24 software interrupts, most of them on a
  division it claimed while the other harts (dividing back to back) waited, which kills it;
  the test needs such a kill to have happened (the testbench counts them: 6 in server-main and
  5 in bringup-min at the runner's seeds), the fairness rule on every claim, every quotient and
  the interrupt count. Also on every claim of every compute test: the claiming hart is the one
  a round robin written from that section names (the first hart after the last claimer whose
  head is a division waiting only for its turn, from hart 0 after reset; a division killed in
  its issue cycle claims nothing and leaves the turn where it was).
``cmp_divissue``, ``cmp_divissue_stress`` (program ``cmp_divissue``)
  Every hart loops over a load of its testbench interrupt register (a peripheral access, whose
  first issue the testbench answers with a replay), three additions and a division, with 40 %
  (60 % in the stress line) random load-store replays besides, so that a division issues while
  its hart's load is in writeback and the load's replay kills it at issue; the test needs at
  least one such kill (counted by the testbench, which also prints how many came while another
  hart waited for the divider), the claim order above on every claim, and each hart's sums.
  Such a kill needs the hart alone ready with the divider free; with every hart dividing back
  to back four harts keep the divider busy (server-main: no kill at the runner's seed), so
  every hart but hart 0 sleeps about 200 cycles before each iteration (WFI, woken by its own
  msip line, which its store to the testbench register raises after that delay; no interrupt
  is taken). Run on 2026-12-20 (``--tb cmp_core --test cmp_divissue``): 565 kills at issue in
  server-main, 652 in the stress line, 644 in bringup-min, none of them while another hart
  waited for the divider, so the rule that such a kill leaves the claim turn where it was is
  checked only where no other hart competes for it.

Planted-bug checks
~~~~~~~~~~~~~~~~~~

Deliberate test bugs, each applied by hand to a copy of the tree (never to the product), with
the RTL's assertions switched off (``SYNTHESIS`` defined in the copy's ``dv/tb/cmp_core/tb.f``,
which empties the assertion macros of ``rtl/common/idscp_assert.svh`` and the issue stage's
simulation-only wait counter), then run on 2026-12-19 with the runner
(``python3 dv/run_tests.py --tb cmp_core``) on the ``cmp_hazard``, ``cmp_branch`` and
``cmp_divflush`` lines of both configurations (the copy's ``tests.list`` holding only those).
A kill here is a wrong checked value (the model's retirement comparison and the program's own
check), never the cycle watchdog.

The two bugs: in ``idscp_cmp_issue`` the rs2 terms of ``raw_rr`` and ``raw_ex`` gated by
``!is_branch`` (the scoreboard ignores rs2 of a branch); in ``idscp_cmp_div`` the ``kill_i``
branch of the state machine disabled (the divider ignores kill).

=============================  ==============================  =============================
planted bug                    killed by                       failing check
=============================  ==============================  =============================
scoreboard ignores branch rs2  every ``cmp_hazard``,           ``LATE_RS2_BRANCHES`` check
                               ``cmp_branch`` and              200: the ``beq`` on the
                               ``cmp_divflush`` line, both     ``lw`` result right before it
                               configurations (16 of 16)       goes the wrong way; the
                                                               retirement of ``j test_fail``
                                                               differs from the model's pc
divider ignores kill           ``cmp_divflush_one_hart`` and   check 13: the division issued
                               ``cmp_divflush_stress`` (both   again after a two-instruction
                               configurations),                ECALL handler gets the killed
                               ``cmp_divflush`` bringup-min    division's quotient: x15 =
                               (5 of 6; ``cmp_divflush``       0x14d, the model's 0x8e
                               server-main passes)
marked load-store request      ``cmp_rf_store`` (server-main;  the stopped hart's load-store
sent                           the other ``cmp_rf_*`` upset    request two cycles before its
                               lines pass)                     event (the store data read
                                                               with the bad parity)
forwarded reads checked        ``cmp_rf_fwd`` (server-main)    a parity event with no upset
divider claim order fixed      ``cmp_divfair``,                the fairness rule: hart 0
                               ``cmp_divkill`` (server-main)   claims again while hart 1
                                                               waited since its last claim
=============================  ==============================  =============================

The last three rows check the tests of this plan's register-parity and divider sections
(same method, server-main lines only): in ``idscp_cmp_pipeline`` the ``!mem_q.perr`` term of
``lsu_req_valid_o`` removed; in ``idscp_cmp_rr`` the forwarding terms of ``rr_perr_rs1`` and
``rr_perr_rs2`` removed; in ``idscp_cmp_issue`` the divider claim arbiter's ``advance_i`` tied
low.

Features and tests
~~~~~~~~~~~~~~~~~~

Every program runs in both configurations; ``Q`` marks a QEMU comparison in the core
testbench, ``M`` a model-only run against QEMU in ``dv/tb/model``.

============================  ========================================  ============================
feature                       cover points                              tests
============================  ========================================  ============================
ALU, LUI, AUIPC               every R/I operation, x0 destination,      ctrl_alu, cmp_alu (Q, M)
                              overflow
shifts                        amounts 0, 1, 31, > 31 by register        ctrl_shift, cmp_shift (Q, M)
branches                      six conditions taken/not, back and        ctrl_branch, cmp_branch,
                              forward, signed/unsigned bounds;          cmp_branchy (Q, M)
                              data-dependent patterns
jumps                         JAL, JALR bit 0, rd = rs1,                ctrl_jump, cmp_jump (Q, M);
                              C.J/JAL/JR/JALR, calls and returns;       cmp_branchy
                              recursion beyond the RAS
loads and stores              every size and sign, byte lanes, ITCM     ctrl_ldst, cmp_ldst (Q, M)
                              reads and control-core ITCM writes,
                              load-use
M extension                   all eight, divide by zero, overflow,      ctrl_mul, cmp_mul (Q, M)
                              chains
C extension                   every RV32C integer instruction           ctrl_rvc, cmp_rvc (Q, M)
A extension                   nine AMOs, aq/rl, LR/SC success and       cmp_amo (Q, M), cmp_amo_tcm
                              failure, memory window and DTCM
CSRs                          each CSR read/write/set/clear, WARL       ctrl_csr, cmp_csr (Q, M),
                              fields, read-only and unimplemented CSRs  ctrl_misaligned,
                                                                        ctrl_illegal
control-core CSR rules        read-zero CSRs after writes of all ones,  ctrl_csr_priv,
                              mconfigptr writes illegal, no user        ctrl_csr_priv_qemu (Q, M)
                              counters, mstatus.TW and WFI,
                              mstatus.MPRV with PMP
exceptions                    causes 1, 2, 3, 4, 5, 6, 7, 8, 11 with    ctrl_trap, cmp_trap (Q, M),
                              mtval and mepc; MRET to U and M           ctrl/cmp_misaligned
illegal encodings             reserved/FP/RV64 compressed, funct        ctrl_illegal, cmp_illegal
                              fields, CSR rules, U-mode MRET and CSRs   (Q, M)
RV32E limit                   x16-x31 in every format and in C forms    ctrl_rve
PMP                           NA4, TOR, NAPOT, OFF, priority, no match  ctrl_pmp (Q, M)
                              in U, execute-only, lock in M, locked
                              writes ignored
interrupts and WFI            MSI, MTI, MEI, local (16/17),             ctrl_irq, cmp_irq
                              direct/vectored, WFI with MIE = 0, mie
                              masking, U-mode
ECC poison                    DTCM/ITCM load, partial store,            ctrl_ecc
                              full-store clear, poisoned fetch; fetch
                              outside the ITCM
AXI4 paths                    memory and device windows, every size,    ctrl_axi, cmp_axi
                              SLVERR on load and store (precise on the
                              control core, imprecise for compute
                              stores)
access time-out               mtimeout reset value, late register       ctrl_timeout
                              answer, late AXI4 B and R, target that
                              never answers, time-out disabled
firewall and map (compute)    ITCM write, private window, AMO regions,  cmp_firewall
                              fetch from DTCM/device, unmapped
fence reserved fields         FENCE and FENCE.I with rs1 = x9 holding   cmp_fence_rs1,
                              0x1234_5677, and with rd = x9 too,        cmp_fence_rs1_stress
                              between stores and loads of the memory    (server-main)
                              window and the DTCM; no register change,
                              no fault, no assertion (``LsuReqAligned``)
hazards                       ALU/load/mul/div/CSR/link forwarding,     cmp_hazard (Q, M),
                              younger write wins, store data            cmp_hazard_no_replay
                              forwarding
division with flushes         divide after taken branch/jump/trap,      cmp_divflush (Q, M),
                              before a mispredict, overwritten result,  cmp_divflush_stress
                              shared divider
multithreading                all harts on one program, stalls, misses  every compute test,
                              and replays at high rates                 cmp_rand_1_stress
TMR voting                    upset in one copy: no result change,      ctrl_tmr_inject, ctrl_tmr
                              counted; mtmrerr exact
voter self-test               injection into each voted register and    ctrl_tmr_cnt
                              with two bits, mtmrerr cleared, mtmrthr
                              threshold interrupt
triggers                      execute, load, half-word load and store   ctrl_trig, cmp_trig
                              with breakpoint exception and with
                              enter-debug halt
debug halt and access         halt at reset, abstract register          cmp_dbg
                              read/write, single step, dcsr and CSRs
single step end, stepie       step onto a parity stop, step of a        cmp_dbg_perr, cmp_stepie,
                              stopped or quiesced hart, halt request    ctrl_stepie
                              in a step; interrupts masked unless
                              dcsr.stepie (both cores)
hart restart                  quiesce, reset, release at the boot pc    cmp_restart,
                              under other harts' traffic, from a debug  cmp_restart_stress
                              halt
register-file parity          stop before commit, event contents,       cmp_rf_parity,
                              halted; store data, branch rs2, JALR      cmp_rf_parity_clean,
                              base, divisor; both sources; forwarded    cmp_rf_store, cmp_rf_branch,
                              reads unchecked; no request after the     cmp_rf_jalr, cmp_rf_div,
                              stop; valid-bit copies                    cmp_rf_parity_both,
                                                                        cmp_rf_fwd, cmp_rf_valid,
                                                                        cmp_rf_valid2
register-file injection       inj_i bit inside and past the word,       cmp_rf_inject
                              inj_done, stop with event
register-file scrubber        an unread register's data bit and valid   cmp_rf_scrub,
                              copy reported once within the bound, no   cmp_rf_scrub_clean; event
                              stop, none after a write, again after a   format and once-per-upset
                              new upset; injection found by the sweep   in every compute test
CRC32 (reference paper, V.C)  256-entry table, expected from zlib       ctrl_crc32, cmp_crc32,
                                                                        cmp_crc32_one_hart (Q, M)
streaming loads               eight independent loads per iteration,    cmp_stream (Q, M)
                              16 KB
Zilsd LD and SD               alignments, x0, odd registers, faults,    cmp_zilsd,
                              scoreboard and forwarding of pairs, TCM,  cmp_zilsd_one_hart,
                              memory and device windows, with LW/SW     cmp_zilsd_stress,
                                                                        cmp_zilsd_rand_1-2
mispredicts on every hart     overlapping flushes of all harts          cmp_mispred (Q),
                                                                        cmp_mispred4
divider sharing               fairness and claim order on every claim,  cmp_divfair, cmp_divkill,
                              kill of a claimed division while others   cmp_divkill_stress,
                              wait, kill at issue keeps the turn        cmp_divissue
random streams                dv/gen seeds 1-3 per core, traps, loops   ctrl/cmp_rand_1-3 (Q, M)
============================  ========================================  ============================

Not covered here: the debug module itself (the core testbenches drive the cores' debug ports
directly), abstract access to control-core CSRs other than mscratch, single step from a trigger
halt on the control core, the hart run controller itself (``cmp_restart`` drives the hart
control lines as its page describes), the carry of the 64-bit counters near the wrap of a
32-bit half, instruction-cache ``err`` from bus errors, compute-hart device-window faults, and
cross-hart data exchange (the model steps harts in retirement order, which is exact only for
harts that share no data while running). The bandwidth and IPC figures are measured by the
top-level benchmarks; ``cmp_stream`` and ``cmp_crc32`` are their kernels.

Top level
---------

The top-level testbench (``dv/tb/top``, module ``tb_top``) runs whole-complex programs on
``idscp_top`` in both shipped configurations. Its tests are listed in ``dv/tb/top/tests.list``
(boot, demonstration, CRC32, streaming and the benchmarks), ``tests_restart.list`` (hart
restart, context hand-over, watchdog recovery; probes and checks in ``tb_top_restart.svh``),
``tests_errors.list`` (error injection, logging, scrubber, subordinate lock, poison;
``tb_top_errors.svh``) and ``tests_xbar.list`` (the peripheral crossbar with a register target
that answers after the control core's time-out; ``tb_top_xbar.svh``). Each feature file adds
its probes, stimulus and checks for the tests it names and an end-check function that the end
of every test calls:
``tb_top_irq_dbg.svh`` for the interrupt and debug tests of ``tests_irq_dbg.list``,
``tb_top_mh.svh`` for the multi-hart directed tests, ``tb_top_xbar.svh`` for the crossbar tests,
``tb_top_ctx_src.svh``, the queue's source-buffer order in every test (`Context source-buffer
ordering`_), and ``tb_top_retire.svh``, the retirement comparison of every test
(`Top-level retirement comparison`_).

Testbench
~~~~~~~~~

* ``clk_core`` at 400 MHz and ``clk_aon`` at 100 MHz with a random phase; ``rst_aon_ni`` is
  released first and ``rst_core_ni`` some cycles later.
* ``m_axi``: the AXI4 memory agent (``dv/env``), a sparse memory preloaded with the compute
  image at its SoC addresses (``+mem_win_base``, default ``0x10_8000_0000``: the mapping the
  programs program into ``MEM_WIN_BASE``). Read and write latency ``+axi_lat`` (default 3
  cycles, 20 with ``+bench``); random ready/valid back-pressure on every channel with
  probability ``+axi_bp`` percent (default 80, 100 = none with ``+bench``); responses out of
  order across IDs. A test may have the agent hold one chosen burst after its first beat while
  the other IDs' bursts go on (read data of different IDs interleaved, as AXI4 allows), until
  the testbench releases it (``top_rst_refill``).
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
* APB agent (``idscp_apb_agent``) on the APB4 debug port: the debugger of ``top_dbg``, and a
  control-core store of a hart index *h* to ``RST_DBG_HALT`` (``0x4000_0040``,
  ``tb_top_restart.svh``) makes it write the debug module's HALT register with the bit of that
  compute hart (*h* + 1). Its monitor feeds the retirement comparison. The testbench devices
  of the feature files have distinct addresses.
* Interrupt agent (``idscp_irq_agent``) on the 64 interrupt sources, with two testbench
  devices in the device window that any core may store to: ``TOP_IRQ_RAISE``
  (``0x4000_0010``; bits 5:0 source, bit 7 edge, bits 23:8 delay in cycles) makes the agent
  raise that source, ``TOP_IRQ_ACK`` (``0x4000_0014``; bits 5:0 source) acknowledges it in the
  next cycle (a level source drops). The raise cycle of each source is kept for latency
  figures. No program in the repository stores to these devices yet.
* Cycle watchdog (``+max_cycles``, default 3,000,000 core cycles). The verdict is one line
  ``TEST PASSED`` or ``TEST FAILED: <reason>``.

Top-level retirement comparison
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every retirement record of the control core and of every compute hart is compared, in every
top-level test, with the reference model (``idscp_model_complex``, section `Reference model`_)
by the scoreboard ``tb_top_retire_sb`` (``dv/tb/top/tb_top_retire.svh``). The model's memory
holds the same images as the DUT (the boot-loaded TCM part and the preloaded memory-window
part, at hart addresses). For each record the context's model is stepped (an interrupt record
is checked as enabled and pending on the context's interrupt lines of the last four cycles and
then entered) and the two records are compared with ``idscp_model_retire::compare`` (pc, trap,
cause and tval, instruction, register write, memory access and store data). The model
predicts ``mcycle``, ``minstret`` and ``mip`` as in the core testbenches. A mismatch fails the
test; the end of every test prints the records compared per context. The SEU testbench
(``dv/tb/seu``) compiles the comparison out: an upset may change a compute hart's stream,
which its campaign counts as an outcome.

What the instruction set alone does not predict comes from the specification's sources of it,
never from a compute hart's internal state:

* **Hart reset, restart and release** (the hart run controller page, "Restart sequence"). The
  shadow ``tb_top_hrc_shadow`` keeps ``HART_BOOT_PC``, ``HART_RESTART_PC`` and the ``RESTART``
  writes from the control core's own store records to the controller's block. The cycle of a
  reset and of a release is the controller's reset line to the compute core (``rst_req`` of
  ``hart_ctrl_o``, a unit boundary). A hart's first record after a release starts a new stream:
  its model is reset to ``HART_RESTART_PC`` after a restart sequence or ``HART_BOOT_PC`` after a
  release by ``HART_CTRL.RST``, with its counters from the release cycle; the ``boot_pc`` the
  controller presented in the hart's last reset cycle must equal that pc.
* **Register-load hand-over** (the context transfer queue page, "Register loader"). The shadow
  ``tb_top_ctq_shadow`` takes each ``CONFIG`` write with LOAD from the control core's records:
  destination harts, ``COUNT``, and the words, read from the model's memory at ``SRC_ADDR``
  (SRC) or taken from the control core's ``DATA`` pushes. Each acknowledged write of a loader
  on its channel to the debug module (``ctx_dbg_req`` with ``reg_we``) must be the next word of
  the context to the next register (word *i* to x(*i* + 1), the last word to the pc); the
  context's value is applied to the model before the hart's next record. A hart reset drops
  the writes still queued for the hart (its state is lost), but each loader write among them is
  first checked against the context in the same way; a write still queued at the end of the
  run fails the test.
* **Interrupts**: the interrupt inputs of the two cores (``ctrl_irq``, ``cmp_irq``) are the
  lines of the model's interrupt-window check.
* **Debug** (the debug module page). Halts and single steps change no commit stream. From the
  APB agent's monitor, ``tb_top_dbg_shadow`` applies abstract register writes (GPRs, the resume
  pc, the CSRs 34 to 41) once the debugger's ``ABS_STATUS`` read shows them done without error,
  gives the control-core model its trigger registers, arms the breakpoint-exception triggers of
  the compute harts (the compute-hart model has no trigger registers: the scoreboard enters a
  breakpoint trap at an armed trigger's address as the trigger's exception, and an instruction
  that an armed trigger matches but that retired without the trap is a mismatch),
  suppresses triggers on the first instruction after a ``RESUME``, and writes system bus writes
  into the memory window into the model's memory.
* **Volatile ranges**, the only loads whose value is taken from the DUT's record (the record is
  counted as a DUT value), because another agent writes these words while the reading hart runs:

  - the peripheral region ``0x0200_0000``-``0x0200_FFFF`` and the device window
    ``0x4000_0000``-``0x7FFF_FFFF`` (device and register reads, as in every testbench);
  - the shared DTCM block, 512 bytes from the first byte past the control core's private
    window (``0x0010_8000``-``0x0010_81FF`` in server-main, ``0x0010_0400``-``0x0010_05FF`` in
    bringup-min): mailboxes, start counts, restart, interrupt and error logs and the words the
    testbench's error devices reply with, written by the control core, the compute harts and
    the testbench;
  - ``0x8004_0400``-``0x8004_05FF`` in the memory window: the words the debugger of
    ``top_dbg`` writes by system bus access while the control core polls them.

  Everything else is predicted, including the argument block (written by the control core
  before it releases a hart) and every memory-window word; the streaming regions (``0x8010_0000``
  + *h* * 68 KB, 64 KB each), which no image writes, hold the memory agent's background
  pattern in the model's memory as in the agent's.

Tests compared in part, and tests not compared, and why:

* ``top_err_*``: compared, but an access-fault trap (cause 1, 5 or 7) of the DUT at the
  model's pc is entered in the model as the DUT reports it (counted as a DUT value): these
  tests inject check-bit errors through the error management unit's injection registers and
  poison AXI4 beats from the testbench, and the model holds neither check bits nor the
  testbench's poison. Which access faults occur is checked by the tests' own records and
  counts (`Error tests (tests_errors.list)`_), not by the comparison. Likewise the control
  core's mip bit 16 counts as possibly high when the DUT reads it high or takes its interrupt:
  the core's own voter-threshold interrupt shares the bit, and the model takes the voter count
  (``mtmrerr``) from the DUT. The words the testbench writes through the AXI4 subordinate for
  the program (``err_sub_write``) are written into the model's memory once answered OKAY.
* ``top_seu_*`` (``dv/tb/seu``): not compared, see above.

What ran (2026-12-19, on a shared machine): ``IDSCP_NPROC=2 python3 dv/run_tests.py --tb top
--jobs 2``, all 55 lines passed with the comparison on: 8,340,574 records compared in all, of
which 588,776 took a value from the DUT (device, register and volatile loads, identification
CSRs, the error tests' 21 access faults), 165 hart releases followed, 779 register-loader
writes checked against their contexts; the QEMU comparisons of ``top_demo`` and ``top_crc4``
passed in both configurations (34,375 records a hart). ``python3 dv/run_tests.py --tb seu``:
all six lines passed. While it was being brought up, the comparison found a race in the
restart programs (the compiler moved the last stores of the context past the queue's
``CONFIG`` write, so that the source reader could read a word before it was written; fixed
with a compiler barrier in ``top_rst_lib.h``), which the programs' own checks had not seen.

Multi-hart programs give every hart its own work: in ``top_crc4`` and ``top_rst_*`` every hart
runs CRC32 over its own buffer (its own bytes, on its own stack); in ``top_irq``, ``top_dbg``
(harts 1 and up), ``top_one_irq`` and ``top_hart_ctl`` hart *h* runs kernel *h* of
``dv/tests/cases/top_cmp_kernels.h``: table-driven CRC32 (hart 0), Fletcher-32 over 16-bit words
(hart 1), a mix of multiply, divide, remainder, shifts and data-dependent branches driven by
xorshift32 (hart 2) and bitwise CRC32 (hart 3), each over its own static buffer with its own
seed; the expected results come from ``top_expected.py`` (Python, from the header's
description).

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
  ``top_demo`` and ``top_crc4`` are also compared with QEMU, every compute hart on its own
  (``dv/scripts/qemu_compare.py``): the CRC32 work of a hart (``crc_run`` of
  ``top_cmp_crc.h``, on a stack place fixed per hart) sits at the same addresses in the compute
  image and in the variant ``top_<name>_q<k>_cmp`` with the hart fixed to *k*, which QEMU runs
  alone; the hart's records from ``crc_run`` to ``crc_done`` must equal QEMU's, and the variant
  must pass in QEMU (its result equal to ``TOP_CRC_EXPECTED_<k>``). The control core's stream
  is not compared with QEMU: it polls mailboxes and registers whose timing QEMU does not have.
``top_stream`` (both configurations)
  Every hart sums the 32-bit words of its own 64 KB region from ``0x8010_0000 + h * 68 KB``
  (four times the server-main data cache; 4 KB apart beyond their size so that harts
  streaming in step do not fall into the same cache sets; never written, so the memory agent
  returns its address-derived background pattern) and writes the sum to its mailbox. The testbench
  takes each sum from the hart's mailbox store in the trace and compares it with the sum it
  computes from its own memory model.
``top_stream_ld`` (both configurations)
  The stream kernel: as ``top_stream``, with every hart loading its whole region through
  register-pair loads (Zilsd ``LD``, written with ``.insn``), 16 per loop iteration into eight
  register pairs, 128 bytes per iteration, then two additions, one ``ADDI`` and one branch
  (20 instructions per 128 bytes, so that the loads, not the arithmetic, bound the loop). The
  hart's result is the 32-bit sum of the last two words of every 128-byte block, which the
  testbench checks from its memory model; every loaded pair is checked by the top-level
  retirement comparison. Compared with the reference model only (QEMU here has no Zilsd).
``top_one_irq`` (both configurations)
  Every compute hart runs its own kernel with only its software interrupt enabled; once the
  last hart has done 40 kernel units the control core sets that hart's ``MSIP`` in the
  interrupt controller. Expected: exactly one interrupt record (cause 0x8000_0003) on the last
  hart and none on the others (testbench, ``tb_top_mh.svh``, and the program's own logs); the
  other harts, not yet done, retire between the rise of the hart's ``msip`` line at the compute
  core and 100 cycles after its interrupt record; every kernel result right. The retirement comparison checks
  that the interrupt was enabled and pending when taken and that the other harts' streams are
  the model's.
``top_hart_ctl`` (both configurations)
  Hart control during a run, through ``HART_CTRL``, while every hart runs its own kernel:
  ``FETCH_EN`` of hart 0 cleared and set three times (the program checks that hart 0's progress
  does not move while paused; the testbench that ``fetch_en`` falls three times, that hart 0
  retires nothing from 100 cycles after each fall until the rise, and that another hart
  retires meanwhile); the last hart reset with ``RST`` and released (start count 2; the
  testbench requires exactly two releases, each followed by a first record at ``0x8000_0000``);
  hart 1 rewrites a two-instruction function in the memory window three times, executes
  ``FENCE.I`` and calls it, which must return the value just written (the model fetches from
  its own memory, so the comparison checks the new code too). Every kernel result right.
``top_devcnt_dbg`` (both configurations)
  A device access is performed only for an instruction that retires it (:doc:`units/lsu`,
  "Uncached accesses"; :doc:`units/cmp_pipeline`, "Hart control and debug"). Every compute hart
  reads its ``top_devcnt`` counter register (a device behind the AXI4 memory agent, here at
  24 cycles of latency, whose every accepted AR returns a new count) 160 times through one
  uncompressed load, whose pc it stores to a mark word; the debugger halts hart 0 at random
  times (0 to 150 cycles after each resume, at most 80 halts), and a halt whose ``dpc`` is that
  load is resumed past it with its destination ``a5`` written 0 through abstract writes (the
  instruction skipped, as a debugger that resumes elsewhere does; the retirement comparison
  follows the writes). Expected: every
  hart's values 1 to its last one read exactly once (program: a bus read made for a skipped
  instruction leaves a value unseen), the last value equal to the bus reads of the counter
  (testbench, ``tb_top_devcnt.svh``), at least 12 halts, and at least 4 halts requested while
  hart 0's counter read was on the SoC port (``tb_top_devcnt_dbg.svh``). Ran 2026-12-20 (both
  configurations, with ``top_devcnt`` and the ``top_stream`` lines): passed, 80 halts, 7
  (server-main) and 12 (bringup-min) with the read on the bus, 10 and 8 loads skipped. The
  design before the rule (the data-cache change only, with this testbench and these programs)
  fails it in server-main: ``devcnt: hart 0 result bad00013 (values read twice or never)``
  (19 values unseen for 22 skips), the control core exiting with code 40.
``top_fencei`` (both configurations)
  Rewritten code in the memory window (cacheable; the instruction cache serves it) made
  visible to compute hart 0, the only hart released. Hart 0 calls a two-instruction function
  ``addi a0, zero, v; jalr zero, 0(ra)`` in a code buffer eight times, with a new *v* each
  round. Rounds 0 to 3: the hart rewrites the buffer with its own stores and executes
  ``FENCE.I`` before the call. Rounds 4 to 7: no ``FENCE.I``; the control core rewrites the
  buffer over its uncached AXI4 path (reading it back until the new words are there), writes
  ``ICACHE_CTRL.INV``, waits for ``BUSY`` to fall, then lets the hart call. The rounds run back
  to back from one function whose lines fall into other cache sets than the buffer's in both
  configurations, so the buffer's old line stays cached from one round to the next and only an
  invalidation removes it. Expected, from the RISC-V unprivileged specification ("Zifencei")
  and the register description (``ICACHE_CTRL``): every round returns its own *v*; the
  retirement comparison (the model fetches from its own memory) checks every executed
  instruction too.
``top_dtcm64`` (both configurations, ``tests_dtcm64.list``)
  Compute hart 0 reads one DTCM block 1,500 times with a Zilsd ``LD`` (written with ``.insn``)
  while the control core rewrites the block's two words with 32-bit stores, word 0 = *k* first,
  then word 1 = ~*k*, for *k* = 1, 2, ...; memory therefore only holds (*k*, ~*k*) or (*k*,
  ~(*k* - 1)). Between its reads the hart writes a block of its own with one ``SD`` and reads it
  back. Expected (program and testbench, ``tb_top_dtcm64.svh``, at the TCM's compute data port):
  every block read is one of the two states (no torn pair), every access to the two blocks is
  one 8-byte request with all eight strobes (one issue), every ``SD`` reads back, and at least
  100 control-core writes to the block fall between the first and the last block read. The
  retirement comparison takes the block's loads from the design (volatile range). Compared with
  the reference model only (QEMU and gcc here predate Zilsd).
``top_axprot`` (both configurations; ``top_axprot_ctrl.c``, control core alone)
  AxPROT of the control core's AXI4 accesses (the integration guide, "AXI4 manager"; the
  control-core page, ``mstatus.MPRV``): the control core stores a word to the device window
  (``0x4006_0000`` + *off*) and to the memory window (``0x8006_0000`` + *off*) and loads each
  back, in machine mode (*off* 0x00), in machine mode with ``mstatus.MPRV`` = 1 and MPP = U
  (0x10) and in user mode (0x20, entered by MRET, left by ECALL), with PMP entries giving user
  mode R and W over 64 bytes at each address and R and X over the ITCM. The program checks
  each load and the ECALL. The testbench (``tb_top_axprot.svh``) checks AxPROT of every AR and
  AW at the manager port against the AXI4 manager page: the control core's ID class 001, but
  000 at the four words accessed with user privilege; the instruction refills 110, the
  load-store unit's classes 010, the debug module 001; and exactly one AR and one AW at each
  of the six words. On the design before the manager passed the control core's bit 0 it
  failed in both configurations with ``axprot: AW id 00 at 1040060010 prot 001, expected 000``
  (the MPRV store to the device word) and the same for the other seven user-privilege accesses.
``top_itcm_fair`` (both configurations, ``tests_itcm.list``, ``+no_retire_cmp``)
  Every compute hart fetches from the ITCM while the control core does. The testbench writes
  the TCM image itself (``tb_top_itcm_fair.svh``): the control core's ``j .`` at ITCM address 0
  and, for hart *h*, at ``0x2000 + 0x800 h`` (``0x400 + 0x200 h`` in the 4 KB ITCM of
  bringup-min) a prologue that points ``s1`` at a DTCM word of the hart's own and clears
  ``s2``, then the loop ``addi s2, s2, 1; sw s2, 0(s1); j loop``; the requester agent writes
  each hart's ``HART_BOOT_PC`` and releases it over the subordinate; ``TCM_STARVE_LIMIT`` keeps
  its reset value *L* = 8. Expected, from the retirement records: every store of a hart to its
  word carries the value of the one before plus 1, and each hart's stores in the 10,000 cycles
  that start 5,000 cycles after the release reach the least progress the bounds allow:
  10,000 / (3 *F* + 3 ``NumHarts``) iterations, *F* = 2 + ``NumHarts`` *W* + ``NumHarts`` + 2
  with *W* = *L* + 4 (:doc:`units/tcm`, "Arbitration": ``cmp_if`` with no compute data read
  of the ITCM and no write to it; :doc:`units/icache`, "ITCM bypass": the wake within 2 +
  ``NumHarts`` *W* cycles; the front end's new request within ``NumHarts`` + 1 cycles and its
  answer one cycle later; two fetch words per iteration and one more after a mispredicted jump;
  one issue slot in ``NumHarts`` cycles per instruction): 55 in server-main, 104 in
  bringup-min. The reference model does not see the subordinate's register writes, so the
  retirement comparison is off.
``top_itcm_fair_dtcm`` (both configurations, ``tests_itcm.list``, ``+no_retire_cmp``)
  ``top_itcm_fair`` with DTCM traffic: the control core runs ``sw zero, 64(a0); j 1b`` (a
  word store to DTCM bank 0 in every loop, ``a0`` the DTCM base), and each hart's loop loads
  its word back (``addi s2, s2, 1; sw s2, 0(s1); lw s3, 0(s1); j loop``). Expected: the
  stores as in ``top_itcm_fair``, and each hart's iterations in the window reach 10,000 /
  (3 *F* + 4 ``NumHarts`` + 2 *D*), *D* = ``NumHarts`` ((*L* + 2) *P* + *R*) the bound of a
  refused DTCM access (:doc:`units/tcm`, "Arbitration"; :doc:`units/lsu`, "TCM turn"; *R* = 4,
  the urgent scrubber's holding, no busy bank from word stores) with the replay loop *P* = *F*
  + ``NumHarts`` + 4 (the replay response and the wake, the re-fetch, the thread select and the
  two stages to the memory stage; 64 in server-main, at most ``TcmTurnTimeout`` as the bound
  needs) and *F* as above: 1 in server-main, 6 in bringup-min.
``top_itcm_ld_fair`` (both configurations, ``tests_itcm.list``, ``+no_retire_cmp``)
  A hart whose loop loads from the ITCM, its refused load presented only once per replay loop,
  while the other harts fetch from the ITCM and the control core runs from it. The testbench
  writes both images (``tb_top_ld_fair.svh``): hart 0 runs from the memory window, its code
  served by the memory agent (``loop: lw t0, 0(t3); addi s2, s2, 1; sw s2, 0(s1); j loop`` at
  ``0x8420_0000``, ``t3`` the ITCM word ``0x7F00``, ``0x700`` in bringup-min); the other harts
  run ``top_itcm_fair``'s loop from the ITCM; the control core runs ``j .`` or one or two
  ``nop`` and a jump at ITCM address 0. The requester agent writes ``MEM_WIN_BASE``, writes
  ``TCM_STARVE_LIMIT`` (the lines: 1, 3, 5 and the reset value 8 in server-main; 1, 3 and 8 in
  bringup-min; each with the three control-core loops), reads both back and releases the harts.
  Expected: every store of a hart to its counter carries the one before plus 1, every load of
  hart 0 returns the word the image holds, and each hart's iterations in the 8,000 cycles that
  start 5,000 cycles after the release reach the least progress the bounds allow: for hart 0
  8,000 / (*DI* + 4 *F0* + 4 ``NumHarts`` + 5), *DI* = (*L* + 2) *P0* + 8 (:doc:`units/tcm`,
  "Arbitration", *R* = 8 in the ITCM; :doc:`units/lsu`, "TCM turn": hart 0 is the only compute
  reader of the ITCM, so always its turn hart), the replay loop *P0* = ``NumHarts`` + 8 and a
  fetch word from the cache *F0* = ``NumHarts`` + 4 (:doc:`units/cmp_frontend`, "Pipeline");
  for the other harts 8,000 / (3 *F* + 3 ``NumHarts``) with *W* = *L* + 2 *P0* + 10 (``cmp_d``'s
  and the scrubber's holdings before ``cmp_if``); their DTCM stores meet no other requester. At
  *L* = 8 that is 44 and 14 iterations in server-main, 55 and 31 in bringup-min. On the design
  before the bank reservation it failed ``TCM_STARVE_LIMIT`` 3, 5 and 8 with ``j .`` in
  server-main (``ld_fair: hart 0 made 0 iterations in 8000 cycles, at least 44 expected (limit
  8, 0 nops)``), and 1, 3 and 8 with ``j .`` and 1 with one ``nop`` in bringup-min.
``top_dtcm_ld_fair`` (both configurations, ``tests_itcm.list``, ``+no_retire_cmp``)
  ``top_itcm_ld_fair`` with hart 0's load from a word of DTCM bank 0 while the control core
  streams byte stores (read-modify-writes, whose pending write makes the bank busy) to that
  bank: ``lui a0, %hi(DtcmBase); 1: sb zero, 64(a0)``, zero to three ``nop`` and ``j 1b``, so
  that the busy cycles fall in different phases of hart 0's replay loop (limits 1, 3, 5 and 8
  in server-main, 1 and 8 in bringup-min, each with the four loops). Expected: the same
  checks, with *W* = *L* + 4 and every DTCM access granted within *D* = ``NumHarts`` ((*L* + 2)
  *P* + 4) cycles, *P* = *F* + ``NumHarts`` + 4 (:doc:`units/tcm`, "Arbitration";
  :doc:`units/lsu`, "TCM turn"): 8,000 / (2 *D* + 4 *F0* + 4 ``NumHarts`` + 5) iterations for
  hart 0 and 8,000 / (3 *F* + 3 ``NumHarts`` + *D*) for the others, 1 and 2 at *L* = 8 in
  server-main, 5 and 9 in bringup-min. On the design before the bank reservation every line
  with one ``nop`` failed in both configurations, every hart without an iteration (the others
  wait behind hart 0's TCM turn): ``ld_fair: hart 0 made 0 iterations in 8000 cycles, at least
  1 expected (limit 8, 1 nops)``.
``top_itcm_sub_stream`` (both configurations, ``tests_itcm.list``, ``+no_retire_cmp``)
  A hart whose code and load are in the ITCM while the SoC reads the ITCM over the AXI4
  subordinate in every cycle. The testbench writes the TCM image (``tb_top_sub_stream.svh``):
  hart 0 at ``0x2000`` (``0x400`` in bringup-min) runs ``loop: lw t0, 0(t3); addi s2, s2, 1;
  sw s2, 0(s1); j loop`` with ``t3`` the ITCM word ``0x7F00`` (``0x700``) and ``s1`` its DTCM
  counter; with ``+sub_stream_harts`` the other harts run ``top_itcm_fair``'s loop from the
  ITCM, else they stay in reset; the control core runs ``j .`` at ITCM address 0, or with
  ``+sub_stream_no_ctrl`` is never started (``ctrl_fetch_en_i`` stays low and the harts are
  released over the subordinate). The requester agent writes ``TCM_STARVE_LIMIT`` (1, 4 and 8,
  each with and without the control core and the other harts: 12 lines per configuration),
  reads it back, releases the harts and streams 16-beat INCR reads of 32-bit beats (AxPROT 0)
  over ``0x6000`` to ``0x6FFF`` (``0x800`` to ``0xBFF``), which the boot load fills with a
  pattern: a new AR whenever fewer than three are outstanding, no valid gaps, RREADY high, until
  the window ends; then it quiesces the harts and the bursts drain. Expected: every beat returns
  the image's word with OKAY, RLAST on the sixteenth; the subordinate's TCM port requests the
  ITCM in every cycle of the window (:doc:`units/bus_sub`, "Timing"); every store of a hart to
  its counter carries the one before plus 1, every load of hart 0 returns the image's word, a
  hart left in reset retires nothing, and each running hart's iterations in the 8,000 cycles
  that start 5,000 cycles after the release reach the least progress the bounds allow: for
  hart 0 8,000 / (*DI* + 4 *Fw* + 4 ``NumHarts`` + 5), *DI* = (*L* + 2) *P* + 8
  (:doc:`units/tcm`, "Arbitration", *R* = 8 in the ITCM; :doc:`units/lsu`, "TCM turn": hart 0
  is the only compute reader of the ITCM), with the replay loop *P* = *F* + ``NumHarts`` + 5,
  whose re-fetch waits as a compute fetch, *F* = 2 + ``NumHarts`` *W* + ``NumHarts`` + 2 and
  *W* = *L* + 12 (``cmp_if`` behind the scrubber's and ``cmp_d``'s holdings;
  :doc:`units/icache`, "ITCM bypass"), and a fetch word at the head within *Fw* = *F* +
  ``NumHarts`` + 2 (:doc:`units/cmp_frontend`, "Pipeline"); while ``cmp_d`` holds, its
  replay's fetches are granted in its place within 3 cycles, so its loop, 5 ``NumHarts`` + 9
  cycles, is within ``TcmRsvTimeout`` as the bound needs (checked); for the other harts
  8,000 / (3 (*Fw* + ``NumHarts``) + 2). At *L* = 1, 4 and 8 that is 16, 9 and 5 iterations for
  hart 0 and 37, 32 and 27 for the others in server-main, 28, 17 and 10 and 68, 59 and 50 in
  bringup-min. The specification bounds no share of the subordinate while the control core
  fetches from the ITCM, so the stream's throughput is only reported. On the design before
  grants in the holder's place every line failed in both configurations, hart 0 with at most
  one iteration (``sub_stream: hart 0 made 0 iterations in 8000 cycles, at least 5 expected
  (limit 8, control core at `j .`, hart 0 alone)``).
``top_bench_ipc1``, ``top_bench_ipc4``, ``top_stream_bench``, ``top_stream_ld_bench`` (server-main, ``+bench``)
  ``top_demo``, ``top_crc4``, ``top_stream`` and ``top_stream_ld`` at 20-cycle AXI4 latency
  without back-pressure, with the benchmark lines below. A wrong result fails these tests, and
  so does a missed target (``top_bench_ipc1``: ``crc32_ipc_1hart`` at least 0.55;
  ``top_bench_ipc4``: ``crc32_ipc_4hart`` at least 0.85; ``top_stream_ld_bench``:
  ``stream_bytes_per_cycle`` at least 4) or a benchmark whose measurement window is not found
  (the CRC32 window of one hart or of four harts, the streaming window). ``top_rst_bench_bcast``
  fails past 200 cycles and ``top_err_ue6_bench`` past 6 cycles likewise.

QEMU comparison of the top-level programs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A compute hart's work is compared with QEMU where it stays within QEMU's model: RV32IMAC, no
Zilsd, no interrupt, no poison or injected error that reaches the hart, no read of a device,
register or word that another agent writes, and no access to the DTCM, the peripheral region
or the device window (QEMU's spike machine has memory in the memory window only). The
comparison covers a kernel window of each hart (``dv/scripts/qemu_compare.py``, the lines
marked ``qemu`` in the top-level lists): from the hart's first record at the window's first
symbol to its first record at the second, against QEMU's run of the variant
``top_<name>_q<k>_cmp``, which runs hart *k*'s kernel alone at the same addresses and must pass
in QEMU with the result that ``top_expected.py`` computes. The variants of ``top_dbg``,
``top_err_poison`` and ``top_err_cache`` are the same image as the DUT's, code and data at the
same addresses, except the initial value of one word (``qemu_hart``) that main reads at run
time; each kernel runs on a stack place fixed per hart, so that its stack accesses have the
same addresses in both runs. A hart named in the image's ``qemu_skip_mask`` (its work is not
the kernel) is left out; every other hart with records must have a complete window.

==========================  ==================================================================
test (configurations)       QEMU comparison
==========================  ==================================================================
``top_demo``, ``top_crc4``  every hart's CRC32 (``crc_run`` to ``crc_done``)
(both), ``top_bench_ipc1``,
``top_bench_ipc4``
``top_dbg`` (both)          harts 1 and up: their kernels (``kernel_main`` to
                            ``kernel_done``), halted, stepped and resumed at random by
                            the debugger; hart 0 runs the debugger's directed sequence
                            (abstract writes of registers and the pc, triggers): not
                            compared
``top_err_poison`` (both)   every hart's CRC32 (``err_crc_main`` to ``err_crc_done``),
                            after hart 0's poisoned load, which is not compared
``top_err_cache`` (both)    hart 0's CRC32, fetched through the instruction cache whose
                            lines the injections invalidate (corrected without a trap);
                            its first loads read words the control core wrote: not
                            compared
``top_boot``,               no compute image
``top_err_tcm``,
``top_err_ue6_bench``,
``top_err_voter``,
``top_err_scrub``,
``top_err_lock``,
``top_err_subrd``
``top_stream``,             not compared: the harts load the memory agent's background
``top_stream_bench``        pattern, which no image holds, and report to the DTCM
``top_stream_ld``,          not compared: Zilsd (QEMU here has none)
``top_stream_ld_bench``
``top_one_irq``             not compared: an interrupt on the last hart, and every hart's
                            kernel loop stores its progress into its DTCM log each unit
``top_hart_ctl``            not compared: the same DTCM progress stores in the loop; the
                            control core resets and pauses harts during the run
``top_devcnt``,             not compared: the harts read a testbench device (the counter
``top_devcnt_dbg``          registers), and the debugger skips loads of ``top_devcnt_dbg``
``top_fencei``              not compared: the control core rewrites the code that hart 0
                            runs, and the two hand over the rounds through the DTCM
``top_irq``,                not compared: interrupts taken inside every hart's kernel
``top_irq_bench``
``top_err_rf``              not compared: every hart is stopped by a register parity error
``top_err_badreg``          not compared: hart 0's accesses to the error management unit
                            (access faults); the other harts only report
``top_err_ctq``             not compared: hart 0 reads the context transfer queue
``top_err_wrongpath``       not compared: poison on hart 0's loads
``top_rst_*`` (all eight)   not compared: restarts and hand-overs by the control core,
                            contexts loaded into the registers, watchdog heartbeats
                            (stores to the watchdog) inside the CRC32 passes, queue reads
==========================  ==================================================================

What ran (2026-12-19): every variant was built and run in QEMU and passed (``top_dbg_q2_cmp``
68,282 retirements to its tohost, ``top_err_poison_q1_cmp`` 25,759, ``top_err_cache_q0_cmp``
25,938; ``dv/scripts/qemu_trace.py --core cmp``); the disassembly of each DUT compute image and
of its variants is identical. ``qemu_compare.py`` was checked on a synthetic trace (QEMU's own
stream of ``top_err_cache_q0_cmp`` as compute hart 0, with 50 records of hart 1, which the
image's ``qemu_skip_mask`` leaves out): passed with 24,612 window records, and failed on the
same trace with one store value changed. Not run: the top-level lines marked ``qemu`` against
the DUT, and the ``top_dbg``, ``top_err_poison`` and ``top_err_cache`` lines with the programs
as they now are (the kernel on its fixed stack place): the top-level testbench's build did not
finish on the shared machine that day.

The control core's programs are not compared with QEMU at the top level: every one of them
probes the identification and configuration registers, sets the AXI4 windows and prints
through the console in the device window from its first lines, and branches on what it reads,
which QEMU's ``none`` machine (2 MB of RAM from address 0) has no model of; the control core's
own CRC32 and the core's instruction set are compared with QEMU in the control-core
testbench (``ctrl_crc32`` and the programs marked ``Q`` above).

Restart, hand-over and watchdog tests (``tests_restart.list``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

One compute image, ``top_rst_cmp.c``, serves every test but ``top_rst_pc``: each released hart clears its done
word, counts its start, builds its CRC32 table and buffer (byte *i* = (7 *i* + 3 + *h*) mod
256) and runs ``rst_args.passes`` passes, with a heartbeat to the watchdog every 64 bytes when
asked; a restart by reset enters at ``_start`` and redoes everything, a restart with a context
enters at ``rst_ctx_entry``, which checks the context's s2-s11 (``rst_ctx_value(reg, hart)``,
``top_rst.h``) before it redoes the work. A context is 32 words, x1-x31 then the restart pc,
in the register loader's order. Options in the argument block: software hand-overs taken in
the hand-over interrupt handler, streaming before the CRC32 work, a hart that stops its
heartbeat and spins, a hart that first tries the queue accesses only the control core may
make. The control-core programs compare every hart's CRC32 with ``top_expected.py``
(``zlib.crc32``), its start count with the starts they caused and its context starts with
the hand-overs it got.

Testbench checks (``tb_top_restart.svh``, read-only probes): rising edges of each hart's
``hart_cancel`` (the hart run controller's reset phase) are counted and compared at the end with the
restarts the program makes (``top_rst_crc``, ``_wdt``, ``_bad``, ``_sw`` and the two benchmarks);
rising edges of each hart's synchronized watchdog timeout are counted; in every ``top_rst_`` test
``sys_reset_req_o`` must never rise.

``top_rst_crc`` (both configurations)
  Under the other harts' CRC32 traffic the control core restarts hart 1 with ``RESTART``
  (quiesce, cancel, release at ``HART_RESTART_PC``), hart 0 with ``RESTART_HOLD`` (released by
  clearing it), and the last hart with a register-load hand-over of a context from its private
  DTCM window (``RESTART_HOLD``, ``CONFIG`` with LOAD and SRC, hold cleared); each restart must
  come before the hart finished; the context hart must have seen the context's registers.
``top_rst_rand`` (both configurations)
  Ten restarts chosen by a fixed-seed linear congruential generator: hart, delay after the
  hart's latest start, and way (``RESTART``, ``RESTART_HOLD`` or a register-load hand-over).
  The cancel count is not compared.
``top_rst_wdt`` (both configurations)
  Watchdog recovery (watchdog page, "Recovery"): every hart beats every 64 bytes, hart 1 stops
  after its first pass and spins; the control core enables the system stage with the reset
  request and every hart's counter, kicks in its main loop and removes finished harts from
  ``HART_EN``. The timeout's firmware-first interrupt (cause 16) handler records the harts from
  the watchdog ``STATUS``; the main loop restarts each with a context from the queue and clears
  its ``HART_TIMEOUT``. Expected: hart 1 recovered exactly once from a context, one timeout
  rise on hart 1 and none on the others, one cancel rise on hart 1 only, no timeout or first
  stage left in ``STATUS``, no system reset request.
``top_rst_bad`` (both configurations)
  The hart run controller page's corner cases under CRC32 traffic: hart 0 halted by the debug
  module (APB agent) and restarted (the reset ends the halt); hart 1 put in reset with
  ``HART_CTRL.RST`` and restarted from there (no quiesce phase); hart 0 given two ``RESTART``
  writes with ``RESTART_HOLD`` back to back (one restart whether the second arrives in
  ``QUIESCE``, ``RESET`` or ``HELD``; without the hold, a restart sequence of four cycles ended
  before the second write and it started a second one, as the page allows, so the pair without
  the hold is checked only by ``hrc_restart``, where the write cycles are placed) and a
  ``RESTART`` while ``HELD``; the last hart tries a push
  and a ``CONFIG`` write to the queue at every start, each a store access fault. Every register
  access of the control core must answer without err; expected cancel rises: hart 0 three,
  hart 1 one.
``top_rst_sw`` (both configurations)
  Software delivery: 8 words to hart 1; a 12-word broadcast to every hart; a 32-word broadcast
  aborted once every hart has consumed 16 words (``BUSY`` and ``PENDING`` clear, every
  ``HART_AVAIL`` shows ABORTED with no word); a 4-word broadcast that each hart takes after
  acknowledging the abort. Each hand-over's checksum (sum = sum * 33 + word) is computed by the
  control core from the words pushed and compared with each hart's; no cancel rise.
``top_rst_held`` (both configurations)
  Abort of a 32-word register-load broadcast (LOAD, SRC, every hart) about 30 cycles after its
  start, while the loaders write: every hart with a register written must be held
  (``STATUS.HELD``) and none may resume with part of the context; harts with nothing written
  continue. Held harts are recovered alternately by a new hand-over of their own context and by
  a restart; either must clear ``HELD``. The program fails if the abort left no hart held. The
  cancel count is not compared.
``top_rst_pc`` (both configurations; ``top_rst_pc_ctrl.c``, ``top_rst_pc_cmp.c``)
  The start pc of each kind of release, with ``HART_BOOT_PC`` (the image's entry, 0x8000_0000,
  where ``main`` stores 0xA to the hart's mailbox result word in the DTCM and spins) and
  ``HART_RESTART_PC`` (``rst_pc_entry``, a 64-byte block of its own, which stores 0xB to the
  same word and spins) different: hart 0 released through ``RST``; hart 0 restarted by
  ``RESTART`` alone (``HART_CTRL`` = 0x0A); hart 0 restarted with ``RESTART_HOLD`` and released
  by clearing it in ``HELD`` (the word stays 0 while held); the last hart, never released,
  restarted from ``RST`` = 1 (no quiesce phase); then the driver's ``idscp_hart_restart`` on
  hart 0 with hold (released by ``idscp_hart_restart_release``) and on the running last hart
  without. The program clears the word before each
  restart and checks the word each start leaves, ``HART_CTRL`` = ``FETCH_EN`` and ``RUNNING``
  after each release. The testbench (``tb_top_restart.svh``) keeps its own shadow of the
  controller's pc registers from the control core's stores (the hart run controller page,
  "Restart sequence": ``HART_RESTART_PC`` after a restart sequence, ``HART_BOOT_PC`` after a
  release by ``RST``) and checks, at every fall of a hart's ``rst_req`` from the controller, that
  the hart's first instruction-cache request that the cache accepts is at that pc, and that
  each store of the hart to its result word is 0xB after a restart and 0xA after a release at
  the boot pc; hart 0 must show four releases, the last hart two, with three cancel rises on
  hart 0, one on the last hart and none elsewhere. On the design before the compute core registered ``boot_pc`` with
  ``rst_req`` it failed in bringup-min with ``start pc: hart 0 first fetch at 80000000 after its
  restart, expected 800000c0``, the word 0xA and the retirement comparison's mismatches.
``top_rst_bench_bcast``, ``top_rst_bench_restart`` (server-main, ``+bench``)
  The two restart benchmarks below. ``top_rst_bench_bcast``: a 32-word context from the
  private DTCM window to every hart (``CONFIG``: all harts, COUNT 32, BCAST, LOAD, SRC), once
  with the harts idle in WFI and once while they run their CRC32 loop; the harts resume at
  ``rst_bench_entry`` and redo their work. ``top_rst_bench_restart``: hart 0 restarted with
  ``RESTART`` while harts 1-3 stream over their regions. Results are checked at the end.

Context source-buffer ordering
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``tb_top_ctx_src.svh`` checks, in every top-level test, the firmware rule of the context
transfer queue page ("Source reader", "Buffer ordering"): from the start of a hand-over with
``CONFIG.SRC`` until ``BUSY`` falls, no write or AMO accepted at the TCM subsystem's control-core,
compute or subordinate data port may touch one of the hand-over's ``COUNT`` words at
``SRC_ADDR``. Read-only probes: the queue's start (configuration and ``SRC_ADDR`` taken at the
start) and ``BUSY``, and the three ports' accepted requests with their byte enables. Each
violation is an error line with the cycle, port, address and the hand-over's start cycle; the
end line gives the hand-overs seen and the violations.

Why: ``top_rst_rand`` (server-main) failed with exit code 23 once the control core's register
responses came one cycle later (the peripheral crossbar's response buffer). Traced on that
build: at each register-load restart the compute hart entered ``rst_ctx_entry`` with a0 =
``rst_ctx_value(10, hart)`` (``0x5EED0A00`` for hart 0) instead of ``RST_FROM_CTX``, so no
context start was counted. The control-core program had been compiled with the stores of the
context's a0, sp and gp after the ``CONFIG`` store (the context buffer is ordinary memory, the
register write a volatile access, and nothing kept the compiler from moving the one past the
other); the source reader read word 9 before the late store reached the DTCM with the slower
response, after it with the faster one. The program now has a compiler barrier before its
queue writes (``rst_ctx_start``, ``top_rst_lib.h``), and the page states the rule.

Planted bug, on a copy of the tree (the program built without that barrier, the runner's seed,
assertions on): bringup-min, ``top_rst_rand``: the check reports the three late stores (a0 at
``0x0010_0134``, sp, gp) 11 to 17 cycles after each hand-over's start, and the retirement
comparison reports the register loader's a0 (there the late store won the race, so the loader
wrote ``0x0C7C`` where the context at the ``CONFIG`` write held ``0x5EED0A00``); server-main,
the same program on the design of this branch, in a testbench build made before this check was
added: exit code 23 again, every register-load restart without a counted context start.

Register latency sweep, on a copy of the tree with a delay line of *N* cycles (a plusarg, up to
15) between the crossbar's response port of the control core and the core, in addition to the
tagged port's buffer (server-main, ``top_rst_rand``, the runner's seed, run 2026-12-19 by
starting the simulator directly): with the program as committed, *N* = 0, 1, 2, 3, 4 and 8
pass, with 4 source-reader hand-overs and no write into a busy buffer; with the program built
without the barrier, *N* = 0 and 2 fail with exit code 23 and 12 ordering errors (three late
stores in each of the four hand-overs). The hand-over itself does not depend on the register
latency: the ``CONFIG`` write starts it at the end of its accepting cycle, the loader's
``halt_req`` rises in the next cycle, and the release that follows is a later register write
that the core sends only after the ``CONFIG`` response.

Run with this check, 2026-12-19, by starting the testbench binaries directly with the runner's
seeds and plusargs (the runner's own builds of ``dv/tb/top`` ran past its 30-minute build
limit on the loaded machine, twice): bringup-min ``top_rst_crc``, ``_rand``, ``_wdt``,
``_bad``, ``_sw``, ``_held``, ``top_xbar``, ``top_err_ctq``; server-main the same and the two
restart benchmarks (on the delay-line copy with *N* = 0, which routes the response straight
through): all pass. The whole ``--tb top`` was not run after the merge.

Error tests (``tests_errors.list``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The control-core programs (``top_err_*_ctrl.c``, helpers in ``top_err_lib.h``) arm the error
management unit's ``INJ_CTRL`` registers, provoke the error, and check each record (source,
severity, address, syndrome, requester), the correctable counter of its group and that
``ARM`` was cleared. Expected values come from the error management unit page (mapping of the
error table to records), the TCM page and the SECDED layout of the common cells page: an
inverted check bit *k* gives syndrome 1 << *k*, two check bits the XOR of their unit vectors,
a data bit an odd-weight column. Compute parts record their traps and report through a result
block in the public DTCM. Testbench devices (``tb_top_errors.svh``, control-core stores seen in
the trace): ``ERR_SUB_ADDR``/``ERR_SUB_DATA`` (``0x4000_0020``/``0x4000_0024``: the requester
agent performs one secure privileged subordinate write, checks OKAY or SLVERR as announced and
writes a reply word into the public DTCM), ``ERR_POISON`` (``0x4000_0028``: the memory agent
returns the beat holding that word with RUSER bit 0 set, once), ``ERR_BENCH``
(``0x4000_002C``: starts the latency measurement). All lines run in both configurations
except the benchmark.

``top_err_tcm``
  ``INJ_CTRL`` 0-2 (ITCM, DTCM banks 0 and 1), single and double errors, each written and then
  read by the control core: corrected data or a load access fault with mtval the address, the
  record, the counter, a clean second read without a new record for a single error; then the
  injection registers of the register files of harts past the configuration answer err and
  read zero.
``top_err_ue6_bench`` (server-main, ``+bench``)
  ``top_err_tcm``; the DTCM bank-0 double error is the measured access of ``ue_to_irq_cycles``.
  Unlike the other benchmarks, a figure above 6 fails the test, as does an end point never
  seen.
``top_err_voter``
  Voter self-test through ``INJ_CTRL[12]`` into copy A of mscratch, mepc, mcause and mtval: the
  voted value unchanged, one event in ``mtmrerr``, one correctable ``ErrSrcCtrlVoter`` record,
  group 5; a two-bit injection is one event; mepc index 31 inverts nothing and still completes;
  ``mtmrthr`` at or below ``mtmrerr`` raises ``mip`` bit 16 until ``mtmrerr`` is written below
  it, and the firmware-first interrupt is taken with ``mie`` bit 16 and MIE. The testbench
  requires cycles in which the mscratch copies disagreed and all copies of mscratch and mcause
  equal at the end.
``top_tmr_tcm`` (``tests_tmr.list``, both configurations; ``tb_top_tmr.svh``)
  Voter disagreements of the TCM subsystem as records (TCM page, "Control and held state").
  The program's stores to the testbench device ``TMR_UPSET`` (``0x4000_0030``) make the upsets:
  1, one copy of the TCM response state inverted for one cycle; 2, copy C of the ITCM sweep
  state held wrong, and 20 cycles later one copy of DTCM bank 1's pipeline control inverted for
  one cycle; 3, the held copy released. The program expects exactly one ``ErrSrcTcmVoter``
  record after 1 (correctable, address zero, syndrome 1, requester zero) and a group-7 count of
  1; exactly two after 2 (the held copy masks nothing else) and a count of 2; nothing more after
  3; and no ``ErrSrcCtrlVoter`` record. The testbench checks that each upset was made and
  disagreed with the other copies.
``top_err_scrub``
  Single errors (one check bit each) in two words of each DTCM bank and two ITCM words, not
  read; the scrubber enabled through ``SCRUB_CTRL`` (EN, INTERVAL 1): each word logged exactly
  once as ``ErrSrcScrub``, correctable, with its address and syndrome, requester ``SrcScrub``,
  counted in group 7 and not in groups 0 and 1; with the scrubber off every word reads back its
  data without a new record.
``top_err_lock``
  Subordinate writes: unlocked, a public DTCM write answers OKAY and lands; after the control
  core sets ``SUB_LOCK``, writes to the ITCM and the private window answer SLVERR, change
  nothing and each log one ``ErrSrcSubordinate`` record (syndrome 2); a public DTCM write still
  lands; subordinate writes to ``CORR_THRESH`` and to ``SUB_LOCK`` answer SLVERR and log
  ``ErrSrcPeriph``. The testbench requires six subordinate writes, each with its announced
  response.
``top_err_subrd`` (feature file ``tb_top_subrd.svh``)
  Subordinate reads that the subordinate itself answers (the AXI4 subordinate page, "Bursts"
  and "Firewall"): the program stores the address to ``SUBRD_ADDR`` (``0x4000_0090``) and the
  AxPROT and the expected response to ``SUBRD_GO`` (``0x4000_0094``); the requester agent
  performs one 32-bit read with that AxPROT, checks the response and writes the read data and a
  reply word into the public DTCM. Unlocked: a secure unprivileged ITCM read answers OKAY with
  the word; a non-secure ITCM read answers SLVERR; reads past the configured ITCM and of the
  memory window answer DECERR. After the control core sets ``SUB_LOCK``: a secure privileged
  ITCM read answers OKAY with the word; a secure unprivileged read of the private window
  answers SLVERR; an unprivileged public DTCM read answers OKAY with the word. Each SLVERR or
  DECERR read logs exactly one record (the error management unit page, subordinate error:
  ``ErrSrcSubordinate``, uncorrectable, the burst's start address, syndrome the response code
  2 or 3, requester ``SrcAxiSub``); an OKAY read logs none. The testbench requires seven
  subordinate reads, each with its announced response.
``top_err_poison``
  RUSER poison on the refill beat of a compute hart 0 load: a precise load access fault
  (mcause 5, mtval the address), the reload returns memory data, every hart's CRC32 right,
  exactly one record (``ErrSrcBusRead``, uncorrectable, an address in the line, requester
  ``SrcCache``). The testbench requires exactly one poisoned beat.
``top_err_rf``
  ``INJ_CTRL[7 + h]`` (parity bit, index 32) into each hart in turn while it waits in a loop
  whose only register write is a load of t1 read eight instructions later: the hart stops at
  the check branch (``HART_STATUS.HALTED``), the others compute their CRC32; one record each
  (``ErrSrcRegfile``, uncorrectable, the branch's pc, syndrome {hart, register 6}, requester
  ``SrcHart``), no correctable count, and at most one more, the register-file scrubber's, when
  its sweep reached t1 between the write and the read (``ErrSrcRegfile``, uncorrectable,
  address zero, the same syndrome, requester ``SrcScrub``); no other record.
``top_err_badreg``
  Compute hart 0 writes ``CORR_THRESH[1]`` and ``INJ_CTRL[7]`` and reads ``STATUS`` of the error
  management unit: three access faults (7, 7, 5), nothing changed, ``ErrSrcPeriph`` records with
  requester {``SrcHart``, 0}, the first in the lowest bank.
``top_err_cache``
  Injection into the instruction-cache data and tag (``INJ_CTRL`` 3, 4) and data-cache data,
  single and double, and tag (5, 6), one round each with both caches invalidated and hart 0
  released: the line invalidated and refetched, the CRC32 and every word right, no trap, one
  correctable record with the line address and the syndrome the pages give.
``top_err_ctq``
  ``INJ_CTRL[11]`` (copy A of the next pushed queue entry, bit 7) during a 4-word software
  hand-over to hart 0: every word popped unchanged, one correctable ``ErrSrcCtqVoter`` record
  (block base ``0x0200_2000``, syndrome 0, requester the control core), group 6,
  ``STATUS.VOTE_ERR`` set.
``top_fepar`` (feature file ``tb_top_fepar.svh``, list ``tests_fepar.list``)
  ``INJ_CTRL[13]`` (predictor arrays) while compute hart 0 runs four CRC32 runs of its buffer
  (table build and buffer walk: branchy loops); the control core arms the injection after the
  hart's first run, two rounds: BTB bit 3 (a target bit of the next BTB entry written) and bit
  67 (bit 3 of the next pattern-table row written). Expected, from the compute front end page
  ("Error events"): every run's CRC32 right, no trap, ``ARM`` cleared, exactly one record
  (``ErrSrcBtb``, correctable, an entry index below the BTB size or a row index below the row
  count, syndrome 0x01 or 0x02, requester {``SrcHart``, 0}), counted once in group 7. The
  feature file counts the front end's events at the error unit's inputs: one per array, of
  hart 0, with those fields, no return-stack event (``err_o[2]``: no round arms one), and two
  injection completions.
``top_scrub`` (``tests_scrub.list``, ``tb_top_scrub.svh``)
  The cache scrubbers at the top level: ``CACHE_SCRUB_CTRL`` reads its reset value
  ``0x0010_0003`` and back what is written; with both scrubbers off hart 0 runs the compute
  part of ``top_err_cache`` and is put back into reset; the testbench (store to
  ``SCRUB_PLANT``, ``0x4000_0060``) inverts data bit 5 of word 1 of the first valid line of
  instruction-cache way 0 and tag bit 0 of the first valid entry of data-cache way 0 and writes
  the event addresses of the unit pages into the public DTCM; no record with the scrubbers off;
  with both on at interval 4 the firmware finds one correctable ``ErrSrcIcacheData`` and one
  ``ErrSrcDcacheTag`` record with requester kind ``SrcScrub`` and those addresses, and no
  other; the testbench sees exactly those two events at the error management unit's inputs.
``top_err_wrongpath``
  The corner case "poison arriving for a load that a mispredict is flushing": RUSER poison is
  armed for a word that hart 0 loads only on the mispredicted last iteration of a 16-iteration
  loop. Expected, from the compute pipeline page (a load on a mispredicted path never reaches
  the data cache): no trap, the correct-path sum right, no record; then the same word loaded on
  the correct path faults and is logged exactly once. The testbench requires one poisoned beat.

Supervisory-path voters
~~~~~~~~~~~~~~~~~~~~~~~

The triplicated registers outside the control core (the crossbar page, "Triplicated state"; the
hart run controller page, "Triplicated state"; the TCM page, "Control and held state"; the
common cells page, ``idscp_sync_2ff_tmr``) are tested by forcing or depositing one inverted bit
into one copy for one cycle. Expected, from those pages: no output, read or response changes,
and the disagreement output rises exactly once per upset.

``hrc/hrc_upset`` (both configurations)
  Every bit of every copy of a hart's state register, at points spread over the restart phases,
  and every bit of one copy of ``RESTART_TIMEOUT``; the model comparison of every output in every
  cycle and a count of rising edges of ``tmr_mismatch_o`` (one per upset).
``xbar/xbar_upset`` (both configurations)
  Random traffic of all four requesters; one upset every 20 to 60 cycles in a target's control,
  slot or order-FIFO register, the control core's port or the crossbar's own err flags; every
  response checked against the behavioural targets' data, every request's src kind checked at
  the target, one rising edge per upset. ``xbar/xbar_timeout`` covers the response time-out
  (the crossbar page, "Response time-out").
``tcm/tcm_sup_upset`` (both configurations)
  ``tcm_random``'s traffic with one upset every 40 to 100 cycles in a bank's injection, read-source
  or event-valid register; the model comparison of every response and event, one rising edge of
  ``sup_mismatch_o`` per upset.
SEU sample lines ``top_seu_sup_*`` (``dv/tb/seu``, bringup-min)
  One copy of a supervisory-path register forced for one cycle during ``top_seu`` (hart 0's
  restart pc, system control's crossbar slot, ``SUB_LOCK``, DTCM bank 0's read source, the
  fetch-enable synchronizer's second chain, a tag register, the control core's response
  buffer): the results unchanged and exactly one supervisory voter event (``tb_top_seu.svh``).
  The SEU campaign samples the class ``sup`` of the target table as well.

Crossbar tests (``tests_xbar.list``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``tb_top_xbar.svh`` holds a scoreboard of the control core's register port that runs in every
top-level test, written from the peripheral crossbar page ("Outstanding requests",
"Responses"). From read-only probes of the crossbar's requester port 0 and of every target
port it decodes each accepted request from the register map, and checks that no request is
accepted with a tag still outstanding or to a destination that still owes the control core a
response; that every target response to a request of kind ``SrcCtrl`` (in the target's
acceptance order) answers the control core's request in flight to that target; that a request
in no block is answered with err and zero data in the next cycle; and that responses are
delivered in arrival order, same-cycle arrivals in ascending target index and the crossbar's
own answer last, each with the tag, data and err of the request it answers. A register-port
time-out event of the core (``ErrSrcPeriph``) whose address matches an outstanding request
marks that request abandoned; one with no outstanding request counts as a request-phase
time-out. In ``top_xbar`` it also checks, from the control-core page ("Access time-out"), that
every retired control-core load or store of the peripheral region took the response delivered
for its own request (address, and the data of a word load), never a late one, and that every
access fault there was either answered with err or timed out.

The slow target is the watchdog with ``clk_aon`` paused for a bounded time. The testbench's
clock gate (``clk_aon_en``, changed only while the free-running clock is low, so that
``clk_aon`` has no short pulse and its edges stay on their grid; both resets stay released)
leaves out whole ``clk_aon`` periods on request. Testbench device ``XBAR_PAUSE``
(``0x4000_0070``): bits 3:0, *R*, and bits 7:4, *W*, each 0 to 11 periods; at the watchdog's
next acceptance of a control-core read the clock is held low from its next falling edge for *R*
periods, so that the read is answered about 4\ *R* core cycles later than usual; at the
watchdog's next answer to a control-core write, for *W* periods, so that its request handshake
returns to idle later and the next request waits in the crossbar's slot meanwhile. The
watchdog page bounds each wait of its register interface for the always-on side to 64 core
cycles (from acceptance to answer, and from the answer to the return to idle, "Behaviour across
an always-on reset"); 11 periods keep an allowed access (14 to 19 cycles) within it. The
testbench requires every paused read to be answered without err (a return past the bound would
make the read answer with err and code 7), less than 64 cycles after the watchdog accepted it,
and only after the control core abandoned it.

``top_xbar`` (both configurations; ``top_xbar_ctrl.c``)
  ``mtimeout`` = 200 outside the abandoned reads; the watchdog's ``TIMEOUT`` and
  ``SECOND_STAGE`` written, ``WINDOW`` and ``TIMEOUT`` read back. 26 rounds, each one sequence
  of register reads in straight-line code with its own eleven-instruction trap handler (it
  records ``mcause`` and ``mtval``, sets ``mtimeout`` for the next read and resumes after the
  faulting load, 0 to 15 nops later), so that the reads after an abandoned one reach the
  crossbar while its late answer is owed. Each round starts with a paused watchdog read
  (``TIMEOUT`` or ``WINDOW``) under ``mtimeout`` = 2, in 25 rounds after a watchdog write whose
  return is paused too. It times out after acceptance: load access fault (mcause 5, mtval the
  address, the destination register unchanged) and one ``ErrSrcPeriph`` record, uncorrectable,
  syndrome 0xFF, requester {``SrcCtrl``, 0}. Then, by round kind:

  * "others" (20 rounds, 16 of them stepping the nops from 0 to 15): reads of system control
    (``ID``), the hart run controller (``HART_CTRL[0]`` reset value), the context transfer
    queue (``SRC_ADDR``), the error management unit (``CORR_THRESH[1]``) and the interrupt
    controller (``PRIORITY[1]``) follow with ``mtimeout`` = 200 and another tag while the
    watchdog's answer is owed, each returning its own value (written per round). In two of them
    an interrupt controller ``CLAIM`` read (nothing pending, so it changes nothing) is
    abandoned as well, with the same fault and record: two tags owed at once, and the next read
    takes the third;
  * "wait" (3 rounds): the next watchdog read (``SECOND_STAGE``) follows with ``mtimeout`` =
    200; it waits in the crossbar until the late answer has arrived, is accepted then and
    returns ``SECOND_STAGE``, not the late value. Each of these rounds has the paused watchdog
    write, so that the abandoned read waits in the crossbar's slot first and its late answer
    comes about 15 cycles after the next read reaches the crossbar; without the write the trap
    path (about 56 cycles) and the late answer (56 to 60 cycles after the abandonment, by the
    phase of ``clk_aon``) end within a cycle or two of each other, and the next read may come
    after the answer and need not wait (so it went in bringup-min once the crossbar's response
    time-out was added: 2 waits instead of 3, the crossbar answering as its page states);
  * "request-phase" (3 rounds): the next watchdog read follows with ``mtimeout`` still 2; it
    waits in the crossbar and times out before acceptance (the same fault and record); the
    other blocks follow as in "others"; then ``0x0200_5000`` (no block) is answered by the
    crossbar with err (load access fault, a record with syndrome 0).

  Every round ends with the records checked and freed, ``SECOND_STAGE`` and ``TIMEOUT`` read
  normally and no record left. At the end ``TIMEOUT`` is written and read back and
  ``mtimeout`` is 200. The testbench requires 28 abandoned requests (26 to the watchdog, 2 to
  the interrupt controller), each delivered late with its tag; 26 read pauses answered late
  within the bound and 25 write pauses; 3 request-phase time-outs, each of a request that
  waited for its destination, and 3 requests accepted after waiting for their destination;
  at least one cycle with two requests outstanding, tags 0 to 2 used (tag 3 would need three
  abandoned requests owed at once, more than one slow target can leave; the control-core
  testbench has all four owed), at least one cycle in which two responses arrived for the
  control core at once, nothing outstanding at the end and ``clk_aon`` running.
  Run on 2026-12-20, with the crossbar's response time-out (``python3 dv/run_tests.py --tb top
  --test top_xbar``): both configurations pass, with the same figures in each: paused reads
  answered 45 to 56 cycles after the watchdog's acceptance, 3 waits, 2 cycles with two arrivals
  at once, 66 cycles with two requests outstanding, 1,231 (bringup-min) and 1,921 (server-main)
  retired register accesses checked; the same simulations at four other seeds (other
  ``clk_aon`` phases: 11, 222, 3333, 44444) pass in both configurations with 3 waits each.
  Run on 2026-12-19 (``python3 dv/run_tests.py --tb top --test top_xbar``): both configurations
  pass, with the same figures in each: paused reads answered 45 to 58 cycles after the
  watchdog's acceptance, 2 cycles with two arrivals at once, 66 cycles with two requests
  outstanding, 1,230 (bringup-min) and 1,920 (server-main) retired register accesses checked.
  Run again on 2026-12-20 with the watchdog's reset-domain crossing (14 to 19 cycles per
  allowed access): both configurations pass, paused reads answered 46 to 61 cycles after the
  watchdog's acceptance, none with err.
  Planted bug, on a copy of the tree (bringup-min, the runner's seed and build command): the
  control core takes any register response as the answer of the waiting access
  (``reg_own_o = reg_rsp_valid_i``). Killed by the core's own assertion
  ``RegOwnWhileWaiting`` (a late ``CLAIM`` answer in round 0); run past design assertion
  messages, also by the scoreboard's retirement check and the program (round 11: a hart run
  controller read returned the late ``WINDOW`` value 0xFFFF_FFFF, exit code 30).
  Not run here: a target that never answers (only the control-core
  testbench, ``ctrl_timeout``), three or four tags owed at once, and a write abandoned by the
  control core.

Interrupt and debug tests
~~~~~~~~~~~~~~~~~~~~~~~~~

``tests_irq_dbg.list``, probes and checks in ``tb_top_irq_dbg.svh``; the programs' own checks
are described in their headers (``top_irq_ctrl.c``, ``top_dbg_ctrl.c``).

``top_irq`` (both configurations; ``top_irq_bench`` in server-main with ``+bench``)
  Every source with a random priority, trigger and context, raised in rounds through
  ``TOP_IRQ_RAISE`` and claimed in the specified order; the timer and software interrupts of
  the control core and compute hart 0; the latency figures. The compute harts run their
  kernels (``top_cmp_kernels.h``) meanwhile, taking interrupts in them.
``top_dbg`` (both configurations)
  The testbench as the debugger: random halts, steps and resumes of the control core and the
  compute harts 1 and up while they run (their kernels), a directed sequence on compute hart 0
  and on the control core (halt in a known loop, abstract reads and writes of registers and
  the pc, steps, the three kinds of trigger), system bus access and refused inputs. Every
  context's retirements are compared with the model through all of it, with the abstract
  writes applied (`Top-level retirement comparison`_). Since the SoC status outputs, each
  halt and resume also checks ``ctrl_halted_o`` / ``hart_halted_o`` against ``HART_STATE``;
  ``top_irq`` checks that each compute hart's ``hart_sleeping_o`` rises after its result (its
  final WFI). The system bus access checks refuse a DTCM address past the configured size
  (the TCMs themselves are reachable).

SoC-facing feature tests
~~~~~~~~~~~~~~~~~~~~~~~~

``tests_integ.list``, probes and checks in ``tb_top_integ.svh``, programs
``top_integ_ctrl.c`` and ``top_ndm_ctrl.c`` (both use the driver). Expected values come from
the integration guide and the register map (fill lengths from the configuration's sizes, the
tick count, the ``dcsr`` causes), the loaded image and the values the debugger wrote. The
reference-model comparison is off (a debugger-driven halt changes the commit stream).

``top_integ`` (both configurations)
  The first subordinate write of the boot load is answered OKAY only after the fill of its
  memory and within 200 cycles of it; ``TCM_INIT_STATUS`` reads ``DONE`` and
  max(``ItcmBytes``, ``DtcmBytes``) / 8; system bus access reads 16 ITCM words equal to the
  image, writes and reads the DTCM (a word, a byte merged into it, a half word, the last DTCM
  word), reads the private window, writes and reads an unused ITCM word, and is refused (kind 2)
  past both sizes; ``doorbell_o`` rises with the program's ``DOORBELL`` write and falls with its
  clear; ``ctrl_sleeping_o`` rises while the program waits in WFI and falls after the debugger
  sets ``MSIP``; with ``dcsr.ebreakm`` the program's EBREAK halts the core (``dpc`` the EBREAK,
  cause 1), a resume with ``dcsr.step`` runs one instruction (cause 4, ``dpc`` + 4), and
  ``ctrl_halted_o`` follows each halt; with ``TIMEBASE_CTRL.SEL`` mtime advances by the number
  of ``mtime_tick_i`` ticks (one every 8 clk_aon cycles) within one, stops without ticks and
  counts clk_core cycles again with ``SEL`` = 0; with ``dbg_en_i`` low every APB access answers
  PSLVERR with data 0, the halted core is resumed, a ``HALT`` write halts nothing and the core
  keeps retiring, and after re-enabling no halt is pending. The program holds compute hart 0
  (in reset) through the driver and no compute hart ever retires.
``top_ndm`` (both configurations)
  ``DBG_CTRL.NDMRESET`` with ``HALT_ON_RESET`` of the control core: ``DBG_CTRL`` and
  ``SB_ADDR`` keep their values, the control core is not running and system bus access is
  refused (kind 2) while in reset, ``doorbell_o`` is 0; after the release the core halts at the
  boot address (``dpc`` 0, cause 3), ``TCM_INIT_STATUS`` reads the fill again and a DTCM word
  the first run wrote reads zero; the testbench boot-loads the image again and resumes the core,
  whose second run checks the fill length through the driver and ends the test.

The AXI4 ports across a reset that the SoC does not share (probes and checks in
``tb_top_ndm_axi.svh``; integration guide, "AXI4 ports across NDMRESET" and "AXI4 subordinate").
In these tests an AXI4 protocol monitor checks, on ``s_axi``, B and R held with a stable payload
until their ready, every accepted AR and AW answered by ID and in order (R beats up to RLAST) and
no response without a request, and on ``m_axi`` AW, W and AR held with a stable payload until
their ready. The requester agent and the memory agent, standing for the SoC, are reset by
``rst_core_ni`` only.

``top_ndm_sub_hold`` (both configurations)
  ``NDMRESET`` is set; 10 cycles later the SoC presents a read of ``ID`` and a write of a
  public DTCM word; no address is taken while ``NDMRESET`` is set (checked at every edge); 200
  cycles later ``NDMRESET`` is cleared; both transfers are answered (``ID`` = 0x1D5C_0100,
  OKAY; OKAY after the zero fill) and the word reads back as written.
``top_ndm_sub_cut`` (both configurations)
  With ``rready`` low a 16-beat INCR read of DTCM words written before, with ``bready`` low a
  4-beat write, and a 2-beat write whose W beats are withheld; all three addresses taken, then
  ``NDMRESET`` for 20 cycles, then the readies high and the W beats sent: the read returns 16
  beats with RLAST on the last, a prefix of at most four OKAY beats (the R FIFO) carrying the
  words written, SLVERR after it; the 4-beat write OKAY or SLVERR; the write whose W beats
  followed the reset SLVERR.
``top_rst_sub_edge`` (both configurations)
  Before the boot load, three times: ``rst_core_ni`` low for 10 cycles, then a read of ``ID``
  and a write of ``DOORBELL`` presented from the first, second and third edge after the
  release: both answered (``ID`` value, OKAY), ``doorbell_o`` high; the first edge at which
  each ready output is high is printed and must not precede the integration guide's (fourth
  for ``wready``, seventh for ``awready`` and ``arready``).
``top_ndm_mgr_orphan`` (both configurations)
  A system bus write whose W beat the memory agent does not take is ended by ``NDMRESET``
  (``SB_STATUS`` kind 1); its W beat stays valid until WREADY, the SoC takes it after the
  release and its B is taken from the SoC without reaching the debug module (no error, not
  busy). Then the memory agent holds every R; a system bus read of a memory-window word is taken by the SoC
  on ``m_axi``; ``NDMRESET`` ends it (``SB_STATUS`` kind 1); after the release a system bus
  read of a device-window word with the same ID (class 5, index 0) is taken; the SoC then
  answers both in the ID's order: ``SB_DATA`` holds the second word (0xBBBB_0002), not the
  first (0xAAAA_0001), ``SB_STATUS`` shows no error, and both R beats were accepted.
``top_ndm_mgr_orphan_cmp`` (both configurations)
  The same with compute hart 0's uncached loads (ID class 4, index 0): the debugger releases
  the hart through system bus access (``MEM_WIN_BASE``, ``HART_BOOT_PC``, ``HART_CTRL``) at
  code the test writes into memory (load a device-window word, store it to a DTCM word); the
  memory agent holds the reads of that ID; the load of A (0x4010_0000) is taken, ``NDMRESET``
  for 10 cycles; after the zero fill the hart, released again, loads B (0x4020_0000), which is
  taken; the agent then answers A and B in order: the DTCM word holds B's word (0xBBBB_0002).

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
``stream_bytes_per_cycle`` (target 4; the ``top_stream_ld`` kernel, ``top_stream_ld_bench``) and
``stream_lw_bytes_per_cycle`` (no target; the same kernel with ``LW``, ``top_stream_bench``)
  Bytes of AXI4 read data accepted by the design (``RVALID`` and ``RREADY``, 8 bytes per beat)
  on IDs of the data-cache refill class (ID bits 5:3 = 2), strictly between the last hart's
  streaming begin marker and the first hart's streaming end marker, divided by the cycles
  strictly between those markers.
``ctq_broadcast_cycles`` (target 200; ``top_rst_bench_bcast``)
  From the peripheral crossbar's acceptance of the queue's ``CONFIG`` write to the last
  destination hart's first instruction-cache request at the restart pc that the program named
  beforehand (``RST_BENCH_PC``, ``0x4000_0044``). Printed as
  ``ctq_broadcast_cycles_idle`` (harts waiting in WFI), ``ctq_broadcast_cycles_running`` (harts
  in their CRC32 loop) and ``ctq_broadcast_cycles``, the worse of the two; the test fails unless
  exactly two broadcasts were measured.
``hart_restart_cycles`` (no target; ``top_rst_bench_restart``)
  From the crossbar's acceptance of a ``HART_CTRL`` write with ``RESTART`` to the restarted
  hart's first instruction-cache request at the restart pc, while the other harts stream. The
  line is ``BENCH hart_restart_cycles <value>``, without a target.
``ue_to_irq_cycles`` (target 6; ``top_err_ue6_bench``)
  From the TCM's acceptance of the control core's read of the word with the injected double
  error (named through ``ERR_BENCH``) to ``mip`` bit 16 of the control core and to the first
  record bank that became valid; the figure is the later of the two. A figure above 6 fails the
  test.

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

The ``stream_bytes_per_cycle`` row above is the ``LW`` kernel of ``top_stream``, which that
figure measured then; it is now printed as ``stream_lw_bytes_per_cycle`` (2.126 on
2026-12-19, ``python3 dv/run_tests.py --tb top --test stream``), and
``stream_bytes_per_cycle`` is the register-pair kernel's (``top_stream_ld_bench``), which does
not run before Zilsd is decoded (see the known-issues list).

In the streaming run the data cache issued 8,974 refill requests for 8,202 distinct lines
(about one line in ten fetched twice); the streaming target is missed. The figures move
while the load-store unit is being finished (an earlier run of the same test gave 2.126).
Not run: a comparison of the top-level trace with QEMU (the top-level programs use the
complex's registers, which QEMU's spike machine does not have). The record above covers
``tests.list`` only; the lines of ``tests_restart.list`` and ``tests_errors.list`` and the
three benchmarks ``ctq_broadcast_cycles``, ``hart_restart_cycles`` and ``ue_to_irq_cycles``
have no recorded run in this plan: their results are in the runner's output.

With the cache scrubbers' bounded wait (2026-12-19, ``IDSCP_NPROC=2 python3 dv/run_tests.py
--tb top --test bench --jobs 2``, server-main, the scrubbers on from reset at interval 16): all
eight benchmark lines passed, with ``crc32_ipc_1hart`` 0.768, ``crc32_ipc_4hart`` 1.000,
``stream_bytes_per_cycle`` 4.076, ``stream_lw_bytes_per_cycle`` 1.775,
``ctq_broadcast_cycles`` 75, ``ue_to_irq_cycles`` 5, ``hart_restart_cycles`` 11 and the
interrupt latencies 13 and 19. The same command on the commit before the bounded wait, the
same day, gave the same figures except ``stream_bytes_per_cycle`` 4.075 and
``hart_restart_cycles`` 10. ``--test top_scrub`` passed in both configurations.

SEU campaign
~~~~~~~~~~~~

The campaign applies the time-frame span method of "A RISC-V Fault-Tolerant Soft-Processor Based
on Full/Partial Heterogeneous Dual-Core Protection" (section V.B) to the CRC32 program pair
``top_seu`` (``dv/tests/cases/top_seu_*.c``): every compute hart runs two passes of the
table-driven CRC32 over its own buffer with a heartbeat to the watchdog every 64 bytes, while the
control core computes the bitwise CRC32 of one buffer itself, kicking the watchdog. The control
core then polls the watchdog: a hart whose heartbeat counter expired is restarted through the
hart run controller with a context from the context transfer queue (the recovery of the
watchdog page), and a hart that has reported leaves the watchdog's hart mask. The TCM scrubber
runs (interval 8). Every result is checked by the control core against Python's ``zlib`` value;
the number of restarts goes to a testbench report word and the run ends through tohost.

* Flop upsets (``dv/tb/top/tb_top_seu.svh``): ``+seu_target=<i> +seu_bit=<b> +seu_cycle=<c>``
  captures register *i* after the rising edge of cycle *c*, forces it with bit *b* inverted and
  releases it at the falling edge; the register keeps the upset until its next rising edge
  (checked just before that edge: "upset held for one cycle", otherwise the test fails).
* Targets (``dv/tb/top/seu_targets.tsv`` and ``tb_top_seu_targets.svh``, generated by
  ``util/gen_seu_targets.py`` from Yosys netlists after ``proc``, ``make seu-targets``): the
  three copies of every ``idscp_tmr_reg`` inside the control core (6,822 bits: every flop bit
  of every voted register), every flip-flop register of ``idscp_cmp_core`` except the
  predictor's parity-protected flop arrays (BTB entries, pattern-table rows and their parity
  bits, return-stack entries), which are array targets below (3,932 bits in bringup-min), and
  the copies of every ``idscp_tmr_reg`` of the context transfer queue (1,209 bits); registers
  present in both configurations only (478 targets, regenerated with the return-stack parity).
* Array upsets: ``+seu_array=<a> +seu_array_bit=<n> +seu_array_cycle=<c>``: at the first
  falling edge from cycle *c* on, stored bit *n* of array instance *a* (modulo the instance's
  stored bits: word *n* / width, bit *n* mod width) is inverted in its storage, whether the word
  is read or not, so latent words are upset too. Instances (*a* = kind times 8 plus the way,
  bank or hart; the testbench lists them with their words and widths at time 0, and the
  campaign takes the list from the golden run): the ITCM (0) and both DTCM banks (8, 9), one
  codeword a word; every way of the instruction cache's tag array (16 + way: the set's
  {parity, valid, tag} in its metadata row) and data array (24 + way: the 8-byte
  word {set, beat} with its two parity bits in the set's metadata); every way of the data
  cache's tag array (32 + way) and data array (40 + way: the set's line-wide word, SECDED code
  *k* protecting 32-bit word *k* of the line); every hart's register file (48 + hart: x1 to
  x31, 35 bits each, {parity, data} and the two valid-bit copies); the BTB (56), the pattern
  table (64: a row's counters and its parity bit) and every hart's speculative return stack
  (72 + hart). The resolved and committed return stacks are not upset (known-issues list).
* Logging rule: an upset of a control-core copy must give an ``ErrSrcCtrlVoter`` event, one of
  a queue copy an ``ErrSrcCtqVoter`` event, and an array upset an event at the error
  management unit's inputs that names the array and the upset's index: ``ErrSrcItcm`` or
  ``ErrSrcScrub`` with the ITCM word's byte address, ``ErrSrcDtcm`` or ``ErrSrcScrub`` with the
  DTCM word's address (bank ``addr[2]``, word ``addr >> 3``), the cache tag sources with the set
  in the address and the way in the syndrome's way mask, the instruction-cache data source with
  the 8-byte word's address and the way (syndrome bit 4), the data-cache data source with the
  set and the 32-bit word of the code (the way is not named by that event), ``ErrSrcRegfile``
  with the hart and register in the syndrome, ``ErrSrcBtb`` with the entry or row index and the
  syndrome of the BTB (1), the pattern table (2) or the speculative stack (3, and the hart).
  The other outcomes that satisfy the rule are proofs that the upset cannot be used: the design
  rewrote the upset bit before any event (a write of the word; a masked write only where its
  mask covers the bit; a register write, a pair write that includes the register, a hart
  reset; a return-stack push onto the entry, a restore or a hart reset): *masked*; the word is
  dead at the end (data of a cache line whose tag is invalid, or a data bit of a register whose
  two valid copies are clear: used only after a refill or a write rewrites it, and carrying no
  check): *dead*; or, in an array without a scrubber (BTB, pattern table, return stack), no read
  of the word from the upset to the end, as the testbench's probes of the read ports show:
  *never read*. An array upset neither logged nor masked when the program ends keeps the run
  going (``seu_drain``) until each cache's background scrubber has checked all of its
  ``4 Sets`` positions once more, every hart's register-file scrubber has made 20 more steps,
  and, for a TCM upset, the TCM scrubber has read the word and its event has had eight cycles
  (at most 100,000 cycles plus 64 per DTCM word and 32 per ITCM word, else the run fails), so
  that an upset of a word no access reads again is found. Otherwise the test fails.
* Method (``make seu``, ``dv/scripts/seu_campaign.py``, bringup-min): one golden run gives the
  program's run time from fetch enable to tohost, split into m = 10 uniform frames. As section
  V.B of the reference defines it, bit *j* and frame *k* form a pair; several faults are injected
  on bit *j* inside frame *k*, each in a run of its own (the method assumes single upsets); the
  frame is critical for the bit when any of them fails, and P_FAIL = sum over *j* of m_F(j) /
  (m NFF). The classes are the target table's core column (control core, compute core, context
  queue, and any other control-domain class the table lists; NFF is the class's flop bits) and
  the arrays (all stored bits of all instances above). With a fixed seed, ``--pairs`` (bit,
  frame) pairs are drawn per class without repetition (the arrays: the instance uniformly among
  the instances, so that every way and hart is reached, then the bit uniformly among its stored
  bits), and each pair gets ``--faults`` (4) injections at distinct cycles, one drawn uniformly
  in each quarter of the frame, so that the faults are spread over the frame. P_FAIL of a class
  is the fraction of its sampled pairs that are critical, printed with the number of pairs, the
  faults per pair and the Clopper-Pearson (exact binomial) 95 % interval of that fraction. It
  estimates the sum over the class's bits of m_F(j) / (m NFF) without bias when each pair's
  verdict is right; four faults instead of every cycle of a frame can miss a critical pair, so
  the estimate leans low against the method's bound (known-issues list).
* Sizes of the full campaign (defaults): 300 control-core pairs, 500 compute-core pairs, 100
  queue pairs, 100 pairs of any other class of the table and 250 array pairs, 4 faults each:
  4,600 runs for the three present classes and the arrays (400 more for each further class).
  Reasons: the control core and the queue must
  show no critical pair, and with none in 300 pairs the interval's upper end is 1.2 % (3.6 % for
  100); the compute core's fraction (tens of percent) is known to about 4 points (half-width)
  with 500 pairs; 250 array pairs give 1,000 array upsets, about 75 per instance in
  bringup-min (13 instances), for the logging rule. At the measured time per run (below) the plan fits the
  budget of 4 hours on 8 cores; the script prints the plan of the full campaign from the golden
  run's speed and warns past 4 hours.
* Compute-hart failure: a compute hart that traps after an upset is a hart failure, not the end
  of the run: the compute image of ``top_seu`` replaces the start-up code's trap handler (which
  reports through tohost) by one that masks interrupts and waits in WFI without heartbeats, and
  with ``+seu_outcome_only`` the testbench logs a compute hart's tohost store (an upset that
  jumps to the exit code) without ending the run. The watchdog then times the hart out and the
  firmware restarts it from a context, so P_FAIL after recovery counts wrong final results and
  hangs only.
* Per-run time: the SEU testbench runs the golden program once and, at the cycle of each
  planned upset, copies its own process (``fork``, ``dv/tb/seu/seu_fork.cpp``, DPI-C); the
  copy makes the upset and runs to the end in its own folder, at most ``--jobs`` copies at a
  time, so a run costs the cycles from its upset to the end only (half a run on average).
  Verilator's ``--savable`` was not used: the testbench needs ``--timing`` (clocks, agents,
  coroutines), and Verilator 5.052 does not combine the two (tried on a small model:
  "Unsupported: --timing and --savable not supported together"). The script prints the
  planned duration of the campaign from the golden run's speed, the planned duration of a full
  campaign on 8 cores (and a warning past 4 h), progress every 30 s, and the measured mean
  time per run.
* Failures: a run fails on a wrong CRC32 or restart check (the control core's tohost code), a
  hang (the testbench's cycle watchdog, three times the golden run plus 50,000
  cycles) or the logging rule. Runs continue past design assertion messages
  (``+verilator+error+limit``), so that a compute-core run is judged by its results; an
  assertion message in a run of any other class fails the campaign. Compute-core P_FAIL is
  printed before watchdog recovery (a wrong result, a hang or a run that needed a hart restart)
  and after it (a wrong result or a hang only: the restarted hart's final results were right).
  A critical pair of a control-domain flop class (before or after recovery), an array pair
  critical after recovery (a wrong final result or a hang; an array upset that stops a hart is
  recovered by the watchdog), a design assertion outside the compute core, a broken logging
  rule, an upset that was not made, or a run without a result line fails the campaign.
* ``make test`` runs ``dv/tb/seu/tests.list`` (the SEU testbench ``dv/tb/seu``: ``tb_top``
  compiled with ``TB_TOP_SEU``, so that the other top-level tests run without the forces): five
  control-core upsets (the fetch PC, a general-purpose register, an execute-stage operand, a
  memory-stage instruction register and, in server-main, the fetch address), each of which must
  pass with unchanged results and a voter event, two ITCM upsets that must be logged, one
  compute-core upset (hart 0's fetch PC, ``+seu_outcome_only``) whose outcome is classified as
  the campaign classifies it and printed as an "SEU class" line, and one upset each of a queue
  copy, a DTCM bank, the instruction-cache data, the data-cache tag, hart 1's register file (a
  data bit of x1) and hart 0's register file (the second valid copy of x7), each of which must
  be logged, with right final results. The compute-core line carries the
  runner's ``cmp_upset`` mark, the campaign's rule for compute-core runs: the runner adds
  ``+verilator+error+limit+100000`` and ``+seu_cmp_upset``, so the run continues past design
  assertion messages (an assertion firing after an upset of an unprotected compute flop is an
  outcome, not a testbench failure), and counts the ``[ASSERT FAILED]`` messages in its PASS
  line instead of failing on them; every other ``%Error`` still fails the line, and the
  testbench fails a run with ``+seu_cmp_upset`` whose upset is not a compute-core flop, so the
  mark cannot hide an assertion after a control-core or queue upset. The class: *masked*
  (right results, no hart restart), *recovered* (right results after a watchdog restart by the
  firmware) or *failed* (a control-core exit code other than 0; a compute hart's trap is a hart
  failure that the watchdog catches, see above); the
  classification checks are the upset held for one cycle, an end through a tohost (a hang
  still fails at the cycle watchdog) and, for right results, the firmware's restart count
  reported.

A reduced campaign of the present method ran on 2026-12-20 (commit ``3e054d1`` with the
script's array rule of ``seu_campaign.py`` as it stands, the SEU testbench built by Verilator
with ``-O1``, bringup-min): ``python3 dv/scripts/seu_campaign.py --sim <SEU testbench> --jobs 3
--pairs ctrl=2,cmp=3,ctq=1,array=4 --seed 3``, 10 pairs, 4 faults each, 40 runs. Golden run:
cycles 2,183 to 105,684 (frames of 10,350 cycles), 279 s on a machine at a load average of 50 to
70 (2.64 ms a cycle, about ten times the light-load speed); 75.4 s a run on average, 19.2 min of
wall time on 3 jobs. Every upset was made, every run has its result line and the campaign's
checks passed:

=======  ======  =====  ======  ========================  ========================
class    NFF     pairs  faults  P_FAIL before (95 %)      P_FAIL after (95 %)
=======  ======  =====  ======  ========================  ========================
ctrl     6,822   2      4       0 [0, 0.842]              0 [0, 0.842]
cmp      4,018   3      4       0.333 [0.008, 0.906]      0.333 [0.008, 0.906]
ctq      1,209   1      4       0 [0, 0.975]              0 [0, 0.975]
arrays   99,962  4      4       0 [0, 0.602]              0 [0, 0.602]
=======  ======  =====  ======  ========================  ========================

The intervals are Clopper-Pearson on the sampled fraction of critical pairs. The 8 control-core
and 4 queue upsets each gave their voter's event; the critical compute pair is one wrong CRC32
(exit code 7) of the first of its four faults (target 308, bit 139, cycle 76,884), no hart
restart. Arrays (runs, logged, masked): DTCM bank 1 4/4/0, instruction-cache data way 0 4/4/0,
data-cache data way 0 4/0/4 (rewritten by a refill before any read), register file of hart 0
4/4/0 (found by its scrubber, no hart stopped). The full campaign (``make seu``, defaults:
1,150 pairs, 4,600 runs) was not run. Planned size and time: at the per-run time the earlier
full campaign measured on this machine shared with one synthesis run (13.8 s a run), 4,600 runs
take about 2.2 hours on 8 cores, inside the 4-hour budget; at the load of this reduced campaign
(75 s a run) they would take about 12 hours, and the script warns (it plans 21.9 hours from the
golden run's speed at that load, counting half a run per fault).

The ``make test`` sample with the present testbench (the lines of ``dv/tb/seu/tests.list``
with the new array numbers, bringup-min, run 2026-12-20 with the runner's plusargs and seeds on
a ``-O1`` build of the SEU testbench): 13 lines passed; the DTCM upset (bank 0, word 0) was
logged by the TCM scrubber 61 cycles after the flip and the instruction-cache data upset (way
0, word 0) 1,337 cycles after it. ``top_seu_cmp_fetch_pc`` fails (known-issues list): with a
trap now a hart failure, the run does not end. The server-main line and the server-main build of
the SEU testbench (two ways, four harts) were not run.

The runs below used the earlier sampling (one injection per sampled (bit, frame) pair, the
arrays upset at a read of way 0 and harts 0 and 1 only, a compute trap ending the run) and are
kept as the record of those runs.

The full campaign (``make seu JOBS=7``, the defaults: 2,000 runs, m = 10 frames, seed 1,
bringup-min) ran on 2026-12-19 at commit ``add64fb``, sharing the 8-core machine with one
synthesis run: golden run cycles 2,183 to 99,131 (frames of 9,694 cycles), 13.8 s a run on
average, 67.0 min of wall time. Sampling within each frame; one injection per sampled
(bit, frame) pair:

=========  ======  =======  ======  ======  =====  ========  =======================  =======================
class      NFF     samples  wrong   hangs   rest.  unlogged  P_FAIL before (95 %)     P_FAIL after (95 %)
=========  ======  =======  ======  ======  =====  ========  =======================  =======================
ctrl       6,822   600      0       0       0      0         0 [0, 0.0064]            0 [0, 0.0064]
cmp        4,661   1,000    46      3       23     0         0.0720 [0.0576, 0.0897]  0.0490 [0.0373, 0.0642]
ctq        1,209   150      0       0       0      0         0 [0, 0.0250]            0 [0, 0.0250]
arrays     -       246      0       0       17     1         0.0691 [0.0436, 0.1079]  0 [0, 0.0154]
=========  ======  =======  ======  ======  =====  ========  =======================  =======================

No control-core or queue upset changed a result, hung, or went without its voter event. Of the
246 array upsets, 114 were logged and 131 rewritten by the design before any read (masked); 17
register-file upsets stopped their hart, which the watchdog timed out and the firmware restarted
with right results. One upset was neither logged nor masked: a data-cache data word
(``dcache_data1``, bit 24) upset at cycle 95,342 on a read whose result the cache did not use,
and not read again in the 3,789 cycles left of the run; the data cache has no scrubber, so an
upset of a line that is never read again stays latent. That run fails the campaign's logging
rule, so ``make seu`` ended with a failure (known-issues list). 13 compute-core runs printed a
design assertion message (runs continue past them). The compute core's failures are wrong CRC32
results with no error (46), hangs (3) and traps reported by the compute image (exit code 7).

With the cache scrubbers (on from reset, interval 16), a partial campaign on the cache arrays
ran on 2026-12-19: ``python3 dv/scripts/seu_campaign.py --no-build --jobs 2 --ctrl-per-frame 0
--cmp-per-frame 0 --ctq-per-frame 0 --array-per-frame 1 --arrays 3,4,5,6,7,8,9,10,11,12,13``
(10 runs, seed 1; golden run cycles 2,183 to 99,131, unchanged). Read from the runs' logs:
``dcache_tag`` 1 logged; ``icache_data`` 2 logged; ``icache_tag`` 1 logged; ``dcache_data3``,
``dcache_data4`` (2) and ``dcache_data6`` rewritten by a refill before any read (masked);
``dcache_data7`` 2 logged: 6 logged, 4 masked, 0 dead, 0 unlogged, every run's results right,
no design assertion. No run reached the end with its upset unlogged, so the sweep after the
end did not act. The script counted every run as "no result" and failed: the testbench's
result line was not printed (its format, built from two literals, went straight to
``$display``); the line now goes through ``$sformatf``, which was not rebuilt or rerun.

After the day's merges (commit ``2771e71``, the testbench built by ``dv/run_tests.py --tb seu``)
an array-only campaign ran: ``python3 dv/scripts/seu_campaign.py --no-build --jobs 2
--frames 10 --ctrl-per-frame 0 --cmp-per-frame 0 --ctq-per-frame 0 --array-per-frame 6 --seed
7`` (60 runs over every array of the list, golden run cycles 2,183 to 97,647, 15.8 min on 2
jobs beside a CI run). Its summary: ITCM 1, DTCM 12, instruction-cache tag 5 and data 3,
data-cache tag 4, BTB 3 and pattern table 1 upsets all logged; 22 data-cache data and
register-file upsets rewritten by the design first; 4 register-file upsets stopped their hart,
which the watchdog recovered with right results. One register-file upset (hart 1, bit 954,
cycle 93,710) was neither logged nor rewritten: a register not read again before the end, which
no scrubber visits. The campaign therefore fails its logging rule (known-issues list); P_FAIL of
the array class 0.0667 [0.0262, 0.1593] before and 0 [0, 0.0602] after recovery.

With the register-file scrubbers (a register-file upset now flips any stored bit of x1 to x31,
with no read needed; the drain waits one register-file sweep too), the same array-only
campaign ran again: the SEU testbench built by ``IDSCP_NPROC=2 python3 dv/run_tests.py --tb
seu --jobs 2`` (all 14 sample lines passed), then ``python3 dv/scripts/seu_campaign.py
--no-build --jobs 2 --frames 10 --ctrl-per-frame 0 --cmp-per-frame 0 --ctq-per-frame 0
--array-per-frame 6 --seed 7`` (the same 60 planned runs; golden run cycles 2,183 to 97,647,
frames of 9,546 cycles, 38.3 s a run on average, 19.6 min of wall time on 2 jobs beside other
work). No run was unlogged and no design assertion fired, so the campaign passes its logging
rule. Per array (injected / logged / masked / dead): ITCM 1/1/0/0, DTCM 12/12/0/0,
instruction-cache tag 5/5/0/0 and data 3/3/0/0, data-cache tag 4/4/0/0 and data (codes 0 to 7)
22/4/18/0, register file of hart 0 4/4/0/0, of hart 1 5/3/0/2, BTB 3/3/0/0, pattern table
1/1/0/0. The run that failed before (hart 1, drawn bit 954, cycle 93,710) now upsets bit 30 of
x29 and was logged by the scrubber 14 cycles after the flip; the two dead upsets were data bits
of hart 1's x27 and x31, never written by its program (both valid copies clear, so the word
reads as zero with no check). One register-file upset (hart 0, x11 bit 2) was read, stopped the
hart and was recovered by the watchdog and the firmware with right results. P_FAIL of the array
class: 0.0167 [0.0029, 0.0886] before and 0 [0, 0.0602] after recovery. The campaign's draws
(bits below 1,024) reach the 1,023 word bits of a register file and one valid bit; the valid
copies are covered by the sample line ``top_seu_arr_regfile0_valid`` and by ``cmp_rf_scrub``.
The full campaign (``make seu``) was not rerun.

Earlier the same day a reduced campaign ran on the machine at a load average near 40:
``python3 dv/scripts/seu_campaign.py --no-build --jobs 2 --ctrl-per-frame 2 --cmp-per-frame 3
--ctq-per-frame 1 --array-per-frame 2`` (80 runs, seed 1). Golden run: cycles 2,179 to 108,957
(frames of 10,677 cycles), 60 s alone (0.55 ms a cycle). Measured: 53.0 s a run on average from
its upset to the end, 35.7 min of wall time on 2 jobs (planned 0.34 h). Figures:

=========  ======  =======  ==================================  ==================================
class      NFF     samples  P_FAIL before recovery (95 %)       P_FAIL after recovery (95 %)
=========  ======  =======  ==================================  ==================================
ctrl       6,807   20       0 [0, 0.161]                        0 [0, 0.161]
cmp        4,062   30       0.067 [0.019, 0.213] (2 wrong)      0.067 [0.019, 0.213]
ctq        1,209   10       0 [0, 0.278]                        0 [0, 0.278]
arrays     -       20       0.15 [0.052, 0.360] (3 restarts)    0 [0, 0.161]
=========  ======  =======  ==================================  ==================================

Every control-core and queue upset gave its voter event; of the 20 array upsets 16 were logged
and 4 (data-cache data words) rewritten by the design before an error event; the three
register-file upsets stopped their hart, which the watchdog timed out and the firmware
restarted from a context, with right final results. The two compute-core failures: an upset of
the write-back register (``wb_q``) gave a wrong CRC32 of hart 0 with no error (the compute core
is protected only at its arrays), and an upset of hart 1's fetch PC made it take an illegal
instruction trap, which the compute image reports through its tohost and so ends the run before
the watchdog could restart the hart. At the measured 53 s a run, the default campaign (2,000
runs) takes about 3.7 h on 8 cores at that load; the script's plan from the golden run's speed
is 2.1 h. The golden process itself used 27.9 s of processor time for the 108,957 cycles
(0.26 ms a cycle, Verilator's closing report), so the machine's load about doubled the wall
times above. The campaign ran with a fixed watchdog timeout of 12,000 aon cycles; ``top_seu``
now sets 6,000 per hart (still 12,000 in bringup-min), because in server-main the four harts
sharing the pipeline took longer than that between two heartbeats during their table build, so
every hart was timed out and restarted again and again. A check of the final script at a
lighter load (``--frames 1 --ctrl-per-frame 1 --cmp-per-frame 1 --ctq-per-frame 0
--array-per-frame 1 --seed 7``, 3 runs, present ``top_seu``) passed: golden run 26 s
(0.25 ms a cycle), 14.2 s a run; at that speed the default campaign is planned at about 1 h on
8 cores.

``make test`` sample (``IDSCP_NPROC=3 python3 dv/run_tests.py --tb seu --jobs 2``, same day,
with the present ``top_seu``): 11 lines passed, with a register-file line on hart 0 whose
upset word was rewritten before it was read (masked); that line was then replaced by the
present hart-1 line, which passed alone (``--test regfile1``). Every other control-core, queue
and array line logged its upset; the compute-core fetch-PC line and the hart-1 register-file
line each stopped a hart, which the watchdog timed out and the firmware restarted, with right
results.
After the change to the cache and register-file structure (instruction-cache metadata RAM,
line-wide data-cache RAM, banked register files), the same sample
(``IDSCP_NPROC=4 python3 dv/run_tests.py --tb seu --jobs 4``, 2026-12-19) gave 10 passed and
``top_seu_cmp_fetch_pc`` failing (listed in the known issues): the DTCM, instruction-cache data,
data-cache tag and hart-1 register-file upsets were each logged two to six cycles after the
flip (the register-file one stopped hart 1, which the firmware restarted once, with right
results). The arrays without a sample line were run once by hand on the same bringup-min
binary (same plusargs as the sample, seed 1; not part of ``make test``), 24 runs, all with
right results: ``icache_tag`` (bit 5, cycle 35,000) and ``icache_data`` bit 65 (a parity bit
in the metadata) logged two cycles after the flip, as did the ITCM (bit 3, cycle 50,000);
hart 0's register file twice rewritten before it was read (masked); ``dcache_data0`` to
``dcache_data7`` at bit 5 of the same read (cycle 55,000): codes 6 and 7 (block 3 of the
line) logged, 2 and 83 cycles after the flip, codes 0 to 5 rewritten first;
codes 0 to 7 at cycle 40,000, and codes 0, 3 and 7 at other bits or cycles, were all
rewritten first.
With one set per instruction-cache metadata row (2026-12-20, bringup-min):
``top_seu_arr_icache_data`` passed (logged 1,323 cycles after the flip), and by hand on the
same binary ``icache_tag`` bit 119 (set 5, tag bit 4, cycle 35,000, seed 777) was logged three
cycles after the flip, and ``icache_data`` bit 1,450 (word 21, parity bit 64 in set 5's
metadata, seed 778) was rewritten by a metadata write of the set three cycles after it, both
with results unchanged.

With the return-stack parity and the predictor's check at lookup (``IDSCP_NPROC=2 python3
dv/run_tests.py --tb seu --jobs 2``, 2026-12-19, after ``make seu-targets``): the fourteen
lines pass, among them the new ``top_seu_arr_ras`` (hart 0's speculative return-stack entry 3,
bit 9, flipped at the pop of cycle 46,585 that reads it and logged in the next cycle, results
unchanged) and ``top_seu_ctq_entry`` under its new target index (the same register, logged
one cycle after the upset). The BTB and pattern-table lines are logged in the cycle after the
flipped lookup (the check at lookup sees the flip in its own cycle). ``top_seu_cmp_fetch_pc``
is classified failed, as the known-issues list describes for an unexpected trap of the upset
hart (hart 0 ended with code 0x402 108 cycles after the upset); the line is judged by its
checks and passes. The same line on commit ``60d3beb``, before these changes, ended the same
way at the same cycle.

``top_seu_cmp_fetch_pc`` with the campaign's error limit (2026-12-19, bringup-min, the SEU
testbench as it was before the "SEU class" line was added, the line's plusargs and
``+verilator+error+limit+100000``): the front end's ``ReqIsHartState`` assertion fired once,
two cycles after the upset, and the run went on to the end with every result right, no hart
restart and the ITCM upset logged (the class masked); the runner's ``cmp_upset`` rule on the
same binary passed the line with "1 design assertion messages after the compute-core upset".
The line as it stands (the "SEU class" line and ``+seu_cmp_upset``) was verilated without
error the same day, but its build did not finish on the shared machine before the end of the
day, so it has not run: the class it prints is not recorded here.

TMR test bug
~~~~~~~~~~~~

A deliberately wrong cell, applied to a copy of the tree and never to the product: in
``rtl/common/idscp_tmr_reg``, each copy's next state when not enabled is its own value instead
of its voter's output (``next_a = (en_i ? d_i : copy_a_q) ^ inj_i``, likewise for copies B and
C), so an upset is outvoted but never scrubbed. ``ctrl_tmr_inject`` must fail on it. Run
2026-12-19 (``python3 dv/run_tests.py --tb ctrl_core --test ctrl_tmr_inject`` in the copy):
both configurations fail, "target 9 bit 24 at cycle 212: copies still disagree 13 cycles later"
(copy A of ``gen_pmpaddr[1].u_pmpcare_q``, a register that is not written in that window). On
the product the same test passes in both configurations: 150 upsets over the 75 voted
registers, one voter event each.

The counting rule (``ctrl_tmr_stuck``): on a copy of the tree with the previous rule (the new-bit
register ``u_mm_new_q`` of ``idscp_ctrl_core`` loaded with one bit when the OR of all mismatches
rises, ``.d_i((|mm && !(|mm_q)) ? NumMm'(1) : '0)``), the test, built for server-main in the copy
and run with the runner's seed, fails: "1 voter events for 29 cycles with new disagreements (1
stuck copy, 32 upsets)" (2026-12-20). On the product it passes in both configurations ("stuck
copy and 32 upsets in 28 cycles, all counted"), as do ``ctrl_tmr``, ``ctrl_tmr_inject`` and
``ctrl_tmr_cnt``.

Environment and units
---------------------

This part covers the verification environment (``dv/env``), the unit testbenches of the
common cells, the SECDED codes, the TCM subsystem, the AXI4 subordinate, the load-store unit
with the AXI4 manager, the context transfer queue, the error management unit, the watchdog,
the interrupt controller and the hart run controller (``dv/tb/<unit>``), and the test runner
(``dv/run_tests.py``). Every expected value comes from a reference model or an independent
implementation written from the unit pages under ``units/``, the register map and
:doc:`architecture`; no test reads the design's internal state to predict a result. The
hierarchical accesses into the design are the fault injections the pages name, and a few
read-backs of what an injection stored:

* the copies ``copy_a_q``/``copy_b_q``/``copy_c_q`` of ``idscp_tmr_reg``, forced for one
  cycle (``tmr_reg``, ``ctrl_tmr_inject``, ``ctq_force``);
* the ``mem_q`` array of the RAM model inside each TCM bank (``u_itcm.u_ram``,
  ``gen_dtcm_bank[b].u_bank.u_ram``), whose stored code words get bits flipped, and the held
  state of a bank (pending word, pending index, held write code word, held read index),
  inverted in the cycle it holds an access (``tcm_upset``);
* the instruction cache's tag and data RAM words (parity upsets) and a compute hart's
  register-file array (``cmp_rf_parity``; read back by ``cmp_rf_inject``).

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
                           strobes stay inside each beat's lanes; ``+axi_hostile`` gives it
                           the hostile schedule of `Hostile bus ordering (+axi_hostile)`_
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
Register-bus agent         requester for one register target, standing in for the peripheral
(``idscp_reg_*``)          crossbar's slot: at most one request a cycle, held with its payload
                           until ``req_ready`` or withdrawn at reset, random payload while no
                           request is valid, random idle cycles or a named cycle per access,
                           and optionally a random pick among the requesters waiting; answers
                           in order, each checked against the expected answer the environment's
                           model gives (err, read data outside don't-care bits, latency window
                           in cycles after acceptance, or the cycle the model names); a
                           response with nothing outstanding and an access left unanswered past
                           its window fail. The environment's cycle engine calls the driver
                           after each clock edge and before the next; the watchdog testbench
                           extends it with its clock crossing (``wdt_cross_driver``).
                           ``idscp_reg_if`` asserts known valids and ready, known payloads
                           while valid, and a request not taken held or withdrawn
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

Hostile bus ordering (``+axi_hostile``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

By default the AXI4 memory agent makes the friendliest legal choices: a write is applied to its
memory when its last W beat and its AW are in, and a read burst takes its data when its first
R beat goes out. A manager that issues a read before an older write to the same bytes has had
its B passes such a subordinate whenever the write's data arrives first. The AMBA AXI and ACE
Protocol Specification ("Transaction Identifiers and Ordering": read ordering, normal write
ordering, read and write interaction) allows more: transactions of different IDs may complete
in any order and read bursts of different IDs may be interleaved, there is no ordering between
reads and writes (even with one ID), and a manager that needs a read to see a write waits for
the write's response. The plusarg ``+axi_hostile`` gives the memory agent a hostile schedule
(``idscp_axi_mem_hostile``) that uses this freedom, and is still legal:

* read data is sampled at AR acceptance, so a read overtakes every write that has not had its
  B handshake;
* a write becomes visible in the memory only at its B handshake;
* due responses of different IDs are returned in random order, and R bursts of different IDs
  are interleaved beat by beat (``+axi_hostile_interleave=0`` turns interleaving off); one ID
  keeps its order, and a beat on the bus stays until its handshake;
* each transaction gets 0 to ``+axi_hostile_lat`` (default 32) extra cycles of latency, one in
  eight up to four times that, on top of the test's own latency;
* AWREADY, WREADY, ARREADY, BVALID and RVALID stall in random runs on top of the test's own
  back-pressure: a run starts with ``+axi_hostile_stall`` percent per cycle (default 25) and
  lasts 1 to ``+axi_hostile_run`` cycles (default 8).

The schedule has its own generator, seeded by ``+axi_hostile_seed=<n>`` or else from the
simulation's seed (which the runner derives from the test name); it never draws from
``$urandom`` after its construction, so a friendly run draws exactly what it drew before. At the
end of a test the agent prints how many reads were sampled while an overlapping write awaited
its B (zero for a design that waits for the B, as the load-store unit's MSHRs do), how many
writes were applied at their B, how many R beats went out while another burst was open and the
stall cycles. In the top-level testbench ``+axi_hostile`` also makes the boot load a hostile
legal requester on the subordinate port: bursts of random length (1 to 16 beats), IDs spread
over all 16, one burst in four sent as narrow byte or halfword beats with strobes on their own
lanes only, 60 % valid on AW, W and AR and 60 % ready on B and R; the read-back of every burst
still checks the image.

The hostile lines are named ``<test>.hostile<k>``: the runner gives each its own seed and run
folder and tells the testbench the name before the dot. They run in both configurations:
``lsu_random``, ``lsu_conflict`` (three seeds each), ``lsu_store_pressure`` (two),
``lsu_store_order`` (one) and ``lsu_errors`` (server-main, one) in ``dv/tb/lsu``;
``icache_random`` (three seeds), ``icache_inv`` and ``icache_cancel`` (one each) and
``icache_errors`` (server-main) in ``dv/tb/icache``; ``top_crc4``, ``top_stream`` (two seeds
each), ``top_demo`` (one) and ``top_rst_rand`` (two) in ``dv/tb/top``.

What ran (2026-12-20, on a heavily loaded machine): every hostile line of ``dv/tb/lsu``
(19, both configurations) and of ``dv/tb/icache`` (11) passed on the design; the interleaving
was active (the LSU runs sent 16 to 1,501 R beats while another burst was open) and no read
of a correct design was ever sampled while an overlapping write awaited its B. The top-level
hostile lines' builds did not finish within the runner's 30-minute build limit on that
machine; run by hand on the binaries once they were built, all 14 top-level hostile lines
passed in both configurations (hostile memory schedule and hostile boot-load requester, the
boot read-back and the reference-model comparison included; server-main ``top_crc4.hostile1``:
33 boot bursts, 7 of them narrow, 3,594 writes applied at their B, 397 interleaved R beats),
as did bringup-min ``top_crc4`` with random RAM output after writes and idle cycles.

Planted bug, 2026-12-20: on a copy of the tree, the MSHR's AR request was changed so that it no
longer waits for the older store-buffer entries of its line (``idscp_lsu_mshr``:
``ar_want[i] = (state_q[i] == MshrAr)``, dropping ``&& !sb_older[i]``), so a refill read can
be issued ahead of an older buffered write-through store to the same line. In the friendly
mode ``lsu_random``, ``lsu_errors``, ``lsu_store_pressure`` and ``lsu_store_order``
(server-main) and ``lsu_random`` and ``lsu_conflict`` (bringup-min) still passed; only
server-main ``lsu_conflict`` failed (``cycle 3222 hart 3 LsuLr size 2 addr 80002014: rdata
3b2c6948, model 3b2c6461``). In the hostile mode 16 of the 18 hostile lines run on it failed
with stale data (server-main ``lsu_store_pressure.hostile1``: ``cycle 193 hart 0 LsuLoad size 2
addr 80260008: rdata 00060000, model 00060006``; ``lsu_random.hostile1``: ``cycle 15033 hart 0
LsuAmo AmoAdd size 2 addr 80004054: rdata 1e82974c, model 1e82977c``), each with 9 to 178
reads sampled before an overlapping write's B; ``lsu_store_order.hostile1`` (both
configurations, no such read) and bringup-min ``lsu_random.hostile1`` passed.

RAM models that behave like the macros
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The RAM wrappers guarantee read data only in the cycle after a read, and nothing for a read of
the word being written in the same cycle (:doc:`units/common`, "RAM wrappers"). The simulation
models enforce it under plusargs: ``+ram_poison=1`` (random output in every cycle that does not
follow a read) and ``+ram_rdw_poison=1`` (also a random same-word read during a write). The lines
``icache_random.ram_poison``, ``icache_random.ram_rdw``, ``lsu_random.ram_poison``,
``lsu_random.ram_rdw``, ``lsu_conflict.ram_rdw``, ``lsu_scrub_traffic.ram_rdw``,
``lsu_random_zilsd.ram_rdw`` and ``lsu_ecc_stress.ram_rdw`` (both configurations) run them; the
last four exercise the data cache's row registers and tag rules (:doc:`units/lsu`, "Data
cache", reads of an entry written in the same cycle) with many harts on few sets, the
scrubber's reads among stores, 8-byte accesses and stores beside single-bit upsets. For the
instruction cache ``icache_random.hostile_rdw`` (with the hostile memory), ``icache_inv.ram_rdw``
(the walk), ``icache_errors.ram_rdw`` (parity invalidations) and ``icache_scrub_traffic.ram_rdw``
(the scrubber under traffic) run them too, each in both configurations. The macros' own
behavioural models
(``syn/ram/models``) follow the LIB in the same way, and ``dv/tb/ram`` (``ram_macros``) drives
the asap7 wrappers on them at random against a reference array, checking each read and that a
macro-backed output does not hold.

What ran (2026-12-20), on models that poisoned both cases at once: ``icache_random`` and most
other instruction-cache and load-store tests failed (tag parity events, ``WayHitOneHot``,
corrected data-cache events and wrong load data). With the same-word case alone left at old
data, server-main ``icache_random`` and its three hostile lines passed: the instruction cache
relies on old data for a read of the word written in the same cycle, not on a held output.
The data cache was not separated (its unit page states that a read of the entry being written
returns the old contents). Then, with the held-output part always on and the same-word part
under its plusarg (run by hand on binaries of that model): ``lsu_random`` (both
configurations), server-main ``lsu_conflict`` and ``icache_random`` (both) passed with random
output after writes and idle cycles, so no data-cache or instruction-cache user relies on a
held output there; ``lsu_random`` and ``icache_random`` with the same-word read poisoned
failed in both configurations (``ErrSrcDcacheData`` correctable events; ``WayHitOneHot`` and
``ErrSrcIcacheTag`` events). ``ram_macros`` passed (57,339 reads checked over the six shapes;
the macro-backed outputs changed in 8,066 to 14,570 unchecked cycles). On a copy of the tree with the
former model of ``fakeram7_2048x39`` (output held after writes and idle cycles) it failed:
``tb_ram: 1p 72x4096: output held after every write and idle cycle``. The TCM, front-end and
compute-core testbenches have not run under ``+ram_poison=1``.

With one set per instruction-cache metadata row (2026-12-20, ``--tb icache``): every
instruction-cache line passes, the ``.ram_rdw`` and ``.hostile_rdw`` lines included. On the
design with two sets per row (a copy of the tree at the commit before) those ten lines failed
in both configurations: ``icache_random.ram_rdw`` with ``cycle 6911: unexpected event on port
0: ErrSrcIcacheTag ... addr 00800001e0 syndrome 02 hart 1/1`` (server-main) and ``cycle 2993:
unexpected event on port 0: ErrSrcIcacheTag ... addr 0080000480`` (bringup-min), the other
lines with ``ErrSrcIcacheTag`` events as well, except ``icache_scrub_traffic.ram_rdw``:
``WayHitOneHot`` (server-main) and ``cycle 229: unexpected event on port 1: ErrSrcIcacheData
... addr 00d1929e98 ... hart 4/0`` (bringup-min, a scrubber event on a garbage tag). The
data RAM's same-word case (a refill beat written while a lookup or the scrubber reads that
word, 60 times in a server-main ``icache_random`` run of 30,000 fetches) is checked by
``DataRdwUnused``; it did not fire.

With the data cache's row registers and tag rules (2026-12-20): the ``.ram_rdw`` lines of
``dv/tb/lsu/tests.list`` pass in both configurations through the runner (118 passed, the known
``lsu_stream`` failure apart); every other line of that list, run by hand with
``+ram_rdw_poison=1`` added, passed except ``lsu_stream`` (its known throughput figure) and
server-main ``lsu_ecc_b2b`` (its stimulus-strength check: 39 data events in 160 rounds, the
poisoning's random draws changing the stream). The design before them fails
``lsu_random.ram_rdw`` (server-main ``err_sb: unexpected error event ErrSrcDcacheData
sev=SevCorrectable addr=80000014 syndrome=54 req=1/0``) and the other new ``.ram_rdw`` lines
(for example bringup-min ``lsu_scrub_traffic``: ``unexpected error event ErrSrcDcacheTag``).

Coverage
~~~~~~~~

Covergroups use plain coverpoints and crosses only and are read from each run's
``coverage.dat`` (``--coverage-user``), never through ``get_coverage()``;
``dv/run_tests.py --coverage`` merges the bins of the tests that ran. The testbenches of the
context transfer queue, the error management unit, the watchdog, the interrupt controller and
the hart run controller have no covergroups of their own: their cover points are the directed
tests listed with them, not measured bins.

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
``cg_tcm_rsv``          memory x reservation event: ``cmp_d``, ``cmp_if`` or the scrubber
                        granted as the holder, a fixed partial write held back for a compute
                        holder, a compute holder's time-out; in the ITCM a grant in the
                        holder's place with and without a fixed request, one due to
                        ``cmp_d``'s DTCM holding with no compute holder of the ITCM, the place
                        turn owed and paid, the holder granted over a fixed request while the
                        place turn is owed
======================  ======================================================================

Runner (``dv/run_tests.py``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The runner implements the test registration contract of the project: it reads every
``dv/tb/<tb>/tests.list`` and every ``tests_<area>.list`` beside it (``dv/tb/top`` has
``tests_restart.list`` and ``tests_errors.list``), builds each testbench once per configuration
named there (Verilator
``--binary --timing --assert --x-assign unique --x-initial unique --coverage-user``, ``-j`` the
number of processors, ``-GConfig=N``, into ``build/test/<tb>-<config>/obj``; the testbench's own
waivers, each with its reason, are in its ``tb.f``), runs each line in its own folder
``build/test/<tb>-<config>/<test>/`` with a seed fixed per test name and
``+verilator+rand+reset+2`` (a name ending in ``.<variant>``, such as ``lsu_random.hostile2``,
runs the test before the dot at the seed of the whole name, so that one test runs at several
seeds; no ``+seed=`` plusarg is read), builds the programs first (``make -C sw progs``) when a line has
``prog=``, and runs ``dv/scripts/qemu_compare.py`` after a passing ``qemu`` line. A test passes on
exit code 0 with ``TEST PASSED`` and no ``ASSERT FAILED`` or ``%Error`` in its log; a
``cmp_upset`` line (an upset of a compute-core flop in the SEU sample, see `SEU campaign`_) runs
with the campaign's error limit and counts its ``[ASSERT FAILED]`` messages instead. A failing test
named in the "Known failing tests" section of :doc:`known-issues` is reported as a known failure and
does not fail the run; a testbench that does not build fails all its tests. The last line is
``N passed, N failed``. Options: ``--tb <name>`` (repeatable), ``--test <text>``, ``--jobs N``
(builds and tests in parallel), ``--coverage``, ``--coverage-build`` (see `Sign-off targets`_).
Builds are at ``OPT_FAST=-O1 OPT_SLOW=-O0``.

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
``rst_sync_tmr``
  The triplicated reset synchronizer (``idscp_rst_sync_tmr``): the same 200 resets and the same
  timing checks; in every fourth round one chain (its first or its output flop, at random) is
  forced released for one cycle while the reset is held, and in another one chain is forced
  back to reset for one cycle while the domain runs: the output must not move in either case,
  nor after the force is released. Two chains forced to reset together must assert the output
  (a majority, not an OR), and it must be released again one edge after the force ends. On a
  copy of the tree with the voter replaced by an AND of the three chains (reset while any chain
  is in reset), the test failed at its first upset while the domain runs. The cell has three
  outputs, one per copy of the domain's triplicated registers: every check above is made on
  all three, and in every fourth round one output voter is forced low for a moment while the
  domain runs: exactly that output must fall, the other two must stay high.

TCM subsystem (``dv/tb/tcm``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

One engine drives all five ports in every cycle and checks them against ``tcm_model``: address
decode and access rules (configured sizes, ports that cannot reach a TCM, AMOs to the ITCM,
strobes outside the DTCM half, partial AMO strobes), the firewall (compute writes to the ITCM,
compute accesses to the private window: ``err`` and an ``ErrSrcFirewall`` event with address,
requester and zero syndrome), the per-bank arbitration (``tcm_arb_model``, from the TCM page's
"Arbitration", "8-byte compute accesses" and "Background scrubber": fixed order ``ctrl_d``,
``ctrl_if``, ``sub``, then the compute group, ``cmp_d``/``cmp_if`` alternating, then the
scrubber; a starvation count per compute requester; the reservation, its candidates, its
round-robin handover after the last holder and its release on the holder's grant, on 64 cycles
in a row without a request of a compute holder or on the scrubber's withdrawal; in the ITCM the
grant in a compute holder's place, for the other compute requester of the ITCM's compute holder
and for ``cmp_if`` in a cycle after one in which ``cmp_d`` held a DTCM bank's reservation, before
the fixed group and the rest of the compute group; the holder turn and the place turn; the hold
of fixed partial writes and AMOs while a compute requester holds; the scrubber's request timer
and bounded wait), the bank busy in the cycle of a read-modify-write's pending write,
every response exactly one cycle after acceptance (``err``, ``poison``, ``rdata`` in its lane),
and the contents in acceptance order (partial writes, AMOs, forwarding). Error requests must be
accepted at once. ECC errors are injected by flipping one or two bits of a stored code word;
the model predicts the decode (corrected data or poison), the ECC event (source, severity,
word address, requester, syndrome) and that a read does not write back while a partial write
or AMO does. After every reset the banks zero-fill: no request may be accepted meanwhile, and
every word reads zero afterwards. Each bank's scrubber request is checked against the model in
every cycle, and its grants too while no word holds an injected error (otherwise a scrubber read
may write a corrected word back, and the cycle two later may be busy). In every cycle
``tcm_bound_monitor`` checks the waiting bounds of the specification from the observed grants:
``cmp_d`` granted within (*L* + 2 + *E*) *P* + *R* cycles of its first denied presentation (*R* =
4 + *E* in a DTCM bank, 8 + 2 *E* in the ITCM while ``cmp_if`` withdraws no refused fetch),
``cmp_if`` presented in every cycle within *L* + *R'* + 4 + *E* (each holding before it 4 + *E*),
a starvation grant only to the holder or to a requester in a compute holder's place (the
model's holder and place), a requester in that place denied in at most one non-busy cycle in a
row while it requests there, a holder's starvation grant at least *L* + 1 cycles after the
requester's previous grant, a holder's only after a fixed-group turn since the bank's previous
starvation grant of a holder and one in the holder's place only after a turn since any previous
one, ``ctrl_d`` (outside the read-modify-write hold) losing at most one free cycle and three
cycles in a row in a DTCM bank, two and four in the ITCM (four plus the run's write-back cycles,
at most six); and one cycle after each acceptance the DTCM write snoop (valid and word
address for an accepted write or AMO to a DTCM bank by any port but ``cmp_d``). While a test
sets ``scrub_relaxed``, a cycle in which a bank grants nothing is not checked. A ``cmp_d``
request to the DTCM with all eight strobes and no AMO is the 8-byte block access of both DTCM
banks: the model grants it in both banks or neither by the specification's rule ("8-byte
compute accesses": the pair order of both banks, the hold of the fixed groups, the scrubber as
holder, the forfeited turn), applies both words at its acceptance (so a block read that saw
half of another port's write would mismatch), and expects one event per corrected or
uncorrectable word on that word's bank; the monitor checks the block access's bound when it is
presented in every cycle (*L* + 4 + *E*, *L* + 8 + *E* while a scrubber runs), a wait of at
most 2 + *E* cycles once the model's pair order of both banks holds and ``ctrl_d``'s three free
cycles. Where a bank's busy state is uncertain (a pending write that may have been dropped), the
model follows the observed grant for that cycle.

``tcm_random``
  Windows initialised with full-word writes; one cycle with a request on each of the three
  memories (all three granted together); 20,000 cycles (15,000 in bringup-min) of random
  traffic on all ports with random valid patterns, random injections and ``starve_limit``
  changes (0, 1, 3, 8, 20).
``tcm_reset``
  As ``tcm_random`` with resets under traffic.
``tcm_starve``
  Reads only, for ``starve_limit`` 0, 1, 4, 8 and 30. ``ctrl_d`` and ``sub`` read DTCM bank 0
  and ``ctrl_if`` the ITCM in every cycle while ``cmp_d`` reads bank 0 and ``cmp_if`` the ITCM:
  the longest run of denials of each compute port must be exactly *L*, starvation grants must
  occur and ``ctrl_d`` and ``ctrl_if`` never lose two cycles in a row. Then ``ctrl_if``,
  ``cmp_d`` and ``cmp_if`` all read the ITCM in every cycle: each compute port keeps its own
  count; ``cmp_d`` is denied at most *L* + 10 cycles in a row, ``cmp_if`` at most *L* + 8, both
  are granted and ``ctrl_if`` never loses two cycles in a row.
``tcm_ecc``
  Directed single and double errors on the ITCM and both DTCM banks: reads (twice: no
  write-back), partial writes and AMOs over single errors (merged word written clean), double
  errors on reads, partial writes and AMOs (poison, nothing written), cleared by a full-word
  write; the number of events per case is checked.
``tcm_scrub``
  Single errors and one double error in idle words of every bank; with the scrubber on and no
  other traffic, one sweep corrects each single error and logs it exactly once
  (``ErrSrcScrub``, correctable, word address, the model's syndrome, requester ``SrcScrub``)
  and logs the double error as uncorrectable with the array's source without writing it; read
  back afterwards, the corrected words are clean and the double error is still poisoned.
``tcm_scrub_wait``
  ``cmp_d`` streams reads into DTCM bank 0 and ``ctrl_if`` into the ITCM in every cycle while
  the scrubber requests in every cycle, with no injected error, so that every scrubber request
  and grant is predicted: after ``ScrubMaxWait`` (16) denied cycles the request is urgent; at
  the end of that urgent cycle, denied too, it is a candidate for the reservation, holds it
  from the next cycle and is granted there (on the ITCM possibly one cycle later for the owed
  turn): denied exactly 17 cycles on the compute-only bank, 17 or 18 on the ITCM, never on the
  idle bank, and the streams keep flowing.
``tcm_scrub_collide``
  The corner case "a scrubber write-back colliding with a control-core store to the same
  word": a control-core store to a word, accepted in the cycle after the scrubber read that
  word with a single error (the write-back would land one cycle later), full and partial, DTCM
  and ITCM. The store's data must end in the word with valid check bits (read back clean) and
  exactly one event, the scrubber's, is logged.
``tcm_inject``
  Error injection on each array (``inj_i`` index ``InjItcm``, ``InjDtcm0``, ``InjDtcm1``): the
  next full-word write of the control core stores its code word with ``bit_a`` (and ``bit_b``
  for a double) inverted, ``inj_done`` pulses once for that array only and the testbench then
  clears arm. The next read reports what the model predicts from the flipped word: a single
  error corrected (correctable event, written back, the next read clean), a double error
  poisoned on both reads with an uncorrectable event each and nothing written back. A bit
  index past the code word inverts nothing and still completes.
``tcm_upset``
  Single upsets of the held state of DTCM bank 0 and the ITCM (specification: "Control and held
  state"), in the cycle it holds an access: a bit of the second copy of the pending word (the
  word is written with its two highest check bits inverted, so the next read is
  uncorrectable), a bit of the pending index (nothing written, the word keeps its old data), a
  bit of the held write code word of a partial write (answered with poison, nothing written)
  and a bit of the held read index (answered with poison). Each raises one uncorrectable event
  with syndrome 0xFF; no case may write wrong data with fresh check bits.
``tcm_voter``
  Voter disagreements of the TCM's triplicated registers (TCM page, "Control and held state"),
  with random traffic on every port: one copy of the response state inverted for one cycle (one
  ``ErrSrcTcmVoter`` event, correctable, address zero, syndrome 1); copy C of the ITCM sweep
  state held wrong (one event); while it is held, one copy of DTCM bank 1's pipeline control
  inverted (one more event: the stuck copy masks nothing else); copies of the ITCM's and DTCM
  bank 0's pipeline control inverted in one cycle (one event, syndrome 2); the held copy
  released (no event). Every event goes through the error-event scoreboard (an unexpected one
  fails), and the count is checked after each case. On a copy of the tree in which the voter event is a level
  (``valid = |mm_q`` in ``idscp_tcm``, one event per cycle while a register disagrees), the test
  fails in server-main with "err_sb: unexpected error event ErrSrcTcmVoter sev=SevCorrectable
  addr=0 syndrome=0" repeated while the sweep-state copy is held (2026-12-20). On the product it
  passes in both configurations.
``tcm_upset_collide``
  On DTCM bank 0 and on the ITCM: a partial write of word A, then, in the next cycle, a read of
  word B of the same bank that holds a single-bit error; the second copy of A's pending word is
  upset in the cycle of the pending write, which is the cycle in which B's read reports its
  correction. Exactly two events must come: B's correctable one (syndrome checked) and A's
  held-state one (uncorrectable, 0xFF); A then reads back uncorrectable, B clean.
``tcm_pair``
  Block writes and reads of ``cmp_d`` (also with ``addr[2]`` set, which selects nothing), read
  back by single-word reads of ``ctrl_d`` and ``sub``; single-word full and partial writes of
  ``ctrl_d`` and ``sub`` into the blocks read back by block reads; a block access into the
  private window (firewall), strobes in both halves that are not all eight and an 8-byte DTCM
  write of ``ctrl_d`` (all three ``err``); a block access together with a ``ctrl_d`` access to
  a word of another or the same block and an ITCM read.
``tcm_pair_torn``
  The rule that a block read never sees half of another agent's update: ``ctrl_d`` writes word
  0 = *k*, then word 1 = *k* of one block in a loop while ``cmp_d`` reads the block in every
  cycle and ``sub`` writes other words of both banks; every block read must be (*k*, *k*) or
  (*k*, *k* - 1), and at least one read must fall between the two word writes.
``tcm_pair_ecc``
  Single and double errors in word 0, word 1 and both, read by a block access: corrected data,
  one event per word on its bank (syndromes checked), poison for a double error in either
  word; the second read raises only the double errors (singles written back); a block write
  clears both; a corrected word's write-back followed by a ``ctrl_d`` write of that word.
``tcm_pair_starve``
  ``cmp_d`` presents a block access in every cycle (reads of a block whose words ``ctrl_d`` and
  ``sub`` write, a quarter of them block writes of another block), for ``starve_limit`` 0, 1,
  4, 8 and 30, while ``ctrl_if`` fetches from the ITCM in every cycle. With reads of ``ctrl_d``
  on bank 0 and ``sub`` on bank 1 in every cycle (banks never busy) the longest wait of the
  block access must be exactly *L* and ``ctrl_d`` may lose at most one cycle in a row. Then
  read-modify-writes to one bank are presented only in cycles ``4k`` and ``4k + 1`` and to the
  other only in ``4k + 2`` and ``4k + 3`` (withdrawn when not taken), so that without the holds
  each bank would be busy with its two pending writes while the other takes its two. Three
  schedules: ``ctrl_d`` partial writes on bank 0 and ``sub`` partial writes on bank 1; ``sub``
  on bank 0 and ``ctrl_d`` AMOs on bank 1; ``ctrl_d`` alone on both banks: the read-modify-write
  hold must be seen in every run and in both banks of each schedule. A fourth: ``ctrl_d``'s
  read-modify-writes to bank 0 in cycles ``4k`` and ``4k + 1`` (reads otherwise) and ``sub``'s
  reads of bank 1 in every cycle: for *L* of 2 or more bank 1's fixed group (a read, which the
  read-modify-write hold does not keep back) must be held back for the block access while bank
  0 finishes pending writes granted before the holds. Besides the engine's checks each wait
  must end within *L* + 4 denied cycles, fixed requests must be granted in some cycles while the
  block access waits, and the ITCM fetch is never held.
``tcm_pair_random``
  ``tcm_random`` with 40 % of ``cmp_d``'s requests block reads and writes (a few into the
  private window).
``tcm_intermittent.<line>``
  ``cmp_d`` presented as the load-store unit presents a refused access: one cycle every *P*
  cycles (``+period``), withdrawn after a refusal, a new access after each grant; six accesses
  for each ``starve_limit`` from 1 to 8. ``+scen=itcm``: ``cmp_if`` reads the ITCM in every
  cycle, ``ctrl_if`` fetches in three cycles of every four and ``cmp_d``'s presentations meet
  its fetches; with ``+scrub=I`` the scrubber runs at interval 7 or 8, so that its urgent reads
  recur with a multiple of *P* (8, 24). ``+scen=dtcm``: ``ctrl_d`` presents a byte store to
  ``cmp_d``'s DTCM bank two cycles before each of ``cmp_d``'s presentations (its pending write
  lands in them), or streams byte stores from such a cycle on (``+stream``); ``block`` and
  ``block2``: the same with 8-byte block reads, ``ctrl_d``'s stores on bank 0 and, for
  ``block2``, ``sub``'s on bank 1. Lines for *P* = 3, 5, 8, 12, 16, 24 and 64. Each access must
  be granted within (*L* + 2) *P* + *R* cycles of its first denied presentation (checked also
  while it waits), every access must complete, ``ctrl_if`` never loses three cycles in a row,
  a scrubber read waits at most 2 *P* + 25 cycles, and each store of ``ctrl_d`` or ``sub`` is
  accepted within 2 *P* + 2 + 3 cycles (+ 2 where a block access waits), ``ctrl_d``'s held
  stores within 2 *P* + 2. On the design before the bank reservation (9798474) every line
  fails (its first error is a grant against the model's rules), and every DTCM line and every
  ITCM line with *P* a multiple of 4 also fails the bound, in server-main ``itcm_p8`` for
  example with "L 1 P 8: cmp_d access 000004b8 first denied in cycle 1546 not granted by cycle
  1579, bound (L + 2) P + R = 32 cycles" and, for *L* = 8, "not granted by cycle 2139, bound
  (L + 2) P + R = 88 cycles" (2026-12-20).
``tcm_place.<line>``
  The grant in the holder's place: ``cmp_d`` presents an ITCM read and presents again (the same
  access after a refusal, a new one after a grant) only after *K* grants of ``cmp_if`` fetches
  (``+k``, 1 or 2; each fetch presented in every cycle until granted) and *D* cycles after the
  last (``+d``, 1 to 10), as a replayed load whose code is in the ITCM needs its instructions
  fetched again; a fixed requester presents to the ITCM in every cycle (``+fixed``: ``sub``
  reads, ``ctrl_if`` fetches, ``ctrl_d`` single-word reads, or ``ctrl_d`` byte stores with
  ``sub`` reads), with ``+scrub`` the urgent scrubber too; lines for *L* = 1, 4, 8 and 40 in
  both configurations. A fetch must wait at most *W* = *L* + *R'* + 4 + *E* cycles and, while
  ``cmp_d`` holds, be denied at most 2 + *E* cycles (3 + *E* for the first of a holding); each
  ``cmp_d`` access must be granted within (*L* + 2 + *E*) *P* + *R* cycles of its first denied
  presentation with *P* = *K* (*W* + 1) + *D* (checked also while it waits; the bound monitor
  checks it with the measured *P*), no holding may time out, every access must complete, grants
  in ``cmp_d``'s place must occur, and the fixed group may lose at most two non-busy cycles in a
  row (granted in at least a third of the non-busy cycles, counted over the run). Cover points:
  ``cg_tcm_rsv``'s grants in the holder's place, place turn owed and paid. On the design before
  the grant in the holder's place (6428eaf) every line fails, its first error the fetch's wait
  in the holding and then the bound, in server-main ``sub_l1_k1_d3`` with "L 1 K 1 D 3: cmp_if
  fetch presented in cycle 1545 denied 4 cycles while cmp_d holds (holding 1) by cycle 1548,
  bound 3 + E (E 0)" and "L 1 K 1 D 3: cmp_d access 00000010 first denied in cycle 1544 not
  granted by cycle 1592, bound (L + 2 + E) P + R = 47 cycles (P 13)" (2026-12-21).
``tcm_place_dtcm.<line>``
  The grant in a compute holder's place for a DTCM holding: ``cmp_d`` presents a DTCM read
  (``+dbank``: a word of bank 0 or bank 1, or an 8-byte block read) that the DTCM's fixed group
  denies in every cycle (``+dfixed``: ``ctrl_d`` reads, ``sub`` reads or both, ``ctrl_d`` byte
  stores alone or with ``sub`` reads; for a block ``ctrl_d`` on bank 0 and ``sub`` on bank 1),
  and presents again only after *K* grants of ``cmp_if`` fetches (``+k``, 1 or 2; the first
  ``+lag`` cycles after the presentation) and *D* cycles after the last (``+d``), while the
  ITCM's fixed group requests in every cycle (``+ifixed``: ``sub`` reads, ``ctrl_if`` fetches or
  both); lines for *L* = 1 (with ``+lag=2``, so that a fetch meets the first cycle in the
  holder's place before its own count makes it a candidate), 8 and 40, nine in each
  configuration. A fetch must wait at most *W* = *L* + 4 + *E* cycles and, in the cycles in
  which ``cmp_d`` holds a DTCM bank's reservation, be denied at most 2 + *B* cycles (3 + *B* for
  the first of a holding); each ``cmp_d`` access must be granted within (*L* + 2 + *E*) *P* + 4 +
  *E* cycles of its first denied presentation with *P* = *K* (*W* + 1) + *D* + lag - 1 (checked
  also while it waits; the bound monitor checks it with the measured *P* when *P* is at most
  64), no holding of any bank may time out, every access must complete, ``cmp_if`` must be
  granted at least once with no holder of the ITCM in a cycle after one in which ``cmp_d`` held,
  and the ITCM's fixed group may lose at most two non-busy cycles in a row (granted in at least
  a third of the non-busy cycles). Cover point: ``cg_tcm_rsv``'s grant in the holder's place due
  to a DTCM holding. On the design before the DTCM term (bc3d0f6, with the model and monitor
  that match it) every line fails: the *L* = 8 and 40 lines first on the fetch's wait, in
  server-main ``b1_sub_ctrl_if_l8_k2_d5`` with "L 8 K 2 D 5: cmp_if fetch presented in cycle
  1706 denied 4 cycles while cmp_d holds a DTCM bank (holding 1) by cycle 1709, bound 3 + B (B
  0)", and at *L* = 40 also on the bound, the progress and the time-out, in
  ``b0_ctrl_d_both_l40_k2_d4`` with "L 40 K 2 D 4: cmp_d access 00108a38 first denied in cycle
  1544 not granted by cycle 5497, bound (L + 2 + E) P + R = 3952 cycles (P 94)" and "1 compute
  holdings of bank 1 timed out"; the *L* = 1 lines, whose waits the old rule keeps within the
  bounds (a fetch's own count makes it the ITCM's holder after one denial), only on "no cmp_if
  fetch granted after a cycle of cmp_d's DTCM holding with no ITCM holder". On a copy of this
  design with the DTCM term tied off every line fails on the model's grant ("cycle 1707 bank 0:
  granted 1, model 4") and the monitor's "port 4, in a compute holder's place (holder -1),
  denied 2 non-busy cycles in a row"; with the place term's priority over the rest of the
  compute group removed, ``tcm_random`` fails on "granted 3, model 4"; with the place turn never
  owed, ``tcm_place.ctrl_d_l4_k2_d1`` fails on "ctrl_d denied 3 cycles in a row, 3 free, bound 4"
  (2026-12-21).
``tcm_fw_low``
  Compute writes to the lowest ITCM words, ``0x0000_0000`` to ``0x0000_003C``: on ``cmp_d``
  byte, half-word, word and double-word stores and an AMO to each word, on ``cmp_if`` a write to
  each 64-bit word. Each must be answered with ``err`` and raise one ``ErrSrcFirewall`` event
  with its address and requester (the count is checked too); control-core reads then see the
  words unchanged and compute reads of them raise nothing. On a copy of the tree whose firewall
  let compute writes to ``0x00``-``0x1F`` through, the test failed in both configurations (the
  design's own firewall assertion ``fw_itcm_write_a`` stopped it first).

AXI4 subordinate (``dv/tb/axi_sub``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``idscp_axi_sub`` with ``idscp_tcm`` on its TCM port and ``tb_reg_responder`` (64 registers,
random ready, one to three cycles of latency, err outside them, and a check that at most one
request is outstanding) on its register port, driven by the requester agent. The
subordinate's lock input is a test-driven ``sub_lock`` ORed with ``SUB_LOCK.LOCK`` of a
system-control block that the tests reach through its own register port. The memory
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
``sub_firewall``
  Bursts into the ITCM, the private DTCM window and the public DTCM with every AxPROT
  privilege and security combination, unlocked and locked: refused bursts get SLVERR on every
  beat and one error event each, refused writes leave the words as they were (read back with
  a privileged secure read), allowed ones complete.
``sub_lock_reg``
  System control's ``SUB_LOCK``: reads 0 after reset; a write by the subordinate or the debug
  module answers err and does not lock; a compute hart gets err even for a read; the control
  core's write of 0 does nothing, its write of 1 locks and a later 0 does not unlock; with the
  lock from the register an ITCM write burst is refused while a privileged secure read passes;
  a reset clears the lock.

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
stores, atomics outside the DTCM and the memory window, register errors, AXI4 read errors and
8-byte accesses on the register bus. The model decodes the regions and the private window from
the architecture's memory map itself, not with the design's functions, and models 8-byte loads
and stores ("Requests of 8 bytes (Zilsd)": both words at once, ``rdata_hi`` checked); the
plusarg ``+zilsd`` adds them to the random streams. At the end every memory-window byte the
harts wrote must be in the memory agent's storage.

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
  Every hart loads consecutive 8-byte blocks (register-pair loads, the width of the top-level
  kernel that ``stream_bytes_per_cycle`` is measured with) of its own region, the regions 32
  KB apart, at 20-cycle AXI4 latency without back-pressure (server-main only); the refill
  bandwidth (R bytes on data-cache refill IDs per cycle, counted as the top-level benchmark
  counts it, between 10 % and 90 % of the loads done) is printed as ``BENCH
  lsu_stream_refill_bytes_per_cycle`` and the test fails below the specified 4 bytes per
  cycle. Word loads are not a fair stimulus for that target here: the unit takes one request
  per cycle, so a word stream consumes at most 4 bytes per cycle and any replay cycle keeps it
  below (word loads measured 3.964 with the regions 32 KB apart, ``.ci/run`` of 2026-12-19,
  and 3.924 on 2026-12-20 with the regions 4 KB apart beyond 64 KB, so the aliased sets were
  not the limit). Run on 2026-12-20 (``--tb lsu --test lsu_stream``):
  4.128 bytes per cycle (8,004 operations in 15,674 cycles, 3,088 replays); 4.128 also with
  the regions of the top-level plan (15,655 cycles).

Directed tests (server-main and bringup-min, one file each, ``test_lsu_<name>.sv``):

``lsu_unc_repeat``
  An uncached access is performed once per issue, its result held for the replay of the same
  operation, and a cancel drops the held result: hart 0 alone, then with the other harts'
  traffic, stores and loads to a register-bus register and a device-window word; then a
  replayed uncached load cancelled in flight or once held, another hart storing a new value,
  and the re-issued load performed again and returning the new value. Hart 0's accesses must
  appear on the buses exactly once each, in program order, with their own data and strobes.
``lsu_store_pressure``
  Hart 0 polls a memory-window word while hart 1 stores to that line every 6, 16 or 24 cycles
  (20-cycle latency, no back-pressure); each poll must complete within
  ``StoreBufEntries * (write_latency + 10) + 3 * 29`` cycles (327 here, derived from the miss
  handling and store buffer of :doc:`units/lsu`) and return a value the reference memory held
  between its queueing and its completion.
``lsu_store_order``
  With AWREADY held low for a while, hart 0 stores to blocks A, B, C and A again (variants with
  an AMO swap or an LR/SC pair in between and other harts storing): the AXI4 writes at hart 0's
  blocks, in AW order, must split its stores into runs of consecutive stores of one block, in
  program order, each with exactly the run's strobes and, per byte, the youngest store's data.
``lsu_cancel``
  Hart 0 cancelled while its device-window load is in flight (150-cycle latency) and the
  other harts run random traffic: hart 0 idle from the third cycle of its cancel, its
  requests answered replay without a wake; its next device load is not sent before the
  orphaned read's response returned (no second read of ID {``CmpUncached``, 0} outstanding) and
  returns memory data, not the late data; its LR reservation does not survive the cancel.
``lsu_inject``
  Injection (error management unit page, "Error injection") into the data-cache tag (one
  correctable ``ErrSrcDcacheTag`` event, refill again, memory data; a bit past the word changes
  nothing), the data code of a refill word or a store's word (one correctable
  ``ErrSrcDcacheData`` event and the right data; two bits in a clean line: invalidated,
  refetched, one correctable event) and the store buffer (the entry fails its parity check, is
  not written, one uncorrectable ``ErrSrcStoreBuf`` event with block address and hart). One done
  pulse per arm.
``lsu_burst``
  RUSER poison (AXI4 manager page) on a refill beat: the waiting load takes a precise access
  fault with poison, the line is not kept, one uncorrectable ``ErrSrcBusRead`` event from the
  manager with syndrome bit 2; the same on a device-window read. A refill burst ending on its
  second beat or running to a fifth: the load faults without poison, the line is not kept, one
  uncorrectable ``ErrSrcBusRead`` event from the load-store unit (syndrome bit 0 short, bit 1
  long); the next load refetches memory data.
``lsu_snoop``
  A DTCM write of the control core (through the TCM subsystem's port, whose write snoop feeds
  the load-store unit) breaks every hart's reservation of that word and no other: SCs on the
  word fail and leave it as the control core wrote it, the others succeed.
``lsu_mgr``
  The AXI4 manager's response side never waits for a client: client 0 holds ``r_ready`` low for
  600 cycles with two reads outstanding while the harts run through client 2, which must
  receive at least 16 R beats meanwhile, then client 0 gets both words; unmapped reads of
  client 0 answered by the manager's local DECERR within 16 cycles (one R, RLAST) and reported;
  a client-0 write with W 5 cycles after AW completes with OKAY and lands.
``lsu_mgr_wlate``
  The AXI4 manager's write buffers (AXI4 manager page): while every hart stores through client
  2, client 0 sends an AW and withholds its W for 400 cycles, three times; in each window at
  least 20 B responses must reach client 2, then client 0's write completes with OKAY and lands.
  Run on a copy of the tree with the manager of before the write buffers (one W order for all
  clients, W taken from the client), it failed: 5 B responses in server-main, 2 in bringup-min.
``lsu_mgr_wgrant``
  A client's AW and W ready do not depend combinationally on other clients: during 60 writes of
  client 0 (AW and W offered together) under random traffic of client 2, the testbench samples
  the AW and W ready of clients 0 and 2 after the falling edge, drives random AR, AW and W
  requests (mapped and unmapped) on clients 1 and 3, samples again, withdraws them before the
  rising edge and samples a third time; the three samples must be equal, and every write lands.
  On the manager of before the write buffers (AW ready = the arbiter's grant) it failed in both
  configurations: client 0's AW ready fell while client 1 requested.
``lsu_probe_merge``
  Stores of every size merging into store-buffer entries held by write-address back-pressure
  (unit page, "Store buffer"): AWREADY held low, hart 1 first fills the write path with six
  stores to other blocks, then hart 0 stores a byte, half, word (and 8 bytes with ``+zilsd``)
  at the start of either word of a fresh block followed by two smaller stores to other bytes of
  the same word, two blocks per round, 18 blocks; each block is read back by byte and word loads
  while AW is still held, and fewer AXI4 writes than stores must reach each block (the merge
  happened). Then a random phase: every hart stores all sizes at random offsets to three blocks
  of its own and loads them, AWREADY low for 40 to 150 cycles in turns; fewer writes than
  stores. Every load is checked against the model and every written byte against the memory.
``lsu_random_zilsd``, ``lsu_probe_merge_zilsd``
  ``lsu_random`` (both configurations) and ``lsu_probe_merge`` (server-main) with ``+zilsd``:
  8-byte loads and stores in the streams. They fail until the load-store unit implements
  8-byte requests (known-issues list).

``lsu_unc_handler``
  A device or register load interrupted before its replay, whose handler makes device and
  register loads and stores of other words: one bus read of the word, its value returned.
``lsu_ecc_stuck``
  A double-bit error written into word 0 by every refill of the line: one correctable and one
  uncorrectable ``ErrSrcDcacheData`` event, then an access fault with poison within 2,000
  cycles.
``lsu_sb_perr_window``
  A store to a cached word lost to a store-buffer parity error while another hart loads it in
  every cycle: no load answered from the ``ErrSrcStoreBuf`` event on returns the lost value.
``lsu_b2b_discard``
  A request presented in the cycle of its hart's replay, fault or FENCE.I completion is
  answered replay and has no side effect (AMOs performed once, no early device write).
``lsu_zilsd``
  8-byte loads and stores in the memory window (miss, hit, write pipeline, narrow stores into
  the block), the DTCM (each access one TCM request with all eight strobes at the block
  address, accepted once and answered without replay: 16 accesses, 16 requests), the device
  window (one 8-byte beat) and the register bus (fault).
``lsu_lru`` (server-main only)
  The way used last survives a third line of its set (load and store uses).
``lsu_ecc_stress``
  Random stores and loads of every hart under repeated single-bit injections, with prefetch
  and with lines of four tags in the same sets; every load checked.
``lsu_ecc_b2b``
  160 rounds, each on a fresh line: a single-bit error in the stored word, in the other word of
  its 8-byte block, in word 0 by the refill or in the tag; the line brought in by a demand load
  or by a prefetch (the store the first demand hit), a refill of another line of the set in
  flight (20-cycle reads), the store buffer full (AW held) or a second store to the block right
  behind (write-pipeline forwarding); a byte, half, word or 8-byte store, then loads of the
  word (word or 8 bytes), of the other word and of the block by the storing hart or another,
  the first one issued in the cycle after the store is answered or one idle cycle later.
  Every load checked; fails when fewer than one data event per four rounds, or no tag event,
  was seen.
``lsu_scrub``
  The data-cache scrubber ("Background scrubber" of :doc:`units/lsu`), six rounds at intervals
  16, 16, random, 0 (acts as 2) and random: two lines cached by hart 0 and not touched again;
  one bit of one line's tag entry (a tag bit, the valid bit or the parity bit) and one bit of
  one SECDED code of the other line inverted in the RAMs by hierarchical reference. Scrubber
  off for one sweep time: no event (the error scoreboard fails on any). Scrubber on: within
  ``4 Sets max(INTERVAL, 2)`` cycles plus a margin of eight reads, one ``ErrSrcDcacheTag``
  event (address from the stored tag with the inverted bit, syndrome the way mask) and one
  ``ErrSrcDcacheData`` event (the word's byte address, the syndrome of the inverted code from
  the independent SECDED model ``idscp_secded_model``), both correctable with requester
  ``{SrcScrub, 0}``; then each line is read from memory again on its next load (AXI4 reads of
  the line counted) with the model's value.
``lsu_scrub_traffic``
  ``lsu_random`` with the scrubber at interval 0: every load checked against the model, no
  unexplained event, and more than ``4 Sets`` scrubber reads taken during the traffic.
``lsu_scrub_busy``
  The scrubber's bounded wait ("Background scrubber" of :doc:`units/lsu`), three rounds at
  intervals 16, 0 and random: eight busy lines (sets 16 to 23) cached first, then two lines
  cached and upset as in ``lsu_scrub`` and not touched again. Every hart then loads words of
  the busy lines with a request in every cycle (loads only, so no scrubber read is dropped)
  and the scrubber is turned on. Within ``(4 Sets + 2) (max(INTERVAL, 2) +
  CacheScrubMaxWait)`` cycles the two events of ``lsu_scrub`` (error scoreboard deadline);
  no cycle of the window without a request; the displaced requests answered ``replay`` (the
  only replays of these all-hit loads), at least one and never two closer than
  ``max(INTERVAL, 2) + CacheScrubMaxWait`` cycles; every load checked against the model; then
  each upset line read from memory again on its next load. A copy of the design whose urgent
  flag never rises (its two wait assertions removed) fails it: no event within the bound.
``lsu_scrub_store``
  The sweep bound under stores ("Background scrubber" of :doc:`units/lsu`, ways written beside
  a read), two rounds at intervals 16 and 0: a line of set *S* (the last line of a page) with
  one inverted SECDED code bit in block 0; every hart then stores to set *S* whenever it can
  (server-main: every block of a second line of *S* in the other way; bringup-min: blocks 1 to
  3 of the upset line). The data event (requester ``{SrcScrub, 0}``, the independent code
  model's syndrome) within ``(4 Sets + 2) (max(INTERVAL, 2) + CacheScrubMaxWait)`` cycles;
  every load and the memory checked against the model.
``lsu_unc_abandon``
  One result per uncached access ("Uncached accesses" of :doc:`units/lsu`), four rounds of
  four cases on hart 0 with a counter register beside the AXI4 memory agent (each accepted AR
  of its word increments it; the testbench writes the count into the agent's memory and into
  ``lsu_model``): a counter load answered replay and then abandoned (dropped with its replay
  record), then a first issue of the same load: two bus reads, the new count; a device-word
  load abandoned, a store of ``cafe0000``-based data to the word and a load of it (the load
  returns the stored word); the same with a device store to another word and a memory-window
  store between; a counter load held while LR, SC, an AMO to the device window and an 8-byte
  register-bus load fault, then re-issued: its own read, one bus read. The testbench's issue
  sets ``reissue`` from a per-operation replay record.
``lsu_unc_halt``
  No uncached access for an instruction that does not retire ("Uncached accesses" of
  :doc:`units/lsu`), three rounds on hart 0: with ``hart_unc_hold_i`` raised before the first
  issue, a load of the counter register of ``lsu_unc_abandon``, a device store and a
  register-bus load, each issued three times: answered replay and woken every time, no bus
  access of the word, ``hart_unc_pend_o`` low; then abandoned (the debugger resumes
  elsewhere), the hold dropped, and a counter load performed once. With the hold raised after
  the first issue (a counter load, a device store, a register-bus load): ``hart_unc_pend_o``
  high from the replay until the re-issue, made with the hold still raised, takes the held
  result; one bus access each. Every response checked against ``lsu_model``. A copy of the
  design whose decision ignores the hold fails it (server-main): ``round A 0 load: 1 bus
  accesses while the hart halts, expected 0``.
``lsu_fault_replay``
  A pending refill fault survives a replay ("Miss handling" of :doc:`units/lsu`): six loads,
  each of the last line of a page whose refill carries RUSER poison on one beat (the R modifier,
  that burst only); at the burst's end the invalidation sweep starts, so the load's replay
  after its wake is answered replay for the sweep. Then the load takes the access fault with
  poison, with exactly one refill read of the line (AXI4 reads counted).
``lsu_tcm_b2b``
  Back-to-back DTCM loads of one hart ("Request after a replay or fault"): hart 0 alone, 64
  word loads and 32 8-byte loads issued in consecutive cycles: no replay, at most the count
  plus 4 cycles each (``BENCH lsu_dtcm_b2b_word_cycles``, ``_double_cycles``), values from the
  model.
``lsu_tcm_fair``
  Each hart's TCM wait is bounded ("TCM turn" of :doc:`units/lsu`): the control core's data
  port requests DTCM bank 0 in three of every four cycles, every hart runs 96 stores and loads
  of its own bank-0 words, issued in round-robin order so that the bank's free cycles recur
  with the period of the harts' accesses. Every hart must complete all its accesses within
  20,000 cycles, each within ``NumHarts`` ((*L* + 2) (``NumHarts`` + 3) + 4) + 8 cycles of
  its first issue (the page's bound ``NumHarts`` ((*L* + 2) *P* + *R*) with the testbench's
  re-issue period as *P* and *R* = 4 in a DTCM bank); values from the model; the longest wait
  per hart is printed.
``lsu_conflict_zilsd``, ``lsu_conflict_zilsd_s<N>``, ``lsu_random_zilsd_s<N>``
  ``lsu_conflict`` with 8-byte accesses (``+zilsd``) at the runner's seed and at seeds 7, 51,
  52 and 53, and ``lsu_random_zilsd`` at seeds 77, 7 and 51 (``+verilator+seed+N`` on the list
  line, after the runner's own), in both configurations: an 8-byte store of another hart must
  break a reservation on either word of its block (the model clears both).

What ran with these (2026-12-20): every line of ``dv/tb/lsu/tests.list`` except
``lsu_stream``, ``lsu_scrub_store`` and ``lsu_pf_error``, by hand with the runner's command
line, on builds with the reservation, refill-fault, uncached-result and TCM-load changes: 82
passed, ``lsu_ecc_b2b`` (server-main) failed its stimulus-strength check (known-issues list).
On the final build every line but ``lsu_stream``: server-main 43 passed, ``lsu_ecc_b2b``
failed as above; bringup-min 41 passed, none failed (``lsu_scrub_store`` and ``lsu_pf_error``
among them), each run by hand with the runner's command line. ``top_devcnt`` (server-main, by
hand): four harts, 160 counter reads each, each performed once on the bus, 16 software and 16
nested timer interrupts per hart, the retirement comparison on (74,294 records); bringup-min
not run. Compute-core testbench with the replay record and its reissue check (server-main, by
hand): the 17 lines of ``cmp_zilsd*``, ``cmp_zl_b2b*``, ``cmp_irq*``, ``cmp_dbg``, ``cmp_trig``,
``cmp_axi`` and ``cmp_firewall`` passed; the other lines were not run. Top level on the same
build (server-main, by hand with the runner's seeds): ``top_demo``, ``top_crc4``,
``top_one_irq``, ``top_irq``, ``top_err_poison`` and ``top_err_wrongpath`` passed (QEMU
comparisons not run); the other top-level lines were not run. The design before the changes fails ``lsu_conflict`` with ``+zilsd`` at
seed 7 (``cycle 1523 hart 0 LsuSc size 2 addr 8000205c: rdata 00000000, model 00000001``), and
with the new testbench fails ``lsu_unc_abandon``, ``lsu_fault_replay``, ``lsu_tcm_b2b`` (191
cycles and 63 replays for 64 word loads, against 65 and none), ``lsu_pf_error`` and
``lsu_conflict_zilsd_s7`` (server-main).

What ran with the scrubber (2026-12-19, ``IDSCP_NPROC=2 python3 dv/run_tests.py --tb lsu
--test scrub --jobs 2``): ``lsu_scrub`` (server-main) and ``lsu_scrub_traffic`` (both
configurations) passed; ``lsu_scrub`` in bringup-min failed on a fault of the test (the
prefetch of the second line evicted the first from the direct-mapped cache before the upset
was planted: "lines not cached"); the test now loads the prefetching line first. The builds
of that version ended just past the runner's build time-out (about 1,900 s, the machine at a
load average near 80), so every line of ``dv/tb/lsu/tests.list`` was then run by hand with the
runner's command line (its seed, plusargs and ``+test=``) on those builds: ``lsu_scrub`` and
``lsu_scrub_traffic`` passed in both configurations (6,936 and 7,334 scrubber reads under
traffic), and the 27 earlier server-main lines other than ``lsu_stream`` and the 24 earlier
bringup-min lines passed (``lsu_stream`` not run).

What ran with the bounded wait (2026-12-19): ``IDSCP_NPROC=2 python3 dv/run_tests.py --tb lsu
--jobs 2``: 59 passed (the earlier lines and ``lsu_scrub_busy`` in both configurations), 1
known failure (``lsu_stream``, 3.964 bytes per cycle as before; the scrubber is off in that
test). ``lsu_scrub_busy`` printed, per round, no cycle without a request and one displaced
request (replay) per read: 1,026 in server-main (82,098 cycles at interval 16, closest 80
apart; 67,734 at interval 0, 66 apart) and 130 in bringup-min. The copy of the design whose
urgent flag never rises failed it in both configurations (the data event not seen by its
deadline).

Deliberate test bug (mutant), applied to a copy of the tree and never to the product: a
store-buffer merge that rewrites all four bytes of every word its store touches, ignoring the
strobes (in ``idscp_lsu_stbuf``, the merge's byte mask widened to whole words; the parity
follows the same mask, so no parity error). It had passed every test of the testbench.
``lsu_probe_merge`` fails on it in both configurations by a checked value: the first byte load
from a held entry returned ``fa`` where the model expects ``7b`` (server-main), and the final
memory compare flags the same bytes. The product's merge is unchanged.

Context transfer queue (``dv/tb/ctq``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``idscp_ctq`` against ``ctq_model``, written from the context transfer queue page and the
register table "Context transfer queue (0x2000)". The model is stepped once per cycle with the
inputs of that cycle (register request, source-reader acceptance and response, the harts' debug
responses, hart resets, injection) and predicts every register response, each hart's hand-over
interrupt in every cycle, the register loaders' debug requests in every cycle, the source
reader's addresses and pushes, injection completion and voter events. Where the page leaves a
transition cycle open (``BUSY`` falling, ``HELD`` of a hart whose last request is completing
after an abort), those status bits are don't-care in that cycle only. Around the queue: the
register-bus agent, accessing as any requester kind (picked at random among the requesters
waiting, each answer checked one cycle after acceptance); a TCM responder for the source reader
(random ready, the answer one cycle after acceptance, err or poison on chosen or random
responses; it checks 32-bit reads by the control core's requester and no AMO); one debug-port
stand-in per compute hart (halts, acknowledges register writes and resumes after random delays,
records the registers written and the pc, does nothing in reset, and checks the channel rules:
halt and resume requests never together, register requests only while halted and stable until
acknowledged, step always 0); a hart-reset driver; the injection input driven as the error
management unit drives it (arm held until ``inj_done``); the error-event scoreboard. Both
configurations run every test.

``ctq_random``
  200 (150 in bringup-min) random hand-overs: destination mask, 1 to 32 words, broadcast or
  shared, software delivery or register loader, control-core pushes or source reader; random
  reader, hart and pop timing; aborts at random points; hart resets during broadcasts;
  background accesses by every requester kind. After each hand-over, the words each software
  hart received and the registers of each loaded hart are compared with the words sent.
``ctq_loader``
  A 32-word broadcast to every hart with the source reader and the register loader (TCM always
  ready, harts halting within 8 cycles, each write acknowledged one cycle after the request):
  the first source read and the halt requests in the cycle after the ``CONFIG`` write's
  acceptance, every hart holding x1-x31 and resuming at the 32nd word; the cycles to the last
  resume request and to the last hart leaving halt are printed (the unit's part of the
  200-cycle target). Then the same with random timing, and loader hand-overs of 1 to 31 words
  from control-core pushes.
``ctq_abort_loader``, ``ctq_abort_sw``
  The corner case "an abort mid-broadcast after one hart has consumed half the context".
  Loader: a 32-word broadcast aborted when hart 0 has 16 registers written; no hart may resume
  with a partly written context: every hart with a register written stays halted with
  ``STATUS.HELD`` set, a hart with nothing written runs on; hart 0 is recovered by a new
  hand-over to it alone (32 words, new pc, ``HELD`` clear), the others by a hart reset.
  Software: hart 0 pops 16 words of a 32-word broadcast, then ``ABORT`` and a new 8-word
  broadcast configured in the next cycle: hart 0's next pop answers err and its
  ``HART_AVAIL`` reads ABORTED with no word while the new words are pushed; every other hart's
  first interrupt fell at the abort; after ``HART_ACK`` each hart pops exactly the new words.
``ctq_hart_reset``
  A hart reset after the first registers of a loader broadcast (its requests dropped at once,
  the others complete), a reset of hart 0 after 5 pops of a software broadcast (its interrupt
  falls, the queue is not held by it), and a loader hand-over to a hart held in reset (the halt
  request is presented through the reset; the hart is loaded once released).
``ctq_forbidden``
  Every access the page forbids answers err without side effect (the model checks every later
  read): writes by the subordinate, the debug module and compute harts; reads of ``STATUS`` and
  ``CONFIG`` by a hart; pops and acknowledgements by the wrong requester; another hart's
  ``HART_AVAIL``; unmapped offsets; a push while idle, into a full queue, past ``COUNT`` and in
  source-reader mode; a pop by a non-destination, with no word and in loader mode. Refused
  ``CONFIG`` values (empty or absent mask, ``COUNT`` 0, 33, 63, LOAD without BCAST to two
  harts) are not stored; a ``CONFIG`` write while ``BUSY`` is ignored without err.
``ctq_inj``
  Queue-entry injection for pushes by the control core and by the source reader, single and
  double inversions and bit indices past 31: ``inj_done`` in the push cycle; a bit inside the
  word gives exactly one ``ErrSrcCtqVoter`` event (correctable, block base, entry index as
  syndrome) and ``STATUS.VOTE_ERR``; an index past 31 gives none; every word reaches the harts
  unchanged.
``ctq_force``
  One copy of a voted flop forced for one cycle: copy A, B or C of the data of entries 0 to 3
  holding words of a software hand-over, a copy of the pointer and count state, a copy of the
  register block's control state. Each upset must give exactly one ``ErrSrcCtqVoter`` event
  (syndrome the entry index, 0xFF for control state) and ``STATUS.VOTE_ERR``, and every word
  popped afterwards must be the one pushed.

Not covered: the 200-cycle broadcast target end to end (measured at the top level by
``ctq_broadcast_cycles``), and source-reader responses with both err and poison at once.

Error management unit (``dv/tb/emu``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``idscp_emu`` against ``emu_model``, written from the error management unit page and the
register table "Error management unit (0x4000)", with 30 event inputs in server-main and 22 in
bringup-min (the page's counts). The model follows the page's pipeline: an event of cycle *E* is
counted and held in its input's hold at the end of *E*; in *E* + 1 the ``IRQ_STATUS`` bit of its
severity is set and the allocation candidate chosen (highest severity, round-robin among equal
ones); in *E* + 2 the record is written (free bank, overwrite of a lower severity, or loss
counted in the overflow count of a record of the same source); in *E* + 3 it is readable and the
registered ``STATUS.UNCORR``/``FATAL`` and SoC outputs follow. It predicts every register read,
``ferr``, the SoC outputs and the injection outputs in every cycle. Around the unit: an event
driver (each input carries the sources and severities of the unit output it stands for, random
addresses, syndromes and requesters; random rates, bursts of every input, storms, directed
events), the register-bus agent (one request a cycle at most, each response checked one cycle
later) and one owner per injection register (performs the injection after a random delay, pulses
``inj_done`` and waits for arm to fall). Both configurations run every test.

``emu_random``
  Random events at changing rates with firmware-like traffic: record reads, ``REC_CLEAR``,
  ``IRQ_STATUS`` and ``STATUS.OVERFLOW`` clears, counter and threshold writes, ``IRQ_ENABLE``
  changes and injection arms from the control core, the debug module and the subordinate
  (reads); 80,000 cycles (50,000 in bringup-min).
``emu_all_at_once``
  Every input fires in one cycle, four times: correctable events counted at once, holds drained
  one record a cycle (fatal, uncorrectable, correctable), overwrites and losses with
  ``OVERFLOW``; the banks must hold the highest severities present and the counters each
  group's correctable events.
``emu_storm``
  A control-core voter disagreement in every cycle for thousands of cycles while the other
  inputs fire slowly: the voter group's counter counts every event and every other input that
  fired still gets records (round-robin: the storm cannot starve another correctable source).
``emu_bank_full``
  Banks full of correctable records: uncorrectable and fatal events overwrite the lowest-index
  record of lower severity (``OVERFLOW``, SoC output); with every bank uncorrectable or fatal,
  further events are lost and counted in ``REC_OVERFLOW`` of the lowest bank with their source.
``emu_rec_clear``
  ``REC_CLEAR`` of bank 0 accepted 0 to 4 cycles after an event (2 is the allocation cycle),
  with a free bank and with full banks (the clear wins over the overflow update and
  ``STATUS.OVERFLOW`` is set); an overwrite or an allocation meeting a clear of the same bank in
  the same cycle keeps the new record.
``emu_counter_race``
  ``CORR_COUNT`` writes in the cycle of counted events (the write wins) and around it; threshold
  crossings (``IRQ_STATUS.CORR_THR``, ``ferr`` when enabled; threshold 0 never fires; only a step
  from below counts); several events of a group in one cycle; saturation at 0xFFFF.
``emu_latency``
  The unit's part of the 6-cycle target: an uncorrectable DTCM event in cycle *E*: ``ferr`` low
  in *E* + 1 and high in *E* + 2; a ``STATUS`` read accepted in *E* + 2 shows no record and one in
  *E* + 3 shows it, with ``REC_SOURCE``; the same for a fatal event. One line is printed.
``emu_access``
  Access rights: a compute hart gets err on every register; the subordinate reads but every
  write is refused; the control core and the debug module read and write; unmapped offsets,
  writes to read-only record registers and ``REC_*`` offset 0x1C answer err; banks past
  ``ErrBanks`` read zero and ignore writes; absent register files' injection registers refuse
  writes (bringup-min); each refused write is read back unchanged.
``emu_inj``
  Every present ``INJ_CTRL`` armed with random fields by the control core or the debug module:
  the output carries the fields from the next cycle, ``ARM`` reads 0 after the owner's
  ``inj_done`` with the other fields kept, a write while armed replaces the fields, a write of
  ``ARM`` = 0 disarms without ``inj_done``.

Not covered here: the arrays' side of each injection (checked by the TCM, cache, load-store,
queue and core testbenches and at the top level by ``top_err_*``) and the 6-cycle target end
to end (``ue_to_irq_cycles``).

Watchdog (``dv/tb/wdt``)
~~~~~~~~~~~~~~~~~~~~~~~~

``idscp_wdt`` against ``wdt_model``, written from the watchdog page (Registers, Counters and
stages, Error events) and the register map, section "Watchdog (0x3000)". Two clocks:
``clk_core`` at 400 MHz with a random phase, and ``clk_aon`` at a nominal 100 MHz whose
half-period varies by up to 3 % on every edge, from the test's fixed seed (``wdt_aon_clock``).
The edges are computed ahead, so that the environment can name the aon edge that will perform an
access, and every rising aon edge is kept at least a guard time from every rising core edge (a
zero-delay simulation has no metastable window, so which edge comes first is never left to a
simulator race). The model's ``decide()`` is the core-domain access check at acceptance
(refusals and the two reads answered locally); ``step()`` is one aon edge: the crossing access
of that edge, then reload, expiry or count of every counter. The environment runs one engine per
clock: at every aon edge it steps the model, checks that the always-on side performed exactly
the model's access of that edge (the request handshake's acknowledge rises on the performing
edge) with the word that access makes (register, write flag, heartbeat index, byte enables,
data, from the access itself), and then checks ``sys_reset_req_o``; at every core
edge it checks the synchronized status against the model's status two to three core edges
earlier (the page's synchronizer latency), ``irq_o.ferr`` and the per-hart and stage events, and
runs the register-bus agent with the watchdog's crossing driver (``wdt_cross_driver``), which
checks each answer (one cycle for a local answer, 14 to 19 for a crossing one, err, the
access-event code, read data) and ``err_access_o``; it notes the access that a core edge accepts
100 ps before that edge, and a crossing access is performed on the third aon edge after its
hand-over edge (the core edge after acceptance); a core reset withdraws an access whose
hand-over edge comes after its assertion. Timing model of the reset-domain crossings, in every
test: an input of the register interface that comes from the crossings (the request
handshake's ready, the response handshake's valid, the always-on level) may change only on a
``clk_core`` edge; a change at any other time, as an asynchronous reset assertion makes, could
fall inside the setup window of the next edge, and fails the test. Both configurations run
every test.

``wdt_random``
  500 (400 in bringup-min) random accesses from every requester kind (control core, each
  compute hart index, subordinate, debug module, scrubber, cache engines): kicks with right
  and wrong keys and strobes, heartbeats to every slot, status clears, reads, configurations
  with short timeouts (both stages and hart timeouts expire), ``COUNT`` writes, unmapped
  offsets, the lock late in the run.
``wdt_alive``
  The reference scheme's supervision loop (beat every hart, read ``STATUS``, clear, kick) with a
  400-cycle timeout for 25 rounds: nothing expires, ``ferr`` never rises.
``wdt_hart_timeout``
  Each hart in turn stops beating: only it times out (``HART_TIMEOUT[h]``, ``hart_timeout_o[h]``,
  one ``err_o[h]`` event, ``ferr``); clearing the bit reloads a full period; a disabled hart's
  counter holds.
``wdt_stages``
  First-stage expiry (``STAGE1``, ``stage1_o``, ``err_stage1_o``, ``ferr``) starts the second stage;
  a ``CTRL`` write in it is refused (code 5); a kick returns to the first stage with ``STAGE1``
  kept until cleared; a clear alone does not leave it; the second-stage expiry with ``RST_EN``
  raises ``sys_reset_req_o``, which stays high after a later kick.
``wdt_window``
  With ``CTRL.WIN_EN`` a kick while ``COUNT`` is above ``WINDOW`` answers err (code 6) and changes
  nothing, a kick inside the window is taken, the window does not apply in the second stage,
  and without ``WIN_EN`` the early kick is taken.
``wdt_lock``
  ``EN``, ``RST_EN`` and ``LOCK`` are set-only; after ``LOCK``, ``CTRL``, ``TIMEOUT``,
  ``SECOND_STAGE`` and ``WINDOW`` writes are refused (code 4) and unchanged, while status
  clears, kicks and heartbeats still work.
``wdt_bad_access``
  Every requester kind reads and writes every offset and some unmapped ones; kicks with a wrong
  key and partial strobes; heartbeats with ``BEAT`` = 0 and without byte 0. The model gives each
  refusal and code; the test also checks the two refusals the requirements name: a heartbeat
  from the control core and a kick from a compute hart.
``wdt_kick_race``
  The corner case "a watchdog kick and a timeout crossing on the same always-on edge", forced
  both ways from the model's predicted expiry edge *X*: a kick performed on *X* wins (no
  ``STAGE1``, no event, no err); on *X* + 1 ``STAGE1`` is set and reported and the kick returns to
  the first stage; a kick on the second stage's expiry edge returns to the first stage without
  a reset request; a heartbeat on its hart's expiry edge keeps ``HART_TIMEOUT`` clear, on
  *X* + 1 it is set.
``wdt_core_reset``
  A core-domain reset under traffic: the aon state is untouched (counters keep counting, a set
  ``HART_TIMEOUT`` survives and raises its event once more after the release); an access
  handed over before the reset is still performed (read back) and its late answer dropped; a
  kick whose hand-over edge comes after the reset (reset in the cycle after acceptance) is
  never performed, one reset in the cycle after its hand-over edge is performed;
  ``req_ready`` stays low until the request handshake is idle; later accesses are answered
  normally.
``wdt_aon_reset``
  The random traffic of ``wdt_random`` (400 accesses, 300 in bringup-min) with always-on resets
  alone, the core domain running: pulses of one to three aon edges, asserted mostly 0 to 24
  core cycles into a crossing access, otherwise at random times (idle port, handshake return),
  the model's always-on state reset at the assertion. Every access is answered exactly once;
  a crossing access around a reset either with err and code 7 within the watchdog page's
  bound, or without err only if the model performed it, with the model's value (never a
  stale one); every other access as the model says; after the last reset a written
  ``TIMEOUT`` reads back. At least ten resets, one code-7 answer and crossing answers.

``wdt_aon_stop``
  The same traffic (400 accesses, 300 in bringup-min) with ``clk_aon`` stopped while low, both
  domains out of reset, for 70 to 300 core cycles (longer than the register interface's
  time-out), mostly 0 to 15 core cycles into a crossing access. Every access is answered once,
  within the bound: normally as the model performed it, or with err and code 7; an access so
  answered before its performing edge is performed on that edge once the clock runs (the
  model performs it late; its answer is dropped); after the last stop a written ``WINDOW``
  reads back. At least eight stops, one code-7 answer and one late performance.
``wdt_rst_window``
  Each reset alone, asserted between clock edges, under the same traffic (400 accesses, 300
  in bringup-min), one reset every 30 to 230 core cycles: an always-on reset as in
  ``wdt_aon_reset``, or a core reset of two to five cycles in the cycle of a crossing access's
  acceptance or of its hand-over edge, either at a random time 100 to 2,400 ps after the edge
  or, two times in three, inside the setup window of the accepting or the hand-over edge.
  Timing model of the latter: the reset asserts 1 ps after the edge (every flop took the value
  its inputs had before the reset), then each bit of the request handshake's source flops
  (request and held access, outside the core reset) that the edge loaded keeps its new value
  or goes back to its old one at random, as a flop whose input changed inside its setup window
  may take either. Checks: every access answered exactly once within its bound (with the
  model's value or, around an always-on reset, err and code 7); the always-on side performs
  only words of accesses that were made, each once, and never one withdrawn before its
  hand-over edge (at the hand-over edge the access may be performed or not, whole); the
  crossing timing model above; after the last reset a written ``TIMEOUT`` reads back. At least
  five always-on resets, five core resets in a setup window (two at the hand-over edge), one
  withdrawn access and one code-7 answer. Fails on the design without the isolation (the
  interface reset asserted asynchronously into the register interface's inputs, the request
  raised on the accepting edge).

Not covered: the system reset request's effect on the rest of the complex (``top_rst_*`` only
check that it never rises).

Interrupt controller (``dv/tb/intc``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``idscp_intc`` against ``intc_model``, written from the interrupt controller page (Registers,
Sources, Claim and complete, Timer and software interrupts, Pipeline timing) and the register
map, section "Interrupt controller (0x8000)". ``step()`` is one core edge: it takes the pins as
the synchronizer's first flop samples them, the access of the cycle and the hart resets, answers
the access from the registered state and computes the two synchronizer flops, the gateway
(pending, in service, deferred, claimer), the two selection stages, ``mtime``, ``mtip`` and
``MSIP``. The sources come from the interrupt agent (level and edge, pulses of 1 to 3 cycles,
random delays) ORed with sub-cycle pulses (``intc_glitch_driver``; kept away from the 100 ps
before each rising edge where the pins are sampled for the model). The register-bus agent
accesses as any requester kind and holds a request that is not taken; the environment checks
``req_ready`` against the model in every cycle and the agent each answer in the cycle the model
gives (one cycle after acceptance, three or five for a ``CLAIM`` read); one handler per context
claims while its ``meip`` is high (a ``CLAIM`` read by the context's own hart), acknowledges the
device and completes after a random service time. At each falling edge every context's ``meip``,
``mtip`` and ``msip`` is checked against the model (``ferr`` and ``handover`` must be 0). Both
configurations run every test.

``intc_random``
  40,000 (30,000 in bringup-min) cycles of random sources with a handler per context, devices
  withdrawing long-waiting level requests, random register traffic from every requester kind
  (priorities, thresholds, enables, trigger types, ``MSIP``, ``MTIMECMP``, reads, refused
  accesses), hart resets in the middle of a handler, and sub-cycle pulses.
``intc_prio``
  Level sources with priorities 3, 6, 6, 1, 0 raised together: claims return them highest
  first, the lowest index on a tie; a source at or below the threshold never raises ``meip``;
  priority 0 never interrupts while ``PENDING`` shows it; the pin-to-``meip`` latency is the
  page's (pin in cycle 0, ``meip`` high in cycle 5).
``intc_claim_empty``
  A claim with nothing pending, of a source pending but not enabled for the context, and a
  second claim after another context took the source return 0 without err.
``intc_complete_unclaimed``
  Completions of a source not in service, claimed by another context, with an ID past
  ``NumIrqSrc`` or without byte 0 are ignored without err; the right completion makes a still
  high level source pending again in the next cycle.
``intc_ro_write``
  Writes to ``PENDING``, ``CLAIM`` of contexts past ``NumCtx``, unmapped offsets and the scrubber
  and cache requester kinds answer err; every register kind is read and written by every
  requester kind against the page's rights table; groups past the configuration read zero and
  ignore writes.
``intc_timer``
  ``mtime`` counts core cycles; ``MTIME_LO`` and ``MTIME_HI`` writes, the carry between the halves;
  ``mtip`` follows ``mtime >= MTIMECMP`` one cycle later per context, also with one half written;
  ``MTIMECMP`` resets to all ones.
``intc_msip``
  ``MSIP`` of each context written by every requester kind that may, driving only that
  context's ``msip``; other bits read zero; a write without byte 0 changes nothing.
``intc_hart_reset``
  A compute hart reset completes every source its context claimed (a still high level source
  interrupts again); other contexts' sources stay in service; enables, threshold,
  ``MTIMECMP`` and ``MSIP`` are kept.
``intc_glitch``
  Sources faster than the synchronizer: an edge pulse between two edges is missed; a pulse
  shorter than a cycle spanning one edge is one interrupt; two pulses on alternate samples are
  two edges, and a third while in service merges into one deferred interrupt; a level pulse
  between edges never becomes pending.
``intc_claim_b2b``
  In every context, with level and then edge sources: five sources of priorities 7, 5, 5, 3,
  2 (and one at the threshold) pending; back-to-back claims, each accepted in the cycle its
  predecessor is answered, return them in the order of the priority rule, which the test
  computes from its own view of the pending sources, then 0; a completion followed in the next
  cycle by a claim returns the completed source again while its level is high (not after an
  edge source's completion), 0 when nothing is eligible, and a source that requested again
  while in service once it completes.

Not covered: interrupts taken by the cores from the controller's lines (no top-level test, see
`Interrupt and debug tests`_).

Hart run controller (``dv/tb/hrc``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``idscp_hrc`` against ``hrc_model``, written from the unit page (Registers, Access rules,
Restart sequence) with the register map's offsets, fields and reset values. ``step()`` takes the
inputs of one cycle (the request accepted, the hart status, the memory side's idle lines) and
advances by the clock edge; the environment compares every output (``hart_ctrl``,
``hart_cancel``, ``req_ready``) with the model at each falling edge, and the register-bus agent
checks each response, one cycle after acceptance, against the model's answer. ``hrc_hart_resp``
stands in for each compute hart and its memory side: it reports QUIESCED after a quiesce
request, reset or debug halt has lasted a set delay (or never), ends a debug halt at reset, and
keeps its memory side busy for a set time (or forever) unless ``hart_cancel`` has been high for
a set delay. Both configurations run every test.

``hrc_access``
  Reset values of every register, byte-enabled writes, ``RESTART`` reading zero,
  ``HART_STATUS`` read-only (a write answers err and changes nothing), offsets 0x044, 0x100,
  0xFFC and a misaligned offset answering err, a compute hart's access answering err, slots of
  absent harts reading zero and ignoring writes, ``RESTART_TIMEOUT`` keeping 16 bits.
``hrc_restart``
  The restart sequence on every hart in turn while the others run: a running hart (QUIESCE
  until quiesced and idle, RESET with ``boot_pc`` = ``HART_RESTART_PC``, release with ``RST`` and
  ``QUIESCE`` clear and ``FETCH_EN`` set); a hart in debug halt (quiesced at once, the reset ends
  the halt); a hart held in reset (no quiesce phase); ``RESTART_HOLD`` (held until cleared, a
  ``RESTART`` while ``HELD`` runs the reset phase again); two ``RESTART`` writes back to back (the
  second ignored) and one right after a release (a new sequence); a memory side busy until
  cancel has been high for 4 cycles. Each sequence must end (``STATE`` back to IDLE within a
  bound) with the expected release count.
``hrc_timeout``
  ``RESTART_TIMEOUT`` = 20: a hart that never quiesces is forced to cancellation after 21
  cycles with ``QUIESCE_TIMEOUT``; a memory side never idle ends the reset phase after 21 cycles
  with ``CANCEL_TIMEOUT``; a time-out of 0 forces cancellation in the second cycle; a new
  restart clears both flags; no sequence hangs.
``hrc_random``
  3,000 random accesses from allowed and refused requesters at random offsets and strobes,
  including ``RESTART``, ``RESTART_HOLD``, ``RST``, ``QUIESCE`` and small time-outs, while the
  stand-ins change their behaviour at random; at the end every sequence must reach IDLE.

Not covered here: the real harts' and memory side's quiesce and cancel (``cmp_restart``,
``icache_cancel``, ``lsu_cancel`` and ``top_rst_*``).

Not covered yet
~~~~~~~~~~~~~~~

* Reset under traffic in the load-store unit testbench.
* The debug module has no testbench of its own and no test drives its APB port beyond the
  HALT write of ``top_rst_bad``: halt, resume, step, abstract access, system bus access and
  the trigger registers through the debug module are not covered (the cores' debug ports and
  trigger inputs are covered by the core testbenches).

Fault injection
~~~~~~~~~~~~~~~

The fault injections in the repository: one copy of a triplicated register forced for one
cycle (``tmr_reg``, ``ctq_force``; ``ctrl_tmr_inject`` upsets every voted register of the
control core at random bits), held TCM state (``tcm_upset``), stored code words and cache words
flipped (``tcm_*``, ``icache_errors``, ``cmp_rf_parity``), and the error management unit's
injection registers driven as firmware drives them (``tcm_inject``, ``icache_inject``,
``lsu_inject``, ``ctq_inj``, ``cmp_rf_inject``, ``ctrl_tmr_cnt``, ``top_err_*``). The time-frame
upset campaign on a CRC32 run, with P_FAIL per core before and after watchdog recovery, is
``make seu``, and its sample in ``make test`` is ``dv/tb/seu/tests.list`` (see `SEU campaign`_).

Corner cases of the requirements
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Poison arriving for a load that a mispredict is flushing
  ``top_err_wrongpath`` (the load never issues on the mispredicted path; the armed poison is
  then taken on the correct path).
A hart restart while its refill is filling a way another hart is hitting
  ``icache_cancel`` (hart 0 cancelled during a refill into a set whose other lines hart 1 keeps
  hitting). At the top level in both caches: ``top_rst_refill`` (below).
A watchdog kick and a timeout crossing on the same always-on edge
  ``wdt_kick_race``; at the top level ``top_wdt_race`` (below).
An abort mid-broadcast after one hart has consumed half the context
  ``ctq_abort_loader``, ``ctq_abort_sw``, ``top_rst_held``, ``top_rst_sw`` (step 3).
A scrubber write-back colliding with a control-core store to the same word
  ``tcm_scrub_collide``.

``top_wdt_race`` (``tests_corner.list``, both configurations; written 2026-12-20, elaborated by
Verilator for bringup-min, not yet compiled or run)
  The corner case at the top level (watchdog page, "System stages"). The control core runs
  the first stage with ``TIMEOUT`` = 24 and, in 64 trials, kicks, clears ``STAGE1``, then kicks
  twice with 64 + *t* NOPs between the two stores (a jump into a sled of compressed NOPs) and
  reads ``STATUS``; the kicks cross into the always-on domain through the crossbar and the
  watchdog's handshake, so the second kick lands on edges before, on and after the expiry edge.
  The testbench (``tb_top_wdt_race.svh``) models the first stage from the edges at which the
  watchdog performs the kicks (a kick reloads ``TIMEOUT``; otherwise the count falls by one, and
  the edge at which it is 1 expires the stage unless a kick comes on it) and requires every
  trial's ``STATUS.STAGE1`` to read as the model predicts, a kick on the expiry edge and a kick
  one edge after it to have occurred at least once each; the program requires ``STAGE1`` clear
  in some trials and set in others.

``top_rst_refill`` (``tests_corner.list``, both configurations; ``top_rst_refill_ctrl.c``)
  The corner case "a hart restart while its refill is filling a way another hart is hitting"
  in both caches, aimed at a refill in flight, at a 30-cycle AXI4 latency. Every hart runs
  four CRC32 passes with heartbeats (``top_rst_cmp.c``). Trials: the instruction cache for
  every hart, then, once hart 0's heartbeats show its passes under way, the data cache for
  every hart but hart 0 (whose first data load comes after its start count). A trial
  invalidates the cache (``ICACHE_CTRL`` or ``DCACHE_CTRL``), lets the harts run on, arms the
  testbench device ``RR_ARM`` (``0x4000_0090``, ``tb_top_refill_rst.svh``) and restarts the
  hart; its first refill in that cache (its entry line, or its first load, of ``__bss_done``,
  which no hart has read since the invalidation) is held by the memory agent after its first
  beat while the other bursts go on, and the testbench raises interrupt source 5. The program
  sees the source in ``PENDING_LO``, waits 60 loop iterations, holds the hart in reset
  (``HART_CTRL.RST``: the cancel rises at once, no quiesce phase) while its refill is filling
  the victim way, and restarts it from reset (``RESTART``); the testbench ends the hold 8
  cycles after the cancel. Expected values: the hart run controller page (no time-out flag:
  an orphaned refill counts as idle, the instruction-cache and load-store unit pages, "Hart
  cancel"), one start per trial, every hart's CRC32 against the zlib value, every record
  against the reference model. The testbench requires every arming to be held and ended by
  the hart's cancel within 4,000 cycles, and in each cache at least one refill cancelled
  while busy (the engine's hart, or a hart waiting on the MSHR) during which another hart hit
  the way being filled (hits in the same set, the other way, are counted and printed).
  Run on 2026-12-20 (``--tb top --test top_rst_refill``): both configurations pass;
  server-main 4 instruction-cache and 3 data-cache trials, each cancelled with another hart
  hitting the way (306,329 cycles, 377,059 records compared); bringup-min 2 and 1 (217,893
  cycles); the same at seeds 7, 999 and 4242 in both configurations. No trial reached a hit
  of another hart in the same set (the other way of the set being filled; with one way in
  bringup-min a hit in the way being filled cannot happen, its tag is invalid); the unit test
  ``icache_cancel`` covers that case in the instruction cache. No design fault was found.

Instruction fetch
-----------------

Three testbenches check the fetch path at the unit boundaries, written from the architecture
specification ("Instruction cache port", "Fetch buffer heads", "Redirects"), the instruction
cache and front end pages and the RISC-V C extension; every expected value comes from a model
of the testbench. All run from random initial state with assertions on, in both
configurations, on fixed seeds (the runner's).

Instruction cache at its ports (``dv/tb/icache``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``idscp_icache`` alone: the AXI4 memory agent on its AXI4 port (memory preloaded with random words,
random latency 1-30 cycles and back-pressure changed every 500 cycles, reordering across IDs,
SLVERR/DECERR lines; an R-channel modifier between them can end a chosen burst early, extend it past
four beats or set the RUSER poison bit on one beat), a TCM responder on its TCM port (random grant,
or one grant cycle in a fixed period; random ``err`` and ``poison``) with a model of the ITCM
bypass (:doc:`units/icache`, "ITCM bypass": the per-hart entries and their round-robin head), and
a front-end driver that keeps the port contract: at most one
request per cycle, the response checked exactly one cycle after acceptance, after ``hit = 0`` the
hart requests again only after its ``ic_wake`` pulse (and, as the front end may, once in the
response cycle itself). ``tb_icache_ref`` holds the memory map and contents.

==================================  ==========================================================
cover point                         check
==================================  ==========================================================
memory-window hit                   ``rdata`` equals the reference word of the address
other regions (DTCM, peripherals,   ``hit = 1, err = 1``; no TCM request, no AR
device window, unmapped, ITCM past
its size)
ITCM granted / refused              the TCM request of every cycle is the model's: the head
                                    entry's read while an entry waits, else exactly the accepted
                                    ITCM fetch of a hart whose entry is idle; fields (``we = 0``,
                                    ``be = FF``, src hart, address); served (granted, or from the
                                    hart's entry): the ITCM word, ``err = err | poison``; not
                                    served: ``hit = 0`` and the wake in the cycle the model
                                    gives (the first in which the hart's entry does not wait)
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
                                    before misses afterwards, except a line that missed in a
                                    fetch accepted after *i* + Sets and whose refill AR followed
                                    (may be cached; at most half of the checked lines); no fetch
                                    accepted after the walk hits a line without such a refill; a
                                    refill in flight during the walk is not validated (the retry
                                    misses, two refills)
parity upsets                       one bit of a tag or data word flipped by hierarchical
                                    reference into the arrays of the unit page's layout
                                    (``gen_way[w].u_way.u_meta_ram/u_data_ram.u_ram.mem_q``; a data
                                    word's parity bits are in the metadata word):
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
lines), ``icache_inv`` and ``icache_hum`` (measured counts printed), and:

``icache_cancel``
  Hart cancel (unit page, "Hart cancel"). Directed: hart 0's refill in flight (long latency)
  into a set whose other lines hart 1 keeps fetching; hart 0 is cancelled, released and misses
  a new line before the late beats return. Expected: hart 1's hits carry memory data; hart 0's
  new line is not requested before the cancelled burst has ended (the AR checker flags a second
  refill of one ID); the cancelled line is not validated (its next fetch refills); hart 0's new
  line arrives with memory data. Random: traffic of every hart with random cancel windows;
  cancelled fetches are answered ``hit = 0`` without a wake and the hart is idle from the
  second cycle of its cancel.
``icache_inject``
  Error injection: an armed injection inverts ``bit_a`` (and ``bit_b``) of the next tag word of a
  line fill or data word of a refill beat; ``inj_done`` pulses once and the testbench clears
  arm. A tag bit gives one correctable tag event and a refetch, a data bit one data event with
  the failing half (both halves for two bits in different halves) and a refetch, a bit past
  the word nothing; a tag and a data upset in one lookup give both events.
``icache_burst``
  A refill burst ending before its fourth beat or running past it, or a beat with RUSER
  poison, fails the refill: the retry is answered ``hit = 1, err = 1``, the line is not kept and
  the next fetch refills it with memory data. A length violation raises one uncorrectable
  ``ErrSrcBusRead`` event (syndrome bit 0 short, bit 1 long) with line and hart; poison raises
  none here (the AXI4 manager reports it). Then random traffic with such bursts.
``icache_lru``
  Replacement (unit page, "Refill"), both configurations: in 32 fresh sets, lines A and B, A
  again, then C of the same set. Two ways: A (used last) still hits and B misses; direct-mapped:
  C replaces A. Fails with a pseudo-random victim.
``icache_same_set``
  With a 60-cycle latency, hart 0 misses line X of a set and, while that refill is open, hart 1
  misses line Y of the same set: with two ways Y's AR is sent while X's refill is open, and a
  third hart missing line Z while both are open waits (no AR for Z until one ends);
  direct-mapped, Y waits for X. Six sets; every fetch ends with memory data.
``icache_tag_port``
  Per-way metadata write ports (server-main). The testbench holds hart 0's last R beat and
  releases it in the lookup cycle of a chosen fetch of hart 1, so that hart 0's validation of way
  0 falls in the cycle of that fetch's write: references first (a hit as the trigger: cycles
  from the last beat to hart 0's wake; no held refill: cycles from hart 1's lookup to its AR),
  then hart 1's invalidation of way 1 and a parity invalidation of way 1 (tag word upset, event
  expected) in the cycle of the validation: both delays must equal their references. Fails when
  one write port serves both ways (the AR one cycle later, the wake one cycle later).
``icache_perr_both``
  A tag parity error and a data parity error found by one lookup (server-main: a tag error
  makes its own way invalid, so the data error is in the other way): in 8 sets, P and Q in the
  two ways, one bit of P's data word (data or one of its two parity bits) and one bit of Q's tag
  word inverted; the fetch of P gives one data and one tag event in the same cycle, ``hit = 0``,
  then memory data. This held before it was written as a test.
``icache_scrub``
  The instruction-cache scrubber ("Background scrubber" of :doc:`units/icache`), six rounds at
  intervals 16, 16, random, 0 (acts as 2) and random: two lines cached and not fetched again;
  one bit of one line's tag word (a tag bit, the valid bit or the parity bit) and one bit of a
  data word of the other (a data bit or one of its two parity bits) inverted. Scrubber off for
  one sweep time: no event. Scrubber on: within ``4 Sets max(INTERVAL, 2)`` cycles plus eight
  reads, exactly one tag event (address ``{1, stored tag, set, 0}`` with the inverted tag bit,
  syndrome the way mask) and one data event (the 8-byte word's address, the failing half and
  the way), correctable, requester ``{SrcScrub, 0}``; each line then misses once and hits with
  the memory's data.
``icache_scrub_traffic``
  ``icache_random`` (resets, invalidations, ITCM errors) with the scrubber at interval 0:
  every answer checked, no unexplained event, more than ``4 Sets`` scrubber reads taken during
  the traffic.
``icache_scrub_busy``
  The scrubber's bounded wait ("Background scrubber" and "Front-end port timing" of
  :doc:`units/icache`), three rounds at intervals 16, 0 and random: two lines cached and upset
  as in ``icache_scrub`` and not fetched again, eight busy lines in other sets cached, then
  every hart fetches the busy lines with a request in every cycle and the scrubber is turned
  on. Within ``(4 Sets + 2) (max(INTERVAL, 2) + CacheScrubMaxWait)`` cycles exactly the two
  events of ``icache_scrub``; no cycle of the window without a request; ``ic_req_ready_o`` low
  for single cycles only, at least once and never twice within ``max(INTERVAL, 2) +
  CacheScrubMaxWait`` cycles; every answer checked against the reference model; then each
  upset line misses once and hits with the memory's data. A copy of the design whose urgent
  flag never rises (its two wait assertions removed) fails it: no event within the bound.

``icache_itcm_wait``
  The bounded wait of ITCM fetches (:doc:`units/icache`, "ITCM bypass"): every hart fetches
  random ITCM words only, with a request in every cycle, each word again after the wake of its
  ``hit = 0``; the TCM responder grants in one cycle of every four only, so that the grant
  cycles keep one phase against the harts' turns. Besides the model's checks of every cycle:
  each ``hit = 0`` woken within 1 + ``NumHarts`` x 4 cycles (the page's bound, *W* = 4), the
  hart's next fetch of the word after that wake served, and every hart at least 50 words
  served in 6,000 answers.

What ran with the scrubber (2026-12-19): ``IDSCP_NPROC=2 python3 dv/run_tests.py --tb icache
--jobs 2``: the 20 earlier lines passed with the scrubber built in (off in those tests), and
``--test scrub``: ``icache_scrub`` and ``icache_scrub_traffic`` passed in both configurations
(4 passed).

What ran with the bounded wait (2026-12-19): ``IDSCP_NPROC=2 python3 dv/run_tests.py --tb
icache --jobs 2``: 26 passed (the 24 earlier lines and ``icache_scrub_busy`` in both
configurations). ``icache_scrub_busy`` printed, per round, no cycle without a request and
one not-ready cycle per read: 1,026 in server-main (82,093 cycles at interval 16, closest 80
apart; 67,729 at interval 0, 66 apart) and 130 in bringup-min, with the events found 2,275 to
28,840 cycles after the scrubber was turned on. The copy of the design whose urgent flag
never rises failed it in both configurations (no not-ready cycle, neither event seen).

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
hart control                        no request of a hart with fetch enable low, sleeping or in
                                    reset in the previous cycle; no valid head in reset; after
                                    reset the first instruction is the boot pc
one-cycle wake                      with every other hart disabled, the first request of a hart
                                    whose ``hart_fetch_en_i`` rose in cycle *t* is in *t* + 1
progress                            a hart that may run pops within 3,000 cycles
predictor accuracy                  printed for hart 0 alone on a loop-heavy program (random
                                    loops, calls deeper than the return stack: no bound is
                                    derived for it; the bounds are in ``fe_accuracy``)
fetch rate, one hart                ``fe_rate``: see the bounds below
fetch rate, every hart              ``fe_rate``: see the bounds below
redirect latency                    ``fe_rate``, ``fe_accuracy``: see the bounds below
prediction accuracy                 ``fe_accuracy``: see the bounds below
==================================  ==========================================================

Tests: ``fe_random`` (per-hart programs, toggles, traps, then the accuracy measurement),
``fe_redirect`` (traps in 6 % of the cycles, longer execute delay, more misses and stale
wakes), ``fe_harts`` (one shared program, frequent hart resets and fetch-enable/sleep changes,
then the one-cycle wake), ``fe_rate`` and ``fe_accuracy`` (the bounds below). ``fe_random``
and ``fe_harts`` also pulse ``hart_fencei_i`` at random (without a redirect: it only costs
predictions, and every popped instruction stays checked). ``fe_straddle`` runs hart 0 alone on
the straight-line kernel with cache misses, ready and pipeline stalls and fetch-error words
behind two straddling instructions: every popped instruction is checked, and the counts of
straddling instructions completed from the word behind and through the leftover register
(read from the design, for coverage only) and of fetch errors must each be non-zero.

``fe_parity`` (both configurations) checks the predictor parity of the front end page ("Error
events") with the fixed set-up of ``fe_accuracy`` (hart 0 alone on the trained loop kernel).
A model in the testbench (``tb_fe_parity_mon.sv``), written from that page, runs in every
front-end test: every cache answer is a lookup of the BTB entry at the word's index, a lookup
of a bad entry expects exactly one ``err_o[0]`` event in the next cycle (``ErrSrcBtb``,
correctable, the entry index, syndrome 0x01, the hart) and makes the entry good, a BTB write
(a taken branch or jump other than a return, one cycle after ``bp_update_i``) makes it good or,
taking an armed injection, bad; every ``err_o[1]`` event must name a bad pattern-table row;
every ``err_o[2]`` (return-stack) event must carry the page's fields and come while a test
expects one; and ``inj_done_o`` must pulse exactly in the cycle after the write that took the
injection (for a return-stack injection, whose push the ports do not show, in any cycle after
one in which it was armed and not yet taken). With nothing planted (every other test) no event
and no completion may appear. The test plants,
with hart 0 asleep and idle: the parity bit of the call's BTB entry (only the check can tell
it is bad): one event and the call mispredicted; the parity bit of the row read for a
loop-closing branch predicted taken with history *g*: one event for that row and the next
instance of the branch with history *g* predicted not taken. Then through ``inj_i``: a random
bit of the next BTB word written (one event for that entry), a random bit 64-72 (one event for
the written row) and bit 90 (past the row, inside its range: completes, no event). Every popped
instruction is checked as in every test. An earlier version of the test, which inverted a random
bit of the call's entry, passed on a copy of the design with the BTB check removed from the hit
(most bits of an entry already spoil the prediction without the check); the parity-bit plants
above were written for that, and have not yet been run against such copies.

``fe_ras_parity`` (both configurations) checks the return-stack parity of the same page ("Error
events", "Return-address stacks") on hart 0 alone running a kernel of nested calls with no
conditional branch (``tb_fe_prog`` ``gen_nested``: a call to f1, which calls the leaf f2, so the
stack is two entries deep in f2), so that a trained pass has no mispredict and every mispredict
of a window is one the upset causes. The pipeline model keeps a model of the resolved and
committed stacks' pointers and counts on the true path (the page's push, pop and restore rules)
and logs, for every resolved return, the entry it pops and whether it was mispredicted. Parts:
an injection through ``inj_i`` (bit 96 + *b*, *b* random 0-31) into the next speculative push:
it completes once, one event (hart 0, syndrome 0x03, the entry the model gives the one
mispredicted return), and every other return of the window is predicted; with hart 0 held in
f2 (the pipeline model stops popping and resolving it), bit *b* of the older resolved-stack
entry inverted by hierarchy and an execute redirect to f2: one event (0x04, that entry), f2's
return still predicted and f1's the one mispredict (the cut keeps the entry above the bad one),
and a second execute redirect reports nothing (the resolved stack was cut); the same with the
top entry of the committed stack and writeback redirects: one event (0x05), both returns
mispredicted (the cut empties the stack), and nothing on the second redirect. Every popped
instruction is checked as in every test, so each return continues at its true address.

Compute front end bounds
^^^^^^^^^^^^^^^^^^^^^^^^

``fe_rate`` and ``fe_accuracy`` (one file each, ``dv/tb/frontend/test_fe_*.sv``) run directed
kernels (``tb_fe_prog`` ``gen_straight`` and
``gen_loop``) with a cache that always hits and is always ready, a pipeline model that pops a
valid head in every cycle and resolves each instruction in the next cycle, and no trap, so
each figure is deterministic. Each bound is derived from the compute front end page, never
from a measurement; a *bubble* is a cycle in which a hart could have been popped but its head
was not valid.

==============================  ======================  ===========================================
bound                           test                    derivation
==============================  ======================  ===========================================
hart 0 alone, straight-line     ``fe_rate`` part 1      the aligner delivers one instruction per
kernel of 60 instructions                               cycle; a hart alone keeps three words
(13 of them 32-bit in parcel                            queued or in flight, so the word behind
3) closed by a JAL: at most 2                           the head is queued when a 32-bit
bubbles per pass, so one                                instruction in parcel 3 needs it (no cycle
buffer entry per cycle                                  lost); a taken JAL costs at most two slots
otherwise                                               (predicted in IF2; none in IF1)
every hart on its own           ``fe_rate`` part 2      each hart needs one instruction per
straight-line kernel: no cycle                          *NumHarts* cycles, and its two buffer
without a valid head, one                               entries and two queued words cover its taken
instruction per cycle                                   JAL and straddles
redirect to a target in one     ``fe_rate``,            request *t* + 1, response *t* + 2, aligned
fetch word: first instruction   ``fe_accuracy``         *t* + 3 ("Latencies")
at the head at most 4 cycles
after the redirect
loop of *trip* iterations       ``fe_accuracy``         the loop-closing branch is the only
(5, and 12 in server-main)      (``fe_accuracy_long``)  conditional branch; its only not-taken
closed by a conditional                                 outcome per pass is the exit, so with the
branch, with a call and a                               counters read through the same histories in
return, after 30 passes: at                             every pass (fixed timing) every 2-bit
most one mispredict per pass,                           counter it reads sees at most one not-taken
none of them on the JAL, the                            outcome per pass and mispredicts at most
call or the return                                      once per pass; the JAL and the call hit the
                                                        BTB and the return is predicted from the
                                                        return-address stack (depth 1)
after a hart reset, and after   ``fe_accuracy``         every BTB entry of the hart is invalidated
a FENCE.I with its writeback                            in reset and in the cycle after the FENCE.I
redirect, the first call of                             ("BTB")
the trained kernel is
mispredicted
==============================  ======================  ===========================================

The measured figures are printed by the tests (``fe_rate``, ``fe_accuracy`` lines of the logs)
and are not copied here.

Compressed expander (``dv/tb/rvc``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``rvc_exhaustive``: all 49,152 parcels with bits 1:0 not 11 are applied to
``idscp_cmp_fe_rvc_expand`` and compared with ``tb_rvc_ref_pkg::rvc_expand``, written from the
RISC-V C extension listings for RV32C without F/D: ``insn_o`` equal, ``illegal_o`` exactly
for the all-zero (reserved or illegal) result; HINTs expand to their base instruction. Four
32-bit parcels must give zero and not illegal.

Sign-off targets
----------------

``make formal``, ``make mutants`` and ``make coverage`` are the three sign-off checks that the
requirements add to lint, test and elab once every unit runs at the top level. What ran for
this page is stated with each.

Formal proofs (``make formal``, ``dv/formal``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``dv/formal/run_formal.py`` runs every ``dv/formal/<block>/<block>.sby`` (SymbiYosys, prove
mode: ``abc pdr``, or ``smtbmc yices`` k-induction of depth 8 for the error management unit)
and fails on any task that does not end in PASS: a failed or undecided proof, a crash, a
missing tool, or a model without assertions. Each block has a checker module
(``idscp_<block>_chk``) that states its properties with ``IDSCP_ASSERT_EXPR`` over registered
history signals: immediate assertions in the formal harness (``fv_<block>``, which also holds
the environment's assumptions) and concurrent assertions in Verilator, where the same checker
is bound by module type (``idscp_<block>_bind.sv``) or instantiated in a unit testbench.

=================  ===========================================  ================================
block              properties (from the unit pages)             in Verilator
=================  ===========================================  ================================
round-robin        grant one-hot, only to a requester, present  bound in ``cells``, ``emu``
arbiter, N = 4     with a request, index matches; a held
                   request is passed over by at most N - 1
                   advanced grants
fixed-priority     grant = lowest requesting index, index       instantiated in ``cells``
arbiter, N = 5     matches (combinational: sampled on the
                   harness clock)
synchronous FIFO,  against a reference queue: count, ready,     bound in ``cells``
depth 3 and 4,     valid and head data in every cycle, with
with and without   flush and fall-through
fall-through
AXI4 manager       count = takes - releases, never past         bound in ``lsu``
credit counter,    MaxOut; both channels eligible only with
MaxOut 8, 5, 1     two credits free; some channel eligible
                   with one free; with one free they alternate
CDC handshake,     two free clocks: while the destination is    bound in ``cells``
multiclock, the    valid exactly one accepted value is
request raised on  undelivered and it is the one presented;
the accepting      ready only when every value is delivered
edge or the next
CDC handshake,     the source user's reset asserting at any     bound to the watchdog's
source user        time, and inside the setup window of a       request handshake in ``wdt``
reset (watchdog's  source edge (the captured valid and data
request)           then anything): the destination presents
                   only the last accepted value, and only if
                   that acceptance was not torn
triplicated        an upset (any pattern into copy A through    ``secded/tmr_inj``
register           inj_i, or a one-cycle reset pulse of any
                   one copy), one at a time with a fault-free
                   cycle between: q_o always equals the
                   fault-free register, the copies agree again
                   one cycle after the upset
error management   grant one-hot, only held, highest held       bound in ``emu``
unit allocation,   severity; next-cycle banks, records,
3 inputs, 2 and 3  counts, lost and the SoC outputs against a
banks              reference allocation (lowest free, else
                   lowest lower severity, else lost and
                   counted by the lowest same-source bank)
TCM bank arbiter:  the arbiter's own assertions; against a      bound in ``tcm``
the ITCM's (3      model of the TCM page's rules with its two
fixed, 2           turns: each starvation count and the
compute), one      holder's time-out count; the reservation
DTCM bank's (2,    kept until the holder's grant, time-out or
1), both DTCM      the scrubber's withdrawal (a grant in a
banks' with block  compute holder's place keeps it);
accesses; *L* 0    ``cmp_rsv_o`` the compute holding; only the
to 3, free; the    holder or a grant in its place beating a
ITCM's             fixed request, the holder turn binding
``ext_hold_i``     both, the place turn (owed by any compute
free for           grant over a fixed request that is not the
``cmp_if``         holder's) only the latter; a requester in a
                   compute holder's place (the ITCM's other
                   compute requester holds, or, for
                   ``cmp_if``, ``cmp_d`` held a DTCM bank in
                   the cycle before; never while the scrubber
                   holds) granted before the fixed and compute
                   groups while the ITCM's compute holder does
                   not request, unless a turn and a fixed
                   request stand against it, denied in at most
                   one non-busy cycle in a row, and a
                   ``cmp_if`` fetch while ``cmp_d`` holds the
                   ITCM or a DTCM bank waiting at most 2 + *B*
                   cycles (3 + *B* the first of the holding,
                   *B* every busy cycle); a holder granted at
                   its first presentation after its first two
                   cycles that is not busy and does not meet
                   the holder turn, and denied for that turn
                   at most once; a candidate reserved after at
                   most ``NumCmp`` holdings of others;
                   ``ctrl_d`` losing at most one non-busy
                   cycle in a row in a DTCM bank (three with
                   block accesses) and two in the ITCM; the
                   fixed group, while no holder requests, at
                   most one contested cycle in a row
=================  ===========================================  ================================

The AXI4 manager's credit counter is its own module (``idscp_axi_mgr_credit``) so that it can
be proved alone. Copy-check, 2026-12-20: on copies of the design each proof failed on one
planted bug (``mask_d[i] = idx >= i`` in the round-robin arbiter; index 0 never granted by the
fixed arbiter; a write pointer that does not wrap at depth 3; AW eligible with one credit
free whatever the turn; ``dst_valid_o`` without the acknowledge; copy C not scrubbed; banks of
equal severity overwritten; the overflow count without saturation), each by the property
named for it; one more planted bug (the overflow update kept on a clear) was equivalent, since
a clear zeroes the count anyway. The source-user-reset proof fails on the handshake that raises
its request on the accepting edge (the cell before ``SrcUserReset``, given the new port
unused): the destination presents a torn value, step 12. Ran: ``make formal``, 14 tasks, all
PASS, about one minute on a loaded machine. The bound checkers ran in ``cells`` (7 tests), ``emu`` (18), ``secded`` (4,
with ``tmr_inj``) and one ``lsu`` test (``lsu_mgr``, bringup-min), all passing.

The TCM bank arbiter's proof (``dv/formal/tcm_arb``, three tasks): ``fv_tcm_arb`` drives one
arbiter with free requests, read-modify-write flags, busy and urgent flag, and ``ext_hold_i``
(another bank's compute holding) free for the last compute slot and 0 for the first;
``fv_tcm_arb_pair`` drives both DTCM bank arbiters with the block access's grant and hold of the
TCM page, ``ext_hold_i`` 0, and busy only where the page puts it (the zero fill after reset,
ending in both banks together, and the pending write of a request the bank granted two cycles
before). With busy free in each bank, or busy at most two cycles in a row in each bank
independently, ``ctrl_d``'s bound of three cycles fails (the banks can then be busy in turn),
so the pair task needs this environment.
``starve_limit`` is 0 to 3 and free to change in any cycle in all three (the arbiter's
``hold_win_spacing_a`` checks the spacing only while the limit stays the same: a requester
that became the holder under a lower limit keeps the reservation when it rises). The checker reads the arbiter's reservation, counts and time-out count by name and
compares the counts with its own model, which lets ``abc pdr`` prove the time-out rules without
a bounded depth (without that comparison the ITCM task took 411 s in one run; with it,
seconds). Copy-check, 2026-12-20, on copies of the arbiter (the proofs' own assertions of the
arbiter removed where they fired first): the turn never paid (``holder_granted_a``), the turn
never owed (``ctrl_d_lost_a``), the fixed groups held for every waiting block access
(``ctrl_d_lost_a``, pair task), the reservation's round-robin pointer never moved
(``candidate_wait_a`` of the ITCM's scrubber), one count cleared by any compute grant, the fault
the reservation was built against (``count_rule_a``, and ``candidate_wait_a`` of ``cmp_d``
without the count comparison), the time-out count not restarted by the holder's request
(``timeout_rule_a``), and, in the ITCM, a compute request beating a fixed request while another
compute requester holds (``holder_turn_once_a``); these copies were checked with the limit held
after reset. Copy-check, 2026-12-21, on copies of the arbiter with grants in the holder's place
and two turns, run with ``abc --keep-going pdr`` so that every failing property is named (the
arbiter's own assertions left in; the checker's named here): the place turn binding the holder
too (``holder_granted_a``); a grant in the holder's place releasing the reservation
(``rsv_keep_a``, ``timeout_rule_a``, ``count_rule_a``); no place turn, so that grants in the
holder's place beat a fixed request in every cycle (``place_turn_bind_a``, ``ctrl_d_lost_a``);
no grants in the holder's place, the arbiter before them (``place_granted_a``,
``place_lost_a``, ``fetch_wait_a``); the holder turn not binding the holder
(``holder_turn_bind_a``, ``ctrl_d_lost_a``); compute requests beating a fixed request while the
scrubber holds (``beat_fixed_a``, ``holder_granted_a``); no grant at all in a cycle where the
holder turn stands against the holder (``holder_turn_once_a``, ``ctrl_d_lost_a``). On the same
arbiter the earlier copies still fail: the holder turn never paid (``holder_granted_a``,
``place_granted_a``), never owed (``ctrl_d_lost_a``, ``holder_turn_bind_a``), the
reservation's pointer never moved (``candidate_wait_a``), one count cleared by any compute grant
(``count_rule_a``), the time-out count not restarted (``timeout_rule_a``, ``rsv_keep_a``).
The checker registers ``ext_hold_i`` itself: ``cmp_if`` is in a compute holder's place in the
cycle after one with ``cmp_d``'s DTCM holding, so one cycle late at both ends. A ``cmp_if``
fetch is its presentations in a row while ``cmp_d`` holds the ITCM or a DTCM bank, the
ITCM's holder ``cmp_d`` does not request and the ITCM's scrubber does not hold (the page
adds that holding before the bound). A holding starts where ``ext_hold_i`` rises or an ITCM
holding of ``cmp_d`` starts, also without a gap between the two: the first proof, which
counted back-to-back holdings as one, failed on a fetch denied once as the ITCM holding timed
out and once more in the first cycle of the DTCM holding, where it is not yet in the place;
the page gives that fetch 3 + *B*, so the checker was wrong. The fetch bound counts every busy
cycle in *B*, since ``busy_i`` is free in ``fv_tcm_arb``. Copy-check, 2026-12-21, on copies of
the arbiter with other banks' holdings, run as above: ``ext_hold_i`` ignored (the arbiter before
it, the new ports added and not used: ``place_granted_a``, ``place_lost_a``, ``fetch_wait_a``);
``cmp_if`` in the place while the ITCM's scrubber holds (``beat_fixed_a``); no preference for
``cmp_if`` over ``cmp_d`` in the compute group (``place_granted_a``, ``beat_fixed_a``,
``place_lost_a``, ``fetch_wait_a``); a grant in the place with no ITCM holder owing no turn
(``place_turn_bind_a``, ``ctrl_d_lost_a``, ``fixed_every_other_a``); ``cmp_rsv_o`` also set
while the scrubber holds (``cmp_rsv_a``, all three tasks). The twelve copies of 2026-12-21
above, carried to this arbiter, still fail on the properties named for them, except
that compute requests beating a fixed request while the scrubber holds now fail
``beat_fixed_a`` alone (and ``ctrl_d_lost_a`` in the DTCM tasks). Ran:
``make formal JOBS=4`` (2026-12-21): 18 proved, 0 failed, the three arbiter tasks in 2.9 to
5.4 s each. The bound checker is bound in the ``tcm`` testbench too; on copies with the bugs of
2026-12-20 it reported ``ctrl_d_lost_a``, ``holder_granted_a``, ``count_rule_a`` and
``candidate_wait_a`` in simulation; with the present checker ``tcm_starve`` passed in both
configurations with none of its assertions firing.

Mutants (``make mutants``, ``dv/mutants``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``dv/mutants/mutants.tsv`` holds 30 deliberate test bugs, one line each, drawn once with
``shuf -n 1 --random-source=<(yes 1)`` from the pools of ``dv/mutants/draw_pool.sh`` (one
control-named and one other statement line per unit folder, 15 folders; the table's header has
the commands and the commit). 18 of the 30 are in control logic by review (the ``class``
column). ``dv/mutants/run_mutants.py`` copies ``rtl/`` and ``dv/`` to
``build/mutants/<id>/tree/`` for each row, replaces the old text, which must occur exactly
once in its file (the line number is a hint, reported when it moved), builds the row's
testbench in the row's configuration from the copy (bringup-min where the test list has it)
and runs the row's test with its list's seed and plusargs. A kill is ``TEST FAILED`` by a
checked value or the cycle watchdog, or ``ASSERT FAILED``; a build error, crash, wall-clock
time-out or pass is no kill. Rows run in parallel (``--jobs``), the top-level builds first;
``--discover`` runs a row against every test of its list to choose the killing test.

Two rows are waived as equivalent, with the reason in the table: M02 (an encoding of
``sub_tgt_e`` that is only assigned and compared by name) and M26 (``DataW > 32`` for
``DataW == 64``, where DataW is checked at elaboration to be 32 or 64); eqy did not finish on
the TCM bank within five minutes. M09 (the control core's register requests with hart 1s) is
proved equivalent by eqy (``dv/mutants/m09_ctrl_reg_hart.eqy``): the peripheral crossbar
forwards ``src.hart`` only for the load-store unit's port and zero for the control core's (the
peripheral crossbar page, "src forwarding"), so no target, record or response sees the field.
The proof's scope is ``idscp_top`` of bringup-min with the path from the fault to the crossbar
flattened into it (the control core's own logic, its memory stage and ports, the crossbar's
own logic) and every other module, the same in both designs, a black box; the request nets
between the fault and the crossbar's forced field are left unmatched, everything after them
is proved. Seven rows need the top-level testbench (lines in the debug module, the system
control block and the top level).

Ran (2026-12-20, ``run_mutants.py --id ...`` in batches, the machine's load falling from 100
to 20): the draw; the search of every row's old text;
and the rows below, each killed by its named test with the failing line shown:

======  ==========================  ==================================================================
row     test                        failing line (abridged)
======  ==========================  ==================================================================
M01     ``axi_sub/sub_bursts``      ``mem_sb: read byte 20 = eb, expected 14``
M03     ``frontend/fe_redirect``    ``ASSERT FAILED ... u_aligner.EarlyParcelNotSkipped``
M04     ``cmp_core/cmp_amo``        ``24 mismatches, first: ... insn 00b4262f (dut/model): trap 1/0``
M05     ``intc/intc_random``        ``intc_model: ... context 1 meip/mtip/msip 000, expected 100``
M06     ``secded/tmr_reg``          ``after scrub: q=6939 model=6939 mismatch=1``
M07     ``ctq/ctq_random``          ``ASSERT FAILED ... u_store.gen_hart_assert[0].TakeHeld``
M08     ``ctq/ctq_forbidden``       ``ctq_model: ... write 0104 ...: err 0, expected 1``
M13     ``emu/emu_rec_clear``       ``emu_model: ... read 0100 ...: rdata 80000001, expected 00000000``
M14     ``emu/emu_access``          ``emu_model: ... SrcHart/1 read 0000 ...: err 0, expected 1``
M15     ``hrc/hrc_restart``         ``hrc_env: ... read 0008 ...: rdata 00000021, expected 00000011``
M16     ``hrc/hrc_access``          ``hrc_env: ... read 0020 ...: rdata ffffffff, expected 00000000``
M17     ``icache/icache_scrub``     ``tb_icache: ... unexpected event on port 0: ErrSrcIcacheTag ... hart 4/3``
M18     ``icache/icache_inv``       ``watchdog: no end of test after 2000000 cycles``
M19     ``intc/intc_random``        ``intc_model: ... read 0100 ...: rdata ffffb7ff, expected 00004800``
M20     ``intc/intc_random``        ``intc_model: ... context 0 meip/mtip/msip 000, expected 100``
M21     ``lsu/lsu_random``          ``tb_lsu: ... LsuLoad size 1 addr 8000045c: rdata 00004e00, model 0000ff1b``
M22     ``lsu/lsu_zilsd``           ``tb_lsu: ... op LsuLoad addr 02000080: fault 0, expected 1``
M25     ``tcm/tcm_random``          ``ASSERT FAILED ... u_bank.write_after_pend_a``
M29     ``wdt/wdt_bad_access``      ``ASSERT FAILED ... u_regif.ErrHasEvent``
M30     ``wdt/wdt_bad_access``      ``wdt_model: ... read 0004 ... not answered within 1 cycles``
======  ==========================  ==================================================================

The unit-testbench builds took 2 to 4 minutes each at a load of about 20 (12 minutes at a load
of 80). Every row on a unit testbench (20) is killed. Top level (bringup-min, builds of about 7.5
minutes at a load of about 35): M11 and M12 (``top_dbg``: the cycle watchdog), M23
(``top_err_cache``) and M24 (``top_scrub``: the control core's exit codes 27 and 20) are killed.
The copy-checks of the bound checkers in simulation (the round-robin fairness bug against
``cells/arb``, copy A not scrubbed against ``secded/tmr_inj``) stopped at the runner's build
limit on the loaded machine.

Ran later on 2026-12-20 (``run_mutants.py --id`` for each row, the load falling from 45 to 11):
the search of every row's old text on the current tree: 29 found exactly once; M10's was gone
(the debug stage's resume now also takes ``dcsr.step``) and is now
``step_d = dbg_req_i.step || dstep_q`` with ``step_done_d = 1'b0`` set to ``1'b1``, the same
fault; the line hints of 15 rows were updated. Then:

======  ==========================  ==================================================================
row     test                        failing line or result (abridged)
======  ==========================  ==================================================================
M09     eqy                         ``Successfully proved designs equivalent``: 11,671 partitions, all
                                    proved by the ``sat`` strategy; 31 minutes, the partition step
                                    alone 15 minutes and 13 GB
M10     ``top/top_dbg``             ``top_dbg: hart 0: a step left dpc at 0000009c``
M27     ``top/top_fencei``          ``retire: ... pc 80010a00 insn 10100513 (dut/model):
                                    insn 10100513/1d400513``: round 1 ran round 0's code; every
                                    later round too, the four after ``ICACHE_CTRL.INV`` included
M28     ``top/top_err_subrd``       ``record of source ffffffff expected 0000000d`` after the
                                    non-secure ITCM read, then ``control core exit code 20``
======  ==========================  ==================================================================

``top_fencei`` and ``top_err_subrd`` pass on the design in both configurations. With these, every
row is killed, proved or waived; the whole table has not been run in one pass (known issues).

Coverage (``make coverage``, ``dv/coverage``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make test COVERAGE=1`` (``dv/run_tests.py --coverage-build``) builds every testbench with
``--coverage-line`` in the same build folders, so one run gives both the test results and the
coverage data: each test leaves its ``coverage.dat``, listed with the run's scope in
``build/test/coverage-run.txt``. ``make coverage`` (``dv/coverage/coverage_report.py``) merges
them with ``verilator_coverage --write``, annotates the sources into
``build/coverage/annotate/``, and prints per unit folder (``rtl/<unit>``) and overall: lines hit
/ total (the source lines of Verilator's line blocks; plain ``assign`` statements are not
counted), branches hit / total (if/else, case items, ternaries) and the percentages, the files
with the most unhit points, and the covergroup bins of the table in "Coverage" above. It fails
under 90 % of lines or branches in any unit or overall, on any unhit bin, on a partial or
missing run, on a test without data, and on an exclusion without a reason or matching nothing
(``dv/coverage/exclusions.txt``: file glob, lines or pattern, reason; empty so far). A coverage
build stops on a ``UNOPTFLAT`` warning in the store buffer that a normal build passes; the
waiver for coverage builds only, with its reason, is in ``dv/coverage/coverage.vlt``.

Ran: coverage builds of ``emu`` (both configurations, 18 tests) and ``lsu`` (bringup-min, one
test); the report on the ``emu`` run alone (``--allow-partial``): ``rtl/emu`` 201 of 207 lines
(97.1 %), 59 of 60 branches (98.3 %). Not run: the full coverage run, so there is no figure for
the other units or overall, and ``make coverage`` is not in ``.ci/run``.

Netlist check from X (``make netlist-x``, ``dv/tb/netlist``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``dv/tb/netlist/tb_netlist_x.sv`` simulates the flow's netlist of ``idscp_top`` in Icarus
Verilog with the platform's asap7 cell models (UDP flops, which start at X) and the macro
models of ``syn/ram/models`` (contents not initialised). Both resets are held low for 16
clk_core cycles with both clocks running and every input idle (no AXI4, APB or interrupt
traffic, the subordinate's response ready high), then released with ``ctrl_fetch_en_i`` and
``dbg_en_i`` high; for 2,000 cycles every control output must be 0 or 1 at each falling clk_core
edge: the valid, ready and last-response lines of both AXI4 ports, the subordinate's response
codes while their valid is high, ``apb_pready_o`` and ``apb_pslverr_o``, the error outputs,
``sys_reset_req_o``, ``doorbell_o`` and the halted and sleeping status. Expected values: the
integration guide's port table (every control output is defined after reset), not the design.
Copy-check: against a stand-in for the netlist that drives ``m_axi_awvalid_o`` unknown, the
check fails (``NETLIST X: cycle 0 after reset: m_axi_awvalid_o unknown``, ``NETLIST X CHECK
FAILED``); against one that drives every output 0 it passes.

Ran: ``make netlist-x SYN_CFG=bringup-min`` on the flow's netlist of commit ``06e4881``
(``NETLIST X CHECK PASSED: every control output known in each of 2000 cycles``) and the same
on the server-main netlist of commit ``b95b5c9`` (passed).

Top-level test on the netlist (``make netlist-boot``, ``dv/tb/netlist/tb_netlist_boot.sv``,
program ``dv/tests/cases/netlist_boot.S``): the same netlist, cell models and simulator; the
program is boot-loaded through the AXI4 subordinate with single-beat writes (AxPROT 0, each
answer checked OKAY), then ``ctrl_fetch_en_i`` rises; the program sums 1 to 10, stores the sum
at 0x0010_0800 and sets ``DOORBELL`` only when the sum is 55. Checked: ``doorbell_o`` high
within 30,000 cycles and the word read back through the subordinate equal to 55 (expected
values from the program's arithmetic and the register map). The first write is presented at the
first clk_core edge after the release of the resets, as an AXI4 manager may. Ran in
bringup-min on the flow's netlist of commit ``06e4881``: ``NETLIST BOOT TEST PASSED: doorbell_o
set, sum 55`` (16 writes answered OKAY, ``doorbell_o`` 79 cycles after the fetch enable). Shown
failing: the same testbench on the RTL of commit ``530efb8`` in Verilator (the subordinate's
readies high while its FIFOs were still held in reset) fails with ``NETLIST BOOT TEST FAILED:
no write response``, as it did on that commit's netlist. Not run: server-main.

Build time
~~~~~~~~~~

The runner builds at ``OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1`` (Verilator's default is
``-Os``). The top-level testbench already builds once per configuration for all its lists. A
compiler cache does not help CI, which starts from a clean clone. Measured: the ``emu``
testbench, server-main, ``-j 4``: 42 s at the default, 36 s at ``-O1``, 36 s at ``-O1`` with line
coverage; the top-level testbench, bringup-min, ``-O1``: 775 s with a machine load of about
40. The CI run time of the new ``.ci/run`` was not measured.
