Compute pipeline and compute core
=================================

The compute core (``idscp_cmp_core``) holds ``Cfg.NumHarts`` (1 to 4) fine-grained
multithreaded RV32IMAC harts with Zicsr, FENCE and FENCE.I, Zilsd (register-pair loads and
stores), machine and user modes. It is the
fast, array-protected core of the full/partial heterogeneous protection scheme of *A RISC-V
Fault-Tolerant Soft-Processor Based on Full/Partial Heterogeneous Dual-Core Protection*
(section III.C, "HP-core"). The paper's fast core interleaves hardware threads in an in-order
pipeline so that interleaving hides data and branch hazards; this one adds a per-hart
scoreboard and forwarding so that a hart running alone also issues back to back.

``idscp_cmp_core`` instantiates the front end (``idscp_cmp_frontend``, :doc:`cmp_frontend`)
and the pipeline (``idscp_cmp_pipeline``), which this page describes, and has no logic of its
own but one decode and two registers per hart: a hart's fetch is in flight while the
instruction cache's response of the cycle is the hart's (the front end has one fetch in flight
at most, answered one cycle after acceptance), which ``hart_status.quiesced`` excludes; each
hart's ``rst_req`` is registered at the core boundary (the flop is set by ``rst_ni``), so the
hart reset reaches every stage kill, register file, CSR and the front end from a flop, one
cycle after the hart run controller changes it; and its ``boot_pc`` is registered in the same
stage, loaded while the controller's ``rst_req`` is high (reset value 0x8000_0000, the reset
value of ``HART_BOOT_PC``). The hart and its front end take the registered pc in every cycle of
their reset, so in the last one, the cycle after the controller dropped ``rst_req``, they take
the pc the controller presented with its last cycle of reset (``HART_RESTART_PC`` at the end of
a restart sequence, although the controller's select has already returned to
``HART_BOOT_PC``). The fetch enable goes straight to the front end.

Files
-----

=============================  ===============================================================
file                           contents
=============================  ===============================================================
idscp_cmp_pipe_pkg.sv          decoded instruction, exception record, stage registers, CSRs
                               (the RISC-V encodings and CSR addresses come from
                               ``idscp_riscv_pkg``, shared with the control core)
idscp_cmp_decode.sv            RV32IMA + Zicsr + Zifencei + Zilsd decoder (one per hart in IS;
                               one per hart in the front end's aligner for the issue fields)
idscp_cmp_issue.sv             IS: scoreboard and structural checks from the heads' issue
                               fields, round-robin issue select, full head decode, RR input
idscp_cmp_rf_bank.sv           one register-file bank: 16 x (32 + parity), two read ports, a
                               scrub read port (check only), one write port, valid bits kept
                               twice
idscp_cmp_rf_scrub.sv          one hart's register-file scrubber: sweep, registered check,
                               reported mask, event request
idscp_cmp_regfile.sv           per-hart register file: the even and the odd bank, the scrubber
idscp_cmp_rr.sv                RR: forwarding and EX operand formation
idscp_cmp_alu.sv               ALU and branch comparator
idscp_cmp_ex.sv                EX: branch resolution, redirect 0, branch update, alignment
idscp_cmp_mul.sv               two-stage multiplier
idscp_cmp_div.sv               shared radix-2 restoring divider
idscp_cmp_csr.sv               per-hart CSRs and privilege mode
idscp_cmp_hart_ctl.sv          per-hart run state: WFI, park, stop, debug (halt, step, abstract
                               access, halt cause, trigger skip), architectural pc
idscp_cmp_wb.sv                WB: commit, trap, replay decision, redirect 1, trace record
idscp_cmp_trig.sv              trigger matching (execute in RR, load and store in EX) and the
                               registered hit pulses
idscp_cmp_rf_inj.sv            one hart's register-file error injection
idscp_cmp_harts.sv             per-hart register file, injection, CSRs and run state, the
                               register-file write select and the RR hart's read select
idscp_cmp_div_own.sv           divider ownership, start, kill and result write slot
idscp_cmp_perr_event.sv        register parity error events of reads (WB) and of the
                               scrubbers, merged onto ``err_o`` with WB first
idscp_cmp_kill.sv              per-hart WB flushes, the kill of every stage (full and early),
                               issue permission, the harts in flight
idscp_cmp_mem.sv               MEM: load-store request, the WB stage input, the load-store
                               handshake checks
idscp_cmp_rr_ex.sv             RR and EX between the stage registers: operand formation
                               (idscp_cmp_rr), execute (idscp_cmp_ex), the trigger matches
                               turned into exception records
idscp_cmp_pipeline.sv          stage registers, the trigger and multiplier instances (their
                               flops keep their hierarchy paths for the SEU target table),
                               redirect 1, wiring
idscp_cmp_core.sv              front end + pipeline, the registered hart reset
=============================  ===============================================================

Pipeline
--------

Six stages, counting the front end's fetch. No stage after IS ever stalls: every hazard is
resolved at issue, and an instruction that cannot complete (load-store replay) is flushed and
executed again later. An instruction selected in cycle *t* is in RR at *t* + 1, EX at *t* + 2,
MEM at *t* + 3 and WB at *t* + 4. Every flush concerns one hart only.

=====  =========================================================================================
stage  holds and does
=====  =========================================================================================
IS     the fetch buffer heads (``fe_insn_t``, from the front end's registers): scoreboard and
       structural checks from each head's issue fields (``fe_insn_t.iss``), round-robin pick
       of one ready hart, pop (``fe_pop_o``); in parallel the full decode of every head, of
       which the pick selects one, and the fetch-fault, illegal-instruction and EBREAK
       exceptions
RR     ``rr_q`` (hart, pc, instruction as fetched, prediction, decode, exception): register read
       of the hart's register file (rs1, rs2 and, for SD, rs2 + 1), word-parity check,
       forwarding, operand A/B, store data (both words of SD), pc + 2/4 and pc + imm, into
       ``ex_q``
EX     ``ex_q`` (operands, targets, parity flag): ALU, branch resolution, mispredict redirect
       (``redirect_o[0]``) and RR flush, branch update (``bp_update_o``), address generation
       and alignment check, multiplier stage 1, divider start, into ``mem_q``
MEM    ``mem_q`` (result or address, store data, resolved next pc): load-store request
       (``lsu_req_o``), multiplier stage 2, into ``wb_q`` and ``wb_mul_q``
WB     ``wb_q``: load-store response, CSR read and write, commit or trap or replay or stop,
       register write, trace record, redirect (``redirect_o[1]``), flush of younger
       instructions of the hart, parity error event
=====  =========================================================================================

Timing of each stage
~~~~~~~~~~~~~~~~~~~~

Planned for 2.5 ns at the slow corner (32-bit add about 1.1 ns, 16x16 multiply about 1.5 ns).
Not yet confirmed by synthesis; the figures are estimates of the longest logic.

* IS: source compare of each head's stored issue fields (flops, no decode) against the RR and
  EX destination registers (0.3 ns), ready term, round-robin arbiter over at most four
  requests (0.4 ns), 4:1 select of the decoded head (0.3 ns) into ``rr_q``: about 1.2 ns. The
  full decode of each head (about 0.6 ns) runs from the fetch buffer flops in parallel with the
  compare and the arbiter and reaches only the data inputs of the 4:1 select. The RR valid
  bit also depends on the EX mispredict of the same cycle (see EX). The response-flush yield
  (see "Issue select") is a mask formed from registers and the early ready terms, beside the
  mispredict, so it adds one AND gate in front of the arbiter.
* RR: 16:1 register-read multiplexer of a bank, the 2:1 bank select and the hart select
  (0.7 ns) and the forwarding multiplexer (0.3 ns) into ``ex_q``. The longest path of the stage
  starts in EX: the EX operand registers, the ALU add or shift (1.1 to 1.3 ns), the result
  select (0.2 ns) and one 2:1 multiplexer per operand: the MEM, WB and register-file choice
  and the operand A/B select are made without the EX result, which enters last (its select
  is decode and the destination compare, early), about 1.8 ns. Parity (33-input XOR, 0.4 ns)
  and the two pc adders run in parallel.
* EX: branch compare (1.1 ns) into the mispredict decision (0.3 ns), then ``redirect_o[0]``,
  the RR kill and the issue kill: about 1.6 ns here, and the front end registers the redirect.
  The mispredict also removes its hart from the issue arbiter of the same cycle (arbiter
  0.4 ns and the 4:1 head select 0.3 ns after it: about 2.3 ns, the longest IS path). The
  redirect and the branch update are also dropped while the hart's older instruction in MEM
  carries a register parity error (from registers).
  The redirect and the RR and issue kill (``ex_flush_hart``) are gated only by the hart reset
  and the early WB flush (``wb_flush_early_hart``: the WB decision without the load-store
  response, from registers, in parallel with the branch compare), never by the response's
  ``replay`` or ``fault``. A flush that only the response decides (a replay, an access fault,
  a completed FENCE.I) always comes with ``redirect_o[1]`` for the same hart, which the front
  end takes over index 0, and it kills the hart's RR and issue instructions itself; so a
  redirect index 0 of an instruction killed that way is harmless, and no path runs from
  ``lsu_rsp_i`` to ``redirect_o[0]`` or the front end's fetch pc select (checked with Yosys on
  the logic-only input cone of ``redirect_o[0].valid``). ``bp_update_o.valid`` keeps the full
  kill, response included: the front end drops the history and return-stack parts of an
  update that comes with a redirect index 1 of its hart, but would still train the gshare
  counters and the BTB from it. That path (load-store decision about 1.5 ns, WB trap and
  replay, the hart select of the kill, 0.5 ns) ends at the front end's update register and its
  enable, about 2.1 ns.
  The predicted target of a JALR is checked carry-free (a + b == c without the add), so the
  JALR add does not lie on the mispredict path. Multiplier stage 1: four 17x17 signed partial
  products (1.5 ns) into registers.
* MEM: the load-store request starts at ``mem_q``; its valid is gated by the hart reset and the
  part of the WB flush that starts at registers, never by the load-store response (checked with
  Yosys as for ``redirect_o[0]``). Multiplier
  stage 2: carry-save sum of four partial products and one 64-bit add (about 2 ns) into
  ``wb_mul_q``.
* WB: the load-store response's ``retry`` reaches only the register-file write enable (beside
  the load data it qualifies, and, from it, the scrubber's check register and reported mask:
  one comparator and two gates), the retirement count's pending bit, the architectural pc's
  enable, the trace record and the hart's ``retry_q``; the next cycle's flush and redirect start
  at ``retry_q``.
  Load-store response (its ``replay`` and ``fault``) into the flush, ``redirect_o[1]``, the
  stage-valid registers of RR, EX and MEM, the divider kill and ``bp_update_o.valid``, the CSR
  read multiplexer and read-modify-write into the CSR registers (1.2 ns), the trap vector add
  (1.1 ns, from registers), the destination value (both words of an LD) into the register-file
  write with parity generation (0.6 ns) and into the RR forwarding multiplexer. The commit
  decision reaches the retirement counter only as a one-bit register (``minstret`` counts one
  cycle late, see "Privileged architecture"), so the 64-bit increment starts at flops. A CSR
  instruction sends no load-store request, so its CSR write enable is formed without the
  response (asserted equal to its commit). Synthesis may turn a multiplexer between a counter
  and the counter plus one into an add with the select as carry-in, so every CSR write select
  is kept early: it comes from registers (the registered abstract write, the WB instruction's
  decode) and the early WB terms, and wherever the mapping places it in mcycle's carry chain
  the chain starts near flops.

Issue select
~~~~~~~~~~~~

The issue select reads only flops: each hart's fetch buffer head carries its issue fields
(``fe_insn_t.iss``, ``fe_issue_dec_t``: rs1, rs2, rd, their use flags, ``late``, ``pair`` and
the class bits ``is_lsu``, ``is_mul``, ``is_div``, ``is_ctrl``, ``is_system``; the front-end
page, "Fetch-word queue, aligner and fetch buffer", defines them), decoded by the front end
with this pipeline's decoder as the instruction entered the buffer, and the producers' fields
come from the RR and EX stage registers. The hazard terms below use the head's ``rs1``,
``rs2``, ``rs1_used``, ``rs2_used``, ``rs3_used`` and ``is_div``; the full decode of the head
(``idscp_cmp_decode``, one per hart) feeds only the RR stage register. An assertion checks
that the stored fields equal the full decode of every valid head.

A hart is ready when its head is valid and it is not in reset, not quiescing, not parked
(load-store replay), not sleeping (WFI), not stopped (register parity error), not halted or
halting (debug), not waiting for its own division, not flushed in this cycle by a mispredict
in EX or by a WB decision known from registers (trap, interrupt, MRET, WFI, CSR write, parity
stop: the early WB flush), the divider does not reserve the slot, and the head has no hazard:

* scoreboard: a used source register of the head (rs1, rs2, and rs2 + 1 of an SD) is the
  destination of an instruction of the same hart in RR or EX whose result comes late: load
  (both registers of an LD), LR, SC, AMO, multiply, CSR read. Every other result is forwarded
  in time; a late result is forwarded from WB.
* structural: the head is a division and the divider is owned by any hart, or another hart
  has the divider's claim turn. A second round-robin arbiter over the harts whose head is a
  division with no other reason to wait names the hart that may claim the divider next
  (from reset, the lowest hart first); each claim moves its priority past the claiming hart.
  A claim is a division that issues and is not killed in its issue cycle: a division killed
  at issue claims nothing, and its hart keeps its turn. A waiting hart is therefore served before
  the last owner claims the divider again, and waits for at most ``NumHarts`` - 1 other
  divisions (about 40 cycles each). An assertion bounds that wait to 64 x ``NumHarts``
  cycles.
There is no ordering rule between memory operations: two of one hart issue back to back (see
"Back-to-back memory operations of one hart").

``idscp_arb_rr`` picks one ready hart; a hart that is alone issues back to back. A hart
flushed by a mispredict or an early WB flush does not compete, so the slot goes to another
hart. A flush that only the load-store response decides (replay, access fault, FENCE.I
completion) is kept off the arbiter's path; instead, a hart whose WB instruction sent a
load-store request (``wb_valid_q``, ``wb_q.lsu_sent`` and ``wb_q.hart``, all registers) may be
flushed by that response in this cycle, so it yields the slot whenever another hart is ready
by the terms known early (every term above but the EX mispredict). The yield mask is formed
beside the mispredict from registers and those terms, so the arbiter's input gains one AND
gate. A hart alone, or with no other hart ready, still issues; if the response then flushes
it, the instruction issued in that cycle is dropped (as in a cycle of a hart reset): the pop
is still made, and the front end drops its buffer for the redirect anyway. An assertion
checks that a hart whose WB instruction sent a request is popped only when no other hart is
ready by the early terms. When the other ready hart is itself removed by a mispredict in the
same cycle, nothing issues in that cycle.

Forwarding and result latency
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Forwarding happens at the end of RR into the EX operand registers, from the youngest older
instruction of the same hart that writes the register: EX (ALU or link result), MEM (its
registered ALU or link result), WB (load-store data, multiplier, ALU, link or CSR read), then
the register file (written at the end of WB). Each of the three sources (rs1, rs2, rs2 + 1)
compares with the destination of every forwarding stage, and a destination is rd and, for an
LD, rd + 1: WB forwards the lower word of an LD for rd and the upper word for rd + 1. EX and
MEM match both registers of an LD too (so that an older value in WB is never taken over the
pair), but never supply its data: an LD is a late result, which the scoreboard keeps from
being forwarded from EX or MEM (asserted).

=====================================  ===========================================================
producer                               earliest dependent issue of the same hart
=====================================  ===========================================================
ALU, LUI, AUIPC, JAL, JALR             next cycle (no bubble)
load, LR, SC, AMO, multiply, CSR read  three cycles later (two bubbles when the hart is alone)
division                               the cycle after its result is written (see below)
=====================================  ===========================================================

Multiplier and divider
~~~~~~~~~~~~~~~~~~~~~~

The multiplier treats both operands as 33-bit signed numbers (sign- or zero-extended per
operation) split into a signed upper 17 bits and an unsigned lower 16 bits; EX forms the four
partial products, MEM sums them and selects the word.

One radix-2 restoring divider is shared. A division claims it at issue; while it is owned no
other division issues (that hart alone waits), and the owning hart issues nothing else until
the result is written. The divider starts when the division is in EX, iterates 32 cycles
(one 33-bit subtract each), corrects the signs in one more cycle, and holds the result from
EX + 34. Division by zero and the signed overflow case give the ISA's results. The division
passes WB as a commit without a register write (its pc is architectural from then on); the
register write, the retire count and the trace record come when the result is written, in a
cycle when WB holds no instruction. The divider reserves that slot: it holds issue for one cycle
four cycles before its result is ready, so the empty slot reaches WB with the result (and holds
issue every cycle if the result is ever not taken at once). A flush of the division before it
passes WB (a mispredict or trap of an older instruction, an interrupt taken on it, a parity
stop) or a reset of its hart kills it and frees the divider at once.

Register-pair loads and stores (Zilsd)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The compute harts implement the ratified Zilsd extension (*RISC-V Instruction Set Manual,
Volume I*, "Zilsd" chapter): ``LD rd, imm(rs1)`` (LOAD opcode, funct3 = 3) and ``SD rs2,
imm(rs1)`` (STORE opcode, funct3 = 3) move an even/odd register pair, 8 bytes, in one access
of the 64-bit data path. The compressed forms (Zclsd) are not implemented. The control core
does not implement Zilsd.

* Registers: the pair is ``{rd + 1, rd}`` (``{rs2 + 1, rs2}``); the even register holds the
  word at the lower address. An odd ``rd`` of LD or an odd ``rs2`` of SD is reserved and
  decoded as an illegal instruction. ``LD`` with ``rd = x0`` performs the access and writes no
  register (neither x0 nor x1); ``SD`` with ``rs2 = x0`` stores eight zero bytes.
* Alignment: the address must be a multiple of 8; any other address takes the load or
  store-AMO address-misaligned exception (cause 4 or 6, mtval = the address), as every other
  misaligned access of this core does. An aligned access is one access of the load-store unit,
  so it is single-copy atomic and its fault is precise: on an access fault (cause 5 or 7, poison
  included) neither register is written and no byte is stored.
* Load-store port: ``lsu_req_t.size = LsuSizeDouble``; ``wdata`` is ``rs2``, ``wdata_hi`` is
  ``rs2 + 1``. The response carries the lower word in ``rdata`` and the upper in ``rdata_hi``.
* Register file: the pair is written in one cycle. Each hart's register file is split into
  an even and an odd bank, each with one write port, two read ports and word parity (see
  "Register files"); an LD writes both banks in its WB cycle, every other write uses one bank.
  SD reads ``rs1``, ``rs2`` and ``rs2 + 1`` in RR: ``rs2`` and ``rs2 + 1`` come from the second
  read port of each bank, ``rs1`` from the first read port of its bank. Parity is checked per
  word read, and an error in any used word that was not forwarded marks the instruction as
  for any source.
* Scoreboard and forwarding: both registers of an LD are destinations with the load latency
  (three cycles, as ``LW``); an SD's three sources are each checked and forwarded like any
  source. A consumer of ``rd + 1`` waits and forwards exactly as one of ``rd``.
* Triggers: a load or store trigger matches an address within the eight bytes of the access.
  Interrupts are not taken on an LD or SD (as on every load-store operation).
* Trace and retirement: one retirement; the trace record carries the even register's write in
  ``rd_wdata`` (``rd_we``) and the odd register's in ``rd_wdata_hi`` with ``rd_pair_we``;
  ``mem_wdata`` and ``mem_wdata_hi`` carry the two store words (``mem_wdata_hi`` is zero for
  every other store). ``minstret`` counts one. gcc and QEMU here predate Zilsd, so programs
  write LD and SD with ``.insn`` and are compared with the reference model only.

Back-to-back memory operations of one hart
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Two memory operations of one hart may issue in consecutive cycles. The older one's response
(WB, cycle *t* + 1) may then replay or fault while the younger one's request is in MEM in the
same cycle, so the younger request reaches the load-store unit before the pipeline's flush can
stop it. The load-store unit discards that request (see :doc:`lsu`, "Request after a replay or
fault"), and the pipeline flushes it with the rest of the hart's younger instructions. The
request's valid therefore still depends on registers only (the hart reset and the early WB
flush gate it; a flush that the WB instruction's exception, interrupt, MRET, WFI, CSR write or
parity stop decides is known from registers and stops the younger request in MEM). The
flushed instruction never reaches WB, so the response to the discarded request finds WB empty
for that hart and is ignored; WB takes a response only for its own sent request
(``wb_q.lsu_sent``).

Assertions: a response comes exactly one cycle after every request; WB's sent request always
has its response, of its hart; and a request is sent past a flush of its hart only when that
flush is decided by the response to the hart's older memory operation in WB (a replay, an
access fault or a FENCE.I completion), never by the early WB flush.

The combinational ALU and register-read stage check, on every input (``IDSCP_ASSERT_COMB``, the
common cells page, "Assertions"): the subtract and the signed and unsigned compares (SLT,
SLTU, BLT, BLTU) equal the simulator's own operators; a parity flag names a used, failing, not
forwarded source; an EX hit wins over every other operand value; the sequential pc is pc + 2
or 4; known inputs give known outputs. The multiplier (no reset) checks a known operation
with ``en_i`` and a known stage-2 word after known operands.

Register files
~~~~~~~~~~~~~~

Per hart, 31 words of 32 bits plus one even-parity bit, in flops, in two banks: the even bank
holds x2, x4, ..., x30 (word *i* is x(2 *i*); word 0 is x0, which has no storage and reads
zero), the odd bank x1, x3, ..., x31 (word *i* is x(2 *i* + 1)). Each bank has two
combinational read ports and one write port. Read port A of both banks reads word rs1[4:1]
and the bank of rs1[0] is selected (rs1, or a debug read of a halted hart); read port B of
both banks reads word rs2[4:1]: rs2 from the bank of rs2[0], and rs2 + 1 of an SD (rs2 even)
from the odd bank. Writes: WB (one register, or both words of an LD into the two banks at
index rd[4:1]), the divider and debug, never two in one cycle for one hart. A valid bit per
word, reset and cleared by a hart reset, makes a never-written register read as zero without
a parity check; the data flops have no reset. A parity mismatch on a used source
that was not forwarded marks the instruction: it sends no load-store request, no redirect and
no branch update, and does not start the divider; the younger instruction of its hart in EX
while it is in MEM sends no redirect and no branch update either. In WB it does not commit,
the hart's younger instructions are flushed and the hart stops until a hart reset
(``hart_status.halted`` = 1, ``running`` = 0, ``hart_sleep_o`` high from the next cycle; the
front end chooses its fetch request one cycle ahead, so the hart's last fetch request can leave
in that next cycle, and none after it). One cycle later ``err_o`` carries ``ErrSrcRegfile``, ``SevUncorrectable``, address = the instruction's pc,
syndrome = ``{1'b0, hart, register}``, requester = ``{SrcHart, hart}``. The event names the
first failing source in the order rs1, rs2, rs2 + 1; when a second source (a different
register) failed as well, a second event naming it (same address) follows in a later cycle
without a new event from WB (held per hart, lowest hart first). A third failing source of an
SD is not reported separately (the hart is stopped by the first). Other harts keep running.

The valid bits are kept twice (the second copy carries a keep attribute); a read whose two
copies disagree reports a parity error on that port, so an upset of a valid bit (which would
make a written register read as zero, or an unwritten one read its stale data) is detected as
one of a data bit.

Register-file scrubber
~~~~~~~~~~~~~~~~~~~~~~

A register that is not read again would keep an upset latent, which the logging rule of the
requirements ("every upset in a protected array must be logged") does not allow. Each hart's
register file therefore has a background scrubber (``idscp_cmp_rf_scrub``, inside
``idscp_cmp_regfile``):

* Read port: each bank has a third read port, the scrub port, with its own 16:1 multiplexer of
  the word and of both valid-bit copies, and its own check (the read ports' rule: a valid word
  whose 33 bits have odd parity, or valid copies that disagree); it shares nothing with read
  ports A and B, so issue and RR see no new logic on their paths (each data flop drives one
  more multiplexer input). The scrub port never arbitrates with the pipeline: the scrubber
  reads in every cycle.
* Sweep: a 4-bit index steps by one each cycle, and both banks check their word at that index
  in the same cycle, so the 31 words with storage (x1 to x31) and both copies of every valid
  bit (x0's included, which must stay equal) are checked once every **16 cycles**: the sweep
  period. The sweep runs from reset, whatever the hart does (running, stopped, halted,
  sleeping, in reset).
* Registered check: the two results are registered (``chk_q``, with the index), and nothing
  else is done in the cycle of the read. A result is left out for x0 (no storage), for a
  register written in the cycle of its read (WB, the divider, a debug write, either register of
  an LD pair: its new word is checked by the next sweep; the read saw the complete old word, so
  no write can make a false error either way), for a register already reported, and for every
  word while the hart is in reset (``clear_i`` rewrites the valid bits in every cycle of it).
* Event: a registered failure requests an event naming the register, the even register first
  when both words of the index failed. ``idscp_cmp_perr_event`` sends it as ``ErrSrcRegfile``,
  ``SevUncorrectable``, address zero (no instruction), syndrome ``{1'b0, hart, register}`` (the
  format of the read's event), requester ``{SrcScrub, hart}``. The severity is uncorrectable
  because the register's value is lost: word parity cannot correct it, and only a write of the
  register or a restart of the hart from a known-good context recovers it. It is not fatal: one
  hart's context is lost, not the complex's state. No instruction has consumed the value, so the
  hart is not stopped and keeps running; the requester kind ``SrcScrub`` and the zero address
  tell firmware so, which may restart the hart at once. A later read of that register still
  stops the hart exactly as described above (a second record, requester ``SrcHart``, with the
  pc).
* Once per upset: a reported bit per register (32 flops; x0's bit is never set) is set when the
  register's failure is registered, and also when a WB parity stop names the register (as its
  first or second failing source), so neither a stopped hart's register nor a reported one is
  reported again at every sweep. A write of the register clears its bit (the write wins over a
  set in the same cycle); a hart reset clears them all. An upset of a register that is written
  again and upset again is a new upset and is reported again.
* Merge and hand-over: the request holds the hart's sweep (the index does not advance) and stays
  unchanged until it is granted. ``idscp_cmp_perr_event`` gives the output register of
  ``err_o`` first to a WB stop event, then to a held second event of a stop, and only in a cycle
  with neither to one scrubber, chosen by a round-robin arbiter over the harts
  (``idscp_arb_rr``); the event is on ``err_o`` in the next cycle. No event is dropped: a WB
  event always has the output, and a scrubber's event waits in its check register. Assertions:
  every WB stop gives a ``SrcHart`` event in the next cycle; a grant goes only to a requesting
  scrubber, at most one at a time, only in a free cycle, and is followed by a ``SrcScrub``
  event; a free cycle with a request always grants one; a request stays stable until its
  grant; a failure is never registered for a reported or written register, and never for x0.
* Bound: an upset made in cycle *t* of a register that is not written, read or reported first
  is on ``err_o`` by cycle *t* + 17 (read by *t* + 15, registered, granted in the next cycle,
  registered again) when the event port is free; the second failing word of one index follows
  one cycle later. WB events (at most two per stopped hart) and other harts' scrubber events
  (round robin, one each) come first.
* Hart reset (``clear_i``): clears the reported bits and suppresses the checks while it lasts;
  the sweep goes on. A cleared word reads as zero with no parity check, so after the reset a
  never-written word's data is not checked, only the agreement of its valid copies. A failure
  already registered before the reset is still reported.
* Error injection reaches the scrubber: an injected word (``InjRegfile0`` + *h*) is checked by
  the next sweep like a natural upset, so a flipped register that is never read again is
  logged, once, within the bound.
* Area, per hart: 42 flops (the 4-bit index, the 2-bit check register and its 4-bit index,
  32 reported bits, of which x0's is never set; counted by Yosys after ``proc`` and ``opt`` of
  ``idscp_cmp_rf_scrub``), two 16:1 multiplexers of 35 bits (word and valid copies) and two
  16:1 multiplexers of the reported bits, two 33-input parity trees, the decode of the write
  port into 32 register strobes, and 32 next-state terms of the reported bits;
  ``idscp_cmp_perr_event`` adds a ``NumHarts``-bit round-robin mask and its select. For scale,
  the register file itself holds 1,023 data and 64 valid flops per hart and two read ports of
  the same multiplexer width per bank. Not yet confirmed by synthesis.
* Timing: the scrub multiplexer (0.5 ns), the parity tree (0.4 ns) and the reported and written
  masks (0.2 ns) into ``chk_q``, about 1.1 ns from flops; the written mask follows WB's
  register-write enable, which carries the load-store response's ``retry`` (about 1.5 ns), plus
  one comparator and two gates, about 1.8 ns. The request and its grant start at ``chk_q`` and
  the round-robin mask (two priority encoders) into the event register.

Privileged architecture
-----------------------

Per hart CSRs (``idscp_cmp_csr``): mstatus (MIE, MPIE, MPP; MPP holds M or U, any other value
written is taken as U; reset U as in QEMU), misa (0x4010_1105: RV32 A C I M U, read-only),
mvendorid, marchid, mimpid (zero), mhartid (1 + hart index), mie and mip (MSI 3, MTI 7, MEI 11,
hand-over 17), mtvec (direct, or vectored for interrupts; bit 1 reads zero), mscratch, mepc
(bit 0 zero), mcause, mtval, mcycle/mcycleh (every cycle), minstret/minstreth (every commit). A write of
either half of mcycle or minstret takes precedence over that cycle's increment: the written
half takes the value, the other half keeps its own (no carry out of the old low half), so the
next instruction reads exactly what was written (for minstret, the writing instruction is not
counted).
Timing of minstret: a commit is counted one cycle late. The WB commit (which waits for the
load-store response) loads a one-bit pending count; the 64-bit register adds it in the next
cycle, and every read (a CSR instruction in WB, an abstract access) and the write rule above
see the register plus the pending count, from flops. So a CSR read still sees every earlier
retirement, including that of the instruction right before it.
All are machine-mode CSRs: an access in user mode, an access to any other address, or a write
to a read-only address is an illegal instruction. The user counters (cycle, instret) are not
implemented.

Exceptions are recorded in the stage that finds them and taken in WB in program order, the
earliest finding first: instruction access fault (``fe_insn_t.fetch_err``, mtval = fetch_tval),
illegal instruction (mtval = the instruction as fetched, 16 bits for a compressed one), EBREAK
(mtval = pc), MRET or CSR access in user mode (illegal), ECALL (8 or 11), load / store-AMO
address misaligned (EX; 4 for loads and LR, 6 for stores, SC and AMOs; mtval = address) and
load / store-AMO access fault from the response (5 or 7, mtval = address; includes poison).

Interrupts: the lines of ``irq_i`` are registered once into mip. An interrupt is taken in WB on
the hart's next instruction that is not a load-store operation (so no memory access is ever
performed twice), when ``mie & mip`` is non-zero and the hart is in user mode or mstatus.MIE is
set. Priority: MEI, MSI, MTI, hand-over (17). mepc is the pc of that instruction, which does not
commit. A hart with nothing in flight (WFI, waiting for its division) takes a pending interrupt
on its next instruction.

Redirect index 1 (WB): trap (to mtvec, or mtvec + 4 x cause for an interrupt in vectored mode),
MRET (to mepc), replay (to the instruction itself), and to the next instruction after a CSR
write, WFI and a completed FENCE.I. Each flushes the hart's younger instructions. WFI then sleeps
the hart (``hart_sleep_o``, ``hart_status.sleeping``) until ``mie & mip`` is non-zero; with one
pending already it does not sleep.

Load-store interface
--------------------

``lsu_req_o`` leaves MEM (always accepted); ``lsu_rsp_i`` must come exactly one cycle later for
the same hart (asserted). ``priv_m`` is the hart's mode. ``replay``: no commit, redirect to the
instruction, and the hart is parked (no issue) until ``lsu_wake_i[hart]``; a wake in the same
cycle as the replay response counts. A parked hart keeps fetching: ``hart_sleep_o`` stays low
for it, so the front end refills its fetch buffer from the replayed instruction on while the
load-store unit serves the access, and the hart can issue in the cycle after the wake.
``retry`` (``replay`` and ``fault`` low): the access had no effect and its data are unusable
(a double-bit error in a clean data-cache line, which the load-store unit refetches). It
arrives late, with the data, so WB takes it only where the data go: the instruction's register
write (both words of an LD), its retirement count, its trace record and the update of the
architectural pc are suppressed, and every other WB decision (flush, redirect, stage kills,
divider kill, branch update) is made as for a commit, without it. The bit is registered for the
hart (``retry_q`` of the hart's run state). In the next cycle the hart is flushed as by an early
WB flush (its instructions in RR, EX, MEM and WB are killed and its issue is blocked, so MEM
sends no request and EX no redirect for it), and the hart asks for a redirect index 1 to its
architectural pc, which is the withdrawn instruction, through the port of the debug resume:
granted in a cycle when WB does not redirect, lowest hart first. The hart issues again from the
cycle after the grant, and the instruction is performed again. The load-store unit discards the
hart's request that arrived in the retry cycle (its response is ignored: the flush kills the
instruction in WB). A trigger skip carried by the withdrawn instruction is restored; a halt
requested meanwhile takes the place of the redirect (the debug resume goes to the same pc); a
hart reset drops it. The front end sees this redirect at least one cycle later than a replay's,
so the branch update of a younger instruction of the hart can reach its committed history and
return stack first (as after a debug halt by a trigger): a prediction cost only.
``reissue``: MEM keeps a replay record per hart (a valid bit and a pc), updated when WB takes
the response to a request of the hart: set with WB's pc by a ``replay``, cleared by any other
response (commit, access fault, ``retry``), by the hart reset and in the cycle of a retry's
flush (WB's instruction is then killed and updates nothing); traps, debug halts and
instructions without a request leave it. The request's ``reissue`` bit is the record of its
hart compared with the instruction's pc (a 32-bit compare of registers into the load-store
unit's request register), so the load-store unit gives a held uncached result only to the
re-issue of the instruction it was performed for (:doc:`lsu`, "Uncached accesses").
``fault``: precise access fault. FENCE goes as ``LsuFence``, FENCE.I as ``LsuFenceI`` (refetch
after it completes without replay), each as a word-size request with address 0: the decode
ignores their rs1, rd and immediate fields (no register is read or written) and has the ALU
add zero to zero. The aq and rl bits of LR, SC and AMOs are not acted upon in
the pipeline: the load-store unit keeps one hart's accesses in order. SC's result (0 success, 1
failure) comes in ``rdata``.

Hart control and debug
----------------------

``hart_ctrl_i[h].rst_req`` holds the hart in reset, from the cycle after it is raised (it is
registered at the core boundary) to the cycle after it falls: its instructions in every stage
and its division are killed, its CSRs, register valid bits, run state and architectural pc (=
the registered ``boot_pc``, see above) are reset. ``quiesce_req`` stops issue and sleeps fetch
(the front end sends no new request for the hart from the cycle after it sees the request; the
one presented in that
cycle is answered in the next, and a miss leaves the refill to the instruction cache, whose
``ic_hart_idle`` the hart run controller adds); ``hart_status.quiesced`` is high when issue is
stopped (quiesce, reset, stop or debug halt), nothing of the hart is in RR to WB or owns the
divider, the front end neither presents a request of the hart nor has one in flight, and
``lsu_hart_idle_i[h]`` is high.
``running`` = out of reset, fetch enabled, not stopped or halted; ``halted`` = stopped by a
parity error or halted by debug. ``hart_sleep_o`` comes from a flop (the next state of WFI,
park, stop and halt) or the quiesce request, so the hart's debug and run state reach the
front end's fetch request through one gate. Restarting a hart (quiesce, reset, release) leaves the other
harts running; the hart run controller's page gives the sequence.

Debug (``dbg_req_i`` / ``dbg_rsp_o``): ``halt_req`` stops issue and reports halted once the
hart is drained. While the load-store unit holds an uncached access of the hart that its
re-issue has not yet taken (``lsu_unc_pend_i[h]``, the access performed or in flight for the
replayed instruction), the halt waits and the hart runs on, so that instruction retires before
the halt; a stopped or quiesced hart halts at once (it cannot re-issue). From the halt request
on (and while halting) ``lsu_unc_hold_o[h]`` keeps the load-store unit from starting a new
uncached access of the hart, so the wait ends and an access is never performed for an
instruction the debugger then skips (load-store unit page, "Uncached accesses"). A ``halt_req`` that is already high while the hart is held in reset blocks
its first issue after the release, so the hart halts before its first instruction with
``dpc`` = its boot pc (the register loader of the context transfer queue relies on this).

Abstract access (``reg_req``, the numbering of the debug module page; a CSR read has a read
multiplexer of its own in each hart's CSRs, so no path runs from the debug request into the WB
result): 0-31 the GPRs (x0 reads
zero, its write is ignored), 32 ``dpc`` (the pc of the next instruction), 33 ``dcsr``
(``xdebugver`` 15 in bits 31:28, ``stepie`` in bit 11, the cause of the last halt in bits 8:6,
2 trigger, 3 halt request, 4 step, 7 stopped by a register parity error, and the privilege in
bits 1:0; a write changes ``stepie`` only, which is reset with the core, not by a hart
reset), 34-48 mstatus, misa, mie,
mtvec, mscratch, mepc, mcause, mtval, mip, mcycle, mcycleh, minstret, minstreth, mhartid,
mcountinhibit (the CSR write rules apply: read-only CSRs ignore the write; mcountinhibit is not
implemented and reads zero), 49-63 read zero and ignore writes. A request is answered one cycle
later with a one-cycle ``reg_ack``, and only while halted (otherwise acknowledged with zero and
no effect). A request seen in the cycle of its own ``reg_ack`` is not taken again, so a
requester that presents the next word in the cycle after the acknowledge gets one access every
two cycles. A GPR read borrows the halted hart's read port A of both banks (the bank of the
register's bit 0 is selected), a GPR write the write port of its bank, a CSR write the hart's
CSR write port (a halted hart has nothing in WB); a CSR read uses the debug read port. An
abstract CSR write is registered first and takes effect in the cycle of its ``reg_ack`` (the
request port's timing then never reaches a CSR's next state); the next request is taken one
cycle later at the earliest, so it reads the written value.

``resume_req`` redirects the hart to its saved pc through redirect index 1 (in a cycle when WB
does not redirect) and, with ``step``, lets one instruction issue, blocks issue until that
instruction commits, traps or stops the hart (a register parity error), then halts again
(once drained). A stepped instruction that leaves the pipeline without any of these (killed in
its issue cycle, replayed by the load-store unit, retried) lets the next one issue, so each
step executes at most one instruction. Every step ends halted:

* a step onto an instruction that stops the hart halts it with ``dcsr.cause`` 7 and ``dpc`` =
  that instruction's pc (it did not commit);
* a step of a hart already stopped halts at once with cause 7 (nothing can issue); a stopped
  hart reports cause 7 at every halt, a resume leaves it neither halted nor running, and a
  halt request halts it again (from the run state, as for any hart);
* a halt request while the step's instruction has not issued (issue blocked by a quiesce, a
  park, a retry, or no fetched instruction) blocks the issue and halts the hart with cause 3;
  one that comes while the instruction is in flight halts the hart when it leaves; one that
  comes while the resume waits for its redirect is taken after the grant, before the first
  instruction issues.

Interrupts during a step follow ``dcsr.stepie``: with 0 the hart's interrupt take is masked
from the step's start (state ``DbgStep``) until it halts, so the stepped instruction executes
even with an interrupt pending and enabled; with 1 an interrupt is taken on it as usual, and
the hart halts before the handler's first instruction (``dpc`` = the handler address, ``mepc``
= the stepped instruction's pc, ``dcsr.cause`` 4). The mask is one gate on the CSR unit's
``irq_take``, from the debug state flops. A WFI stepped over commits and the hart halts
instead of sleeping.

Triggers (``trig_i[h]``, ``idscp_dbg_trig_t``, levels from the debug module): four per hart.

* Execute: ``exec_en[t]`` and the RR instruction's pc equal to ``addr[t]``; matched in RR from
  flops (four 32-bit compares, about 0.6 ns, in parallel with the register read).
* Load, store: ``load_en[t]`` (loads, LR, SC, AMOs) or ``store_en[t]`` (stores, SC, AMOs) and
  ``addr[t]`` within the bytes of the access: the word of the EX address and, for a halfword
  or byte, its lanes; matched in EX after the address add (about 1.1 ns plus 0.5 ns into the
  MEM exception field). An access that already has an exception, or is misaligned (it takes
  its misaligned exception), matches nothing; FENCE and FENCE.I access nothing.
* Action (``action_exc[t]``): 0 enters debug mode, 1 takes a breakpoint exception. A match
  with the enter-debug action wins over one with the exception action and over the exceptions
  found at fetch and decode. The matched instruction carries an exception record from its
  stage on, so it sends no load-store request, no redirect and no branch update and starts no
  division. In WB, enter-debug halts the hart before the instruction: no commit, no trace
  record, no redirect, the younger instructions are flushed, ``dpc`` = its pc, ``dcsr.cause``
  = 2; it wins over an interrupt, which stays pending. The exception action traps with mcause
  3 and mtval the pc (execute) or the access address (load, store), unless an interrupt is
  taken on the instruction instead.
* ``trig_hit_o[h][t]``: a one-cycle pulse, from a flop, the cycle after WB took the action of
  trigger *t* (the triggers of the action taken; none when an interrupt displaced a breakpoint).
* A trigger does not fire on the instruction a resume or step starts with, nor on the re-issue
  of a replayed instruction: the hart's skip flag is set by the resume and by every replay of
  the load-store unit, and taken by the first instruction that issues (the re-issue is the
  hart's next issue); a retry restores the skip its instruction carried. Resuming at a trigger
  therefore executes the instruction and makes progress, and a replayed instruction, checked
  at its first issue, is not trapped or halted after its access was performed (an uncached
  one).

Register-file error injection (``inj_i[h]``, ``idscp_err_inj_t``, register ``InjRegfile0`` +
*h* of the error management unit): while ``arm`` is high, the hart's next register write (x1
to x31, from WB, the divider or debug; of an LD, the word of the even register rd) stores its
33-bit word {parity, data} with bit ``bit_a`` inverted, and also ``bit_b`` when ``double_err`` (the same index twice inverts it
once); an index past 32 inverts nothing. ``inj_done_o[h]`` pulses, from a flop, in the cycle
after that write; until ``arm`` falls no further write is injected. The inverted word then
fails the parity check on its next read, and the hart stops as for a natural error (two data
bits inverted pass the parity check: that is the limit of word parity); a register not read
before the scrubber reaches it is reported by the scrubber first (see "Register-file
scrubber"). The predictor arrays
have no parity, so there is no ``InjBtb`` injection in the compute core.

Trace
-----

``trace_o`` with ``trace_hart_o``: one record per committed instruction or trap (a division's
record when its result is written), in program order per hart, combinational from WB.

Interfaces
----------

=====================  ======  ================================================================
port                   dir     meaning
=====================  ======  ================================================================
clk_i, rst_ni          in      clock, asynchronous active-low reset
hart_ctrl_i[h]         in      idscp_hart_ctrl_t from the hart run controller
hart_status_o[h]       out     idscp_hart_status_t
lsu_hart_idle_i[h]     in      the load-store unit holds nothing of the hart
lsu_unc_pend_i[h]      in      an uncached access of the hart awaits its re-issue (a halt waits)
lsu_unc_hold_o[h]      out     the hart halts: the load-store unit starts no uncached access
ic_* (core only)       in/out  instruction cache port of the front end, passed through
lsu_req_valid_o        out     load-store request from MEM, always accepted
lsu_req_o              out     lsu_req_t
lsu_rsp_valid_i        in      exactly one cycle after the request
lsu_rsp_i              in      lsu_rsp_t
lsu_wake_i[h]          in      a parked hart may issue again
irq_i[h]               in      idscp_irq_t (meip, mtip, msip, handover; ferr unused)
dbg_req_i[h]           in      idscp_dbg_req_t
dbg_rsp_o[h]           out     idscp_dbg_rsp_t
trig_i[h]              in      idscp_dbg_trig_t, trigger configuration (levels)
trig_hit_o[h][3:0]     out     one-cycle pulse per trigger whose action was taken, from a flop
inj_i[h]               in      idscp_err_inj_t, register-file injection (level)
inj_done_o[h]          out     one-cycle pulse after the injected write, from a flop
trace_o, trace_hart_o  out     retirement trace
err_o                  out     register parity error event of a read or of a scrubber, from
                               a register
fe_err_o[2:0]          out     core only: the front end's predictor parity events (ErrSrcBtb;
                               0 BTB, 1 pattern table, 2 return-address stacks), from flops
                               (compute front end page, "Error events")
fe_inj_i               in      core only: predictor injection (InjBtb), to the front end
fe_inj_done_o          out     core only: its one-cycle completion, from the front end's flop
=====================  ======  ================================================================

Pipeline only: ``fe_idle_i`` (no fetch of the hart in flight, from the core's decode); to the
front end ``fe_valid_i``, ``fe_insn_i``, ``fe_pop_o`` (at most one bit,
combinational from the heads), ``redirect_o[1:0]`` (index 0 from EX, index 1 from WB; for one
hart in one cycle index 1 wins, and the pipeline then drops the index 0 instruction itself),
``bp_update_o`` (every resolved control transfer, and a non-control-transfer instruction that
was predicted taken, with ``mispredict``; ``is_call`` and ``is_ret`` follow the return-address
stack hints of the RISC-V unprivileged specification, as the front end's predecode does: a JAL
or JALR writing x1 (ra) or x5 (t0) is a call, a JALR through x1 or x5 is a return unless it
writes that same register, and a JALR from one of them into the other is both),
``hart_sleep_o`` (WFI, stopped, halted or quiescing; not parked, which holds issue only).

Verification so far
-------------------

What ran:

* Verilator 5.052 ``--lint-only -Wall`` of ``idscp_cmp_core`` in both configurations: no
  warning from these files. slang: clean. Yosys ``read_slang``, ``hierarchy -check``, ``proc``,
  ``check -assert`` of ``idscp_cmp_core`` in both configurations: passes. Verible format: the
  files are unchanged by ``verible-verilog-format`` with the project flags.
* The committed cmp_core and top testbenches (``python3 dv/run_tests.py --tb cmp_core --tb top``,
  both configurations), after the EX redirect was moved onto the early kill, the call and return
  classification was aligned with the hints table and the single step was made to wait for a commit
  or trap: all pass. The cmp_core tests (``dv/tb/cmp_core``, written separately from this page
  together with the reference model) run every hart of the configuration with behavioural models of
  the instruction cache and the load-store unit at its ports and compare every retirement with the
  reference model, and hart 0's commit stream with QEMU's for the lines marked ``qemu``: the
  directed ISA programs (``cmp_alu``, ``cmp_shift``, ``cmp_branch``, ``cmp_jump``, ``cmp_mul``,
  ``cmp_rvc``, ``cmp_csr``, ``cmp_trap``, ``cmp_ldst``, ``cmp_illegal``, ``cmp_amo``,
  ``cmp_hazard``, ``cmp_branchy``, ``cmp_divflush``), three random instruction streams
  (``cmp_rand_1`` to ``cmp_rand_3``), table-driven CRC32 (``cmp_crc32``), interrupts through WFI
  (``cmp_irq``), register parity injection (``cmp_rf_parity``: the hart stops, the others finish),
  misaligned accesses (``cmp_misaligned``), and random instruction-cache misses and load-store
  replays with delayed wakes (the ``_stress`` lines).
* The IPC figures on CRC32 from the caches are measured by ``make bench`` at the top level
  (``top_bench_ipc1``, ``top_bench_ipc4``); see the test plan's benchmark results.
* New assertions: the early EX kill implies the full one, and a redirect index 0 whose
  instruction is killed comes with a redirect index 1 of the same hart; the single step
  issues nothing while its instruction is in flight.

Zilsd, back-to-back memory operations, the response-flush yield and the timing changes
(``IDSCP_NPROC=2 python3 dv/run_tests.py --tb cmp_core --jobs 2``, both configurations; the
core testbench's load-store model serves 8-byte requests and discards a hart's request in the
cycle of a replay, fault or FENCE.I response to that hart, as the load-store unit page
specifies):

* Every earlier cmp_core line passes on the new pipeline (107 of 111 lines pass; the four that
  fail are the ``cmp_zl_pair`` lines below). ``cmp_illegal`` now expects an odd rd of LD and
  an odd rs2 of SD to be illegal on a compute hart, where funct3 = 3 is otherwise Zilsd.
* ``cmp_zl_b2b`` (all harts, with port stalls, misses and replays in the ``_stress`` line, and
  a hart alone): back-to-back loads and stores, a load right behind a store to the same word,
  and a store, an AMO or a load right behind an access fault, a FENCE.I, a device-window load
  that replays and a misaligned load; the younger operation must have no effect (the trap
  handler resumes past it) or take effect once. Passes, compared with the reference model.
* ``cmp_zl_b2b_time`` (a hart alone, no stalls, misses or replays): 32 back-to-back stores and
  32 loads each take under 48 cycles by mcycle. It fails on the design with the ordering rule
  (checked on a copy of the previous commit: check 1 fails) and passes now.
* ``cmp_zl_pair`` and ``cmp_zl_pair_one_hart``: LD and SD pairs, consumers of either register
  right behind an LD, rs2 + 1 of an SD forwarded from EX or held behind a load, SD of x0 and
  LD into x0, misaligned pairs, odd registers, an LD that faults. The program's own checks
  pass on a copy of the testbench without the model comparison; with it they fail, because
  the reference model does not implement LD and SD yet (known-issues list).
* Assertions: the issue select pops a hart whose WB instruction sent a request only when no
  other hart is ready by the early terms; a request is sent past a flush of its hart only when
  the flush comes from the response to its older memory operation; a response comes one cycle
  after every request; a pair write is to an even register; ``hart_sleep_o`` equals the state
  it is registered from.
* On copies of the design: a CSR read of minstret without the pending count fails
  ``cmp_counters`` and ``cmp_csr``; an issue select without the yield fails the ``PopYields``
  assertion in ``cmp_rand_1_stress``.
* Top level (``--tb top --test top_crc4``, both configurations; ``--tb top --test bench``):
  pass; ``crc32_ipc_1hart`` 0.712 and ``crc32_ipc_4hart`` 1.000 (unchanged),
  ``stream_bytes_per_cycle`` 2.054. The load-store unit of this commit does not discard a
  request after a replay or fault yet (known-issues list), so these runs do not show the
  contract end to end.
* Not run: parity injection into the odd bank or into rs2 + 1 of an SD, formal proofs.

Boot-pc register and fences without an address (2026-12-20; ``python3 dv/run_tests.py`` with
``--tb cmp_core`` and ``--tb top``): ``cmp_fence_rs1`` (both configurations) and
``cmp_fence_rs1_stress`` (server-main), FENCE and FENCE.I with x9 = 0x1234_5677 in rs1 (and in
rd) between stores and loads, compared with the reference model, pass, and failed on the
assertion ``LsuReqAligned`` before the decode zeroed their address; ``cmp_fencei``,
``cmp_restart``, ``cmp_mh``, ``cmp_ldst`` and ``cmp_rand`` lines pass; at the top level
``top_rst_pc`` (the start pc after each kind of release, the hart run controller page) and
every other line of ``tests_restart.list`` but the known failure ``top_rst_refill``,
``top_hart_ctl``, ``top_dbg`` and ``top_demo`` pass in both configurations.

Restart, debug, triggers and injection (``dv/tb/cmp_core``, both configurations, all pass;
expected values from the reference model or from this page and the debug module page):

* ``cmp_restart``, ``cmp_restart_stress``: the last hart is quiesced and restarted three times
  (the third time from a debug halt, which the reset ends) while the others run (the stress line with port stalls, cache misses and load-store replays):
  ``QUIESCED`` within 64 cycles, no retirement and no fetch of the hart for 100 cycles while
  quiesced, the other harts retiring meanwhile, and every hart's commit stream equal to the
  model's (the restarted hart's from a model reset at the boot pc).
* ``cmp_dbg``: hart 0 leaves reset with ``halt_req`` high and halts before its first
  instruction; abstract reads of the pc, ``dcsr`` (cause 3), x1 to x31 (zero), mhartid, misa
  and mstatus; writes of x1 to x31, x0 (ignored), the pc and mscratch at two cycles a word;
  the resume, whose first commit shows the written s6; a halt in the middle of the loop with
  every GPR, the pc and seven CSRs read back equal to the model; three single steps that
  retire one instruction each (``dcsr`` cause 4).
* ``cmp_trig``: on hart 0, execute, load and store triggers, each with both actions, on
  different trigger indices, the addresses taken from the checked commit stream: the debug
  halt before the matching instruction (the model's next instruction matches, ``dpc`` = the
  model's pc, ``dcsr`` cause 2, the store not performed, one ``trig_hit`` pulse with the
  trigger's bit), progress on resuming at the trigger, and breakpoint traps with mcause 3 and
  mtval as specified, one pulse each. The match prediction is written from the page over the
  model's state.
* ``cmp_rf_inject``: hart 0 armed with data bit 5: the next write stores the inverted word,
  ``inj_done`` pulses once in the next cycle, hart 0 stops with an ``ErrSrcRegfile`` event
  naming that register; hart 1 armed with bit 40 stores its word unchanged, gets its pulse and
  finishes; the other harts finish.

Directed tests of the pipeline's review fixes (``dv/tb/cmp_core``, both configurations, each
failing on the design before its fix, expected values from the reference model, this page or
the privileged specification):

* ``cmp_divfair``: hart 0 runs 48 back-to-back divisions, hart 1 one division, timed with
  mcycle, which must take under 400 cycles; harts 2 and 3 keep the issue arbiter moving
  (server-main; bringup-min has two harts and did not show the starvation).
* ``cmp_rf_parity_one_hart``: a hart alone, the branch right behind the reader of the upset
  register; the testbench checks that no EX redirect or branch update of the hart happens in
  the three cycles before its error event.
* ``cmp_counters``: writes of either half of minstret next to a carry, read back.
* Every cmp_core test: no hart is popped in the cycle of its own EX redirect.
* ``cmp_rf_parity_both``: x10 and x14, the two sources of one instruction: two events, x14
  then x10. The second copy of the valid bits has no committed test: a testbench write of one
  valid bit was seen to change the register of another hart in Verilator, so that injection is
  not used.
* ``cmp_hazard``, ``cmp_branch`` and ``cmp_divflush`` now hold branches whose rs2 is a late
  result right behind its producer, and divisions started and then killed by an ECALL whose
  handler changes the divisor; the ``_one_hart`` lines run them on a hart alone, where the
  timing of those hazards arises. On copies of the design with a scoreboard that ignores rs2
  of a branch, or a divider that ignores kill (and assertions off), those tests fail on
  results.

No committed test exercises FENCE.I over modified code, a trigger on an AMO or SC, or the
debug module driving the hart (the debug module's own tests model the hart).

Issue fields and the pipeline split (``IDSCP_NPROC=2 python3 dv/run_tests.py --tb frontend --tb
cmp_core --jobs 2``, both configurations, on the commit that added them, before the front end's
registered redirect ends): 154 lines pass; ``cmp_mispred4`` (server-main) fails as before, with
the same 19 overlap cycles (known-issues list); in three lines (``cmp_crc32_one_hart`` and
``cmp_hazard_no_replay`` in bringup-min, ``cmp_mh_1_stress`` in server-main) the design's run
passed its model comparison but QEMU produced no trace within the comparison's 20 s time-out on
a machine at load average 80 to 95, so those three count as failed; they passed on the commit
before. The new ``IssueFieldsMatch`` assertion (stored issue fields equal to the full decode of
every valid head) held in every line. Yosys (``read_slang``, ``hierarchy -check``, ``proc``,
``check -assert``, no latch) of ``idscp_cmp_core`` in server-main passes on the final RTL.

Register-file scrubber (this page, "Register-file scrubber"):

* ``IDSCP_NPROC=2 python3 dv/run_tests.py --tb cmp_core --jobs 2`` (both configurations): 156
  passed, 0 failed. Every line now checks each scrubber event against the upsets its test
  made (format, once per upset, never a stop); the lines without an upset had no scrubber
  event, although their programs write registers in cycles in which the sweep reads them.
  ``cmp_rf_scrub`` (both configurations): the
  events came 9, 17, 9 and 14 cycles (server-main) and 15, 17, 7 and 11 cycles (bringup-min)
  after the upsets of hart 0's s8, the valid copy of s9, s8 after its write, and hart 1's
  injected t6, against the bound of 18 counted from the testbench's flip; no second event, no
  stop. In the nine earlier upset tests per configuration (``cmp_rf_parity``, ``_both``,
  ``cmp_rf_inject``, ``cmp_rf_store``, ``_branch``, ``_jalr``, ``_div``, ``cmp_rf_valid``,
  ``_valid2``) the scrubber reported an upset register, beside the read's stop, in 12 of the
  18 lines (one event each, two in ``cmp_rf_parity_both`` bringup-min), and reported x10 of
  ``cmp_rf_fwd`` once (server-main) and three times (bringup-min). On scratch copies of the
  design (not in the product), ``cmp_rf_scrub`` fails in both configurations when a failure
  no longer sets its reported bit ("second scrubber event for one upset of hart 0 x24") and
  when a write no longer clears it ("no scrubber event for hart 0 x24 within 18 cycles").
* SEU sample (``--tb seu``): 14 passed, 0 failed, with ``top_seu_arr_regfile1`` (hart 1's x1
  data bit 20, logged 9 cycles after the flip) and the new ``top_seu_arr_regfile0_valid``
  (the second valid copy of hart 0's x7, logged 2 cycles after it), both without a stop.
  The array-only SEU campaign (test plan, "SEU campaign", seed 7, 60 runs): every upset logged,
  rewritten or dead; the register-file upset that stayed latent before is now logged by the
  scrubber 14 cycles after the flip.
* ``IDSCP_NPROC=2 python3 dv/run_tests.py --tb top --test top_err_rf --jobs 2`` (both
  configurations): passes; in 4 of its 6 hart stops the scrubber had also reported the
  injected register between its write and the stopping read (two records), as the test now
  allows. No other top-level test injects into a register file; the other top-level tests
  were not rerun.
* Verilator ``--lint-only -Wall`` and slang of ``idscp_top`` in both configurations: clean;
  ``make elab``: passes; Verible format: unchanged.
* Not run: synthesis of the new logic, formal proofs of the hand-over.

Not done: formal proofs, coverage, layout. Synthesis timing of the core alone: the
``idscp_cmp_core`` row of the synthesis page (``make synth UNIT=idscp_cmp_core``).

Limitations
-----------

* The load-use gap is two issue slots (the response is kept out of the ALU path).
* aq/rl are left to the load-store unit's per-hart ordering.
* No user-level counters, no mcounteren, no PMP; misa is read-only.
* A halt drains the hart; ``dcsr`` has only ``stepie`` writable (no ``step`` or ``ebreakm``
  bits: the debug module's ``STEP`` register selects a step, and EBREAK always traps).
* A misaligned access matches no load or store trigger (it takes the misaligned exception,
  which the privileged specification ranks below a breakpoint).
* A halt request already high at reset release is also covered by the fetch latency: the
  fetch buffer is empty when the hart leaves reset, so removing the issue block alone would
  not be seen by a test.
* Under a continuous interrupt storm a hart may make no progress (every instruction that
  reaches WB takes the next interrupt), as on any core whose handler is slower than the rate.
