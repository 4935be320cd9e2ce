Compute front end
=================

The compute front end (``idscp_cmp_frontend``) fetches for the ``Cfg.NumHarts`` (1 to 4)
harts of the compute core. It selects one hart per cycle, reads an 8-byte fetch word from the
instruction cache, predicts branches with a gshare predictor, a branch target buffer (BTB) and
a return-address stack (RAS) per hart, aligns and expands compressed instructions, and keeps a
two-entry fetch buffer of aligned instructions per hart whose heads the pipeline issues from.
The compute core is the fast core of the full/partial heterogeneous protection scheme of *A
RISC-V Fault-Tolerant Soft-Processor Based on Full/Partial Heterogeneous Dual-Core Protection*
(section III.C, "HP-core"), where interleaved hardware threads hide branch hazards; the
predictor lets a hart that runs alone keep the pipeline busy as well.

Files: ``rtl/cmp/frontend.f`` lists them in dependency order.

===============================  ==============================================================
module                           function
===============================  ==============================================================
``idscp_cmp_frontend_pkg``       fetch-word queue entry and predecode types
``idscp_cmp_frontend``           thread select, fetch request registers and response stage,
                                 per-hart fetch pc, miss wait, kill of in-flight fetches, the
                                 commit stages of the branch updates
``idscp_cmp_fe_bpred``           gshare counters, BTB, per-hart speculative and committed
                                 global histories, their parity checks and events, and the
                                 injection into every predictor array
``idscp_cmp_fe_ras``             one hart's speculative, resolved and committed
                                 return-address stacks with their parity checks
``idscp_cmp_fe_ras_err``         the return stacks' parity events of all harts onto one
                                 event output
``idscp_cmp_fe_aligner``         one hart's fetch-word queue, aligner, predecode, prediction
                                 decision, issue-field decode and fetch buffer
``idscp_cmp_fe_predecode``       control-transfer decode of one 16- or 32-bit instruction
``idscp_cmp_fe_rvc_expand``      RV32C to 32-bit expander
===============================  ==============================================================

Parameters
----------

``Cfg`` (``idscp_cfg_pkg::idscp_cfg_t``, default ``ServerMain``). Fields used, checked at
elaboration: ``NumHarts`` 1 to 4; ``GshareEntries`` a power of two, 16 to 512 (the history is
``log2(GshareEntries)`` bits, at most ``idscp_cmp_pkg::GhrW``); ``BtbEntries`` a power of two,
4 or more; ``RasEntries`` 1 or more; ``FetchBufEntries`` 2.

Ports
-----

=====================  =====  ========================  =========================================
port                   dir    type                      description
=====================  =====  ========================  =========================================
**clock and reset**
``clk_i``              in     logic                     ``clk_core``
``rst_ni``             in     logic                     asynchronous active-low reset
**hart control**
``hart_rst_i``         in     [NumHarts]                hart held in reset: its fetch state is
                                                        dropped, pc <= ``hart_boot_pc_i``
``hart_boot_pc_i``     in     [NumHarts][32]            pc taken while in reset; from the
                                                        compute core's boundary register,
                                                        paired with ``hart_rst_i``
``hart_fetch_en_i``    in     [NumHarts]                fetch gate; fetch starts the cycle
                                                        after it rises and stops the cycle
                                                        after it falls
``hart_sleep_i``       in     [NumHarts]                WFI, stopped, halted or quiescing (not
                                                        parked): no new request for the hart
                                                        from the next cycle on
``hart_fencei_i``      in     [NumHarts]                the hart sends a FENCE.I to the
                                                        load-store unit (MEM stage): its BTB
                                                        entries are invalidated in the next
                                                        cycle
**instruction cache**
``ic_req_valid_o``     out    logic                     fetch request, from a flop
``ic_req_ready_i``     in     logic                     request accepted when both are high
``ic_req_o``           out    ``ic_req_t``              8-byte aligned address and hart, from
                                                        flops
``ic_rsp_valid_i``     in     logic                     response, exactly one cycle after
                                                        acceptance
``ic_rsp_i``           in     ``ic_rsp_t``              hit, fetch word, err
``ic_wake_i``          in     [NumHarts]                the hart may retry after a ``hit = 0``
**fetch buffers**
``fe_valid_o``         out    [NumHarts]                head valid
``fe_insn_o``          out    ``fe_insn_t`` [NumHarts]  head instruction, from flops
``fe_pop_i``           in     [NumHarts]                pop the head (only when valid)
**redirects**
``redirect_i``         in     ``redirect_t`` [2]        0: execute, 1: writeback (wins for one
                                                        hart in one cycle)
``bp_update_i``        in     ``bp_update_t``           resolved control transfer from execute
**errors**
``err_o``              out    ``idscp_err_event_t``     predictor parity events, from flops: 0
                              ``[3]``                   BTB, 1 pattern table, 2 return-address
                                                        stacks (see "Error events")
``inj_i``              in     ``idscp_err_inj_t``       ``INJ_CTRL[13]`` (``InjBtb``) of the
                                                        error management unit
``inj_done_o``         out    logic                     one-cycle pulse, from a flop, one cycle
                                                        after the write that took the injection
=====================  =====  ========================  =========================================

Request rules: the front end may change or withdraw a request that is not accepted (the
cache does not need it held). ``ic_req_valid_o`` and ``ic_req_o`` come straight from the
request registers, so no input of the front end reaches the cache's request in the same
cycle. ``fe_insn_o[h]`` is stable while ``fe_valid_o[h]`` is high and
not popped, unless hart *h* is redirected or reset.

Pipeline
--------

=====  ===========================================================================================
stage  what it holds and does
=====  ===========================================================================================
IF0    The request registers (valid, hart, fetch word address, entry parcel) go to the cache,
       which indexes its RAMs in this cycle. They were loaded at the end of the previous cycle
       by the thread select (see "Thread select"), with the chosen hart's next fetch pc, so a
       hart alone still requests back to back. Registers ``if1_valid/hart/pc/kill``.
IF1    The cache answers (tag compare, way select). In parallel the predictor reads the BTB
       (flop array, compare of hart and pc tag) and one gshare row indexed by the fetch pc
       xor the hart's speculative history. When the BTB entry lies on the fetched path (at
       or after the parcel where the path enters the word), is not in parcel 3, and is a jump
       or a conditional branch whose counter says taken, the hart's next fetch address
       becomes the BTB target at the end of this cycle (early redirect; a request of the same
       hart in this cycle is discarded). The fetch word, ``err`` and the prediction of the
       word (BTB hit, slot, target, direction, early redirect, history used) are written into
       the hart's three-entry fetch-word queue at the end of the cycle.
IF2    Aligner of each hart, from registered state only: it takes the next instruction from
       the queue head (or the kept low half of a straddling instruction), predecodes it,
       applies the registered prediction and the RAS top, expands a compressed instruction,
       decodes its issue fields and pushes the result into the fetch buffer. At the parcel of an early redirect, a
       matching prediction (taken, same target) only ends the word; a differing one (a return
       predicted from the RAS, a BTB hit on an instruction that is not a control transfer) or
       an instruction that covers that parcel without starting there redirects fetch to the
       right pc and drops the younger words (queue and in-flight fetch). Any other
       predicted-taken instruction (a return, a branch in parcel 3) does the same.
IS     The pipeline reads the fetch buffer heads (flops).
=====  ===========================================================================================

Longest logic per stage (slow corner, 2.5 ns): IF0: none, the request leaves flops. The choice
for the next cycle is made in IF1 and IF2 time: each hart's next queue count, wait and stop
(from the cache's late hit and the aligner's flush decision), the round-robin pick over four
harts (0.4 ns) and the 4:1 select of the chosen hart's next fetch pc (0.3 ns) into the request
registers; a redirect input reaches them only through the port select of the redirect pc and
the last 2:1 select of the request address (about 0.4 ns after the redirect; see "Redirects,
misses, wakes and errors" for where else the redirect ends). IF1: BTB 32:1 read select and a 24-bit tag
compare (0.8 ns), the 4:1 counter select of the gshare row (0.2 ns), the early-redirect decision
(0.2 ns) into the fetch pc select (0.3 ns), where the cache's late hit/miss selects the
missed-word rewind with priority; the cache response enters the queue registers after a 2:1
enable mux only. The parity checks add one input to the hit and direction ANDs: each BTB
entry's parity tree (62 or 64 bits) and each row's (nine bits) work from the arrays' flops in
parallel with the index decode, and their outputs pass the same selects as the fields (a tree
after the select would add its levels behind the 32:1 select instead). Measured on the
synthesized front end (server-main, slow corner, synthesis page "Compute front end"): the
longest path from a BTB entry runs through its tree (seven XOR levels, 0.39 ns), the 32:1
select, the hit and the early-redirect decision into the request address, 1.11 ns (slack
+1.38 ns); from a pattern-table row into the request address 1.05 ns. IF2: 5:1
halfword select (0.3 ns), predecode (0.3 ns), taken decision and
target select (0.4 ns) and the early-target compare (31 bits, 0.4 ns, in parallel) into the
fetch pc; in parallel the 31-bit next-pc increment (0.7 ns), and the compressed expander (0.6 ns)
followed by the issue-field decode (opcode, funct3 and the illegal-encoding terms that clear the
use flags, about 0.5 ns) into the fetch buffer: about 1.4 ns, estimated. The return stack's
usable-top bit (not empty, top entry's parity good: four 32-bit parity trees of five levels
from the entries' flops and the 4:1 pointer select) is ready in about 0.45 ns, before the
predecode names a return (0.6 ns); measured, the longest path from a speculative stack entry
(its tree, the pointer select, the return's prediction) ends at the request parcel after
1.12 ns (slack +1.37 ns). A restore's check (the source stack's parity trees from flops, the
cut of the count over four entries) starts at the registered restore flags and ends at the
stacks' registers; the longest path from a resolved or committed entry ends at the event
register after 1.02 ns. A pushed entry's parity bit is a tree behind the next-pc increment
(about 1.0 ns) and ends at the stack's entry register.

Latencies: a redirect in cycle *t* makes the first instruction at the new pc valid at the fetch
buffer head in *t* + 4 (request *t* + 1, response *t* + 2, aligned *t* + 3) when the cache hits
and the instruction lies in one fetch word (one more cycle and one more fetch for a 32-bit
instruction in parcel 3). An early redirect in IF1 (cycle *r*) requests the target in *r* + 1,
so the target word is queued two cycles after the branch word; a hart that runs alone loses no
issue slot on a predicted-taken branch when the aligner is at least one word behind fetch (loops
of four or more 32-bit instructions). A taken prediction made only in IF2 (returns, branches in
parcel 3, corrections) costs two slots: the target is at the head four cycles after the
redirecting instruction was aligned.

Thread select
-------------

The request of cycle *t* + 1 is chosen in cycle *t* and registered. A hart can fetch in
*t* + 1 when, in cycle *t*, it is not in reset, ``hart_fetch_en`` is high and it is not
sleeping, and, after cycle *t*, it is not waiting for a wake, it has not delivered a fetch
error since its last redirect, and its fetch-word queue entries plus its in-flight fetch (the
request accepted in *t*) are fewer than three. A round-robin pick among those harts, whose
priority moves past the hart accepted in *t*, names the hart; its fetch pc after cycle *t*
is the address. The queue count, wait and stop used here leave out the redirects of cycle
*t*, so the redirect inputs do not reach the pick; instead a hart redirected in cycle *t*
(port 1 first when both ports redirect different harts) that is not in reset, is enabled and
is not sleeping takes the request of *t* + 1 itself, to its redirect pc: after a redirect the
hart always has room. So reset, fetch enable and sleep take effect on the request one cycle
after they change (a request of a hart can still be presented in its first cycle of sleep or
reset; a response of a hart in reset is dropped), a redirect costs no extra cycle, and a hart
alone fetches back to back until its queue is full. Each accepted request advances the
hart's fetch pc by 8; a redirect, an IF2 flush, a miss (back to the missed word) and an early
redirect replace it, in that priority. The hart also keeps the parcel where its path enters
the next fetch word (non-zero only after a jump into the middle of a word).

Fetch-word queue, aligner and fetch buffer
------------------------------------------

Each hart has a three-entry queue of fetch words (flops, every entry visible; a pop moves
the entries towards the head), an aligner and a ``FetchBufEntries``-entry fetch buffer
(``idscp_fifo_sync``) of ``fe_insn_t``. The thread select keeps at most three words of a hart
queued or in flight, so a hart alone has the word behind the head queued when the aligner
needs it. The aligner produces at most one instruction per cycle per hart, when the fetch
buffer is not full. The aligner pc points to the next instruction; its bits 2:1 give the
halfword in the queue head. A 16-bit instruction uses one halfword, a 32-bit one two. A
32-bit instruction that starts in halfword 3 takes halfword 0 of the queue's second entry in
the same cycle; only when that word is not queued yet (or carries ``err``) does it move its
low half to the leftover register (one cycle without output) and complete with halfword 0 of
the next word. A queue entry is released when its last halfword is used.

A fetch word with ``err`` produces one instruction with ``fetch_err`` set: ``pc`` is the
aligner pc and ``fetch_tval`` is the pc, or pc + 2 when the low half came from the previous
word. The hart then stops fetching and aligning until it is redirected (the pipeline traps on
that instruction).

Issue fields. Beside the instruction, every fetch buffer entry holds ``fe_insn_t.iss``
(``fe_issue_dec_t``, in ``idscp_cmp_pkg``): what the pipeline's issue select and scoreboard need
of the instruction, decoded from the expanded instruction as it is pushed, so that the issue
select reads only flops (compute pipeline page, "Issue select"). No cycle is added between the
fetch buffer push and the head.

=============  ================================================================================
field          meaning
=============  ================================================================================
``rs1_used``   rs1 is a source
``rs2_used``   rs2 is a source
``rs3_used``   rs2 + 1 is a source (Zilsd SD with rs2 other than x0)
``rs1``        register fields of the 32-bit encoding (of the expanded form for RV32C)
``rs2``
``rd_we``      writes rd, which is not x0
``rd``
``pair``       Zilsd LD or SD; with ``rd_we`` an LD writes rd and rd + 1
``late``       ``rd_we`` and a result that is not forwarded from RR or EX: load (LD included),
               LR, SC, AMO, multiply, CSR read
``is_lsu``     sent to the load-store unit: load, store, LR, SC, AMO, FENCE, FENCE.I
``is_mul``     MUL, MULH, MULHSU, MULHU
``is_div``     DIV, DIVU, REM, REMU
``is_ctrl``    conditional branch, JAL or JALR (compressed forms included)
``is_system``  CSR instruction, ECALL, EBREAK, MRET or WFI
=============  ================================================================================

The fields are outputs of the pipeline's own decoder (``idscp_cmp_decode``, instantiated in the
aligner, of which only these outputs are kept), so they agree with the pipeline's full decode by
construction, and the issue select asserts that they equal the full decode of every valid head.
An illegal encoding (the all-zero expansion of a reserved compressed instruction included) has
no use flags and no class bits, as the decoder gives it; a fetch-error entry has all fields zero.
``rtl/cmp/frontend.f`` therefore lists the pipeline's package and decoder before the front end.

The compressed expander maps each RV32C instruction to its 32-bit form. Reserved and
illegal encodings (all-zero, C.ADDI4SPN with zero immediate, C.LWSP with rd = 0, C.JR with
rs1 = 0, C.ADDI16SP and C.LUI with zero immediate, shifts with shamt[5] set, the RV64 and
floating-point encodings, and the unallocated quadrant-1 and quadrant-2 codes) expand to the
all-zero instruction, which the pipeline decodes as illegal; ``insn_raw`` keeps the 16 bits
(upper half zero) and ``is_rvc`` is set. HINT encodings expand to their base instruction.

Branch prediction
-----------------

gshare
  ``GshareEntries`` 2-bit saturating counters in flops, reset to weakly not-taken (01). The
  counter of a branch at pc *p* with history *g* is ``(p[H:1]) xor g`` with ``H = log2
  (GshareEntries)``. The read in IF1 takes the row of four counters of the 8-byte word
  (``p[H:3] xor g[H-1:2]``) and selects the counter of the BTB hit slot (``slot xor g[1:0]``).
  The update uses ``bp_update_i`` registered once: every conditional branch moves its counter
  towards the outcome.

Global history
  Per hart, ``H`` bits in flops, newest outcome in bit 0. The aligner shifts in the predicted
  direction of every conditional branch it passes (not taken when the BTB has no entry for
  it). The history recorded in ``fe_insn_t.ghr`` (zero-extended to ``GhrW``) is the one the
  counter was read with: the hart's history when the fetch word was read in IF1. It can lag
  the exact history by the conditional branches in older words still in the queue; the update
  indexes with the recorded value, so read and update always address the same counter. On a
  mispredict (``bp_update_i.mispredict``) the history is restored, in the next cycle, to the
  recorded value with the real outcome shifted in (for a conditional branch) or to the
  recorded value (for a jump), unless a writeback redirect for the same hart came in the same
  cycle. A second history per hart, the committed history, shifts in the outcome of every
  conditional branch that has left writeback (see "Commit of branch updates"); in the cycle
  after a writeback redirect (redirect index 1: trap, interrupt, replay, FENCE.I, MRET, CSR
  write, WFI, debug resume) the speculative history is loaded from it, so the branches of the
  flushed instructions leave no trace. Hart reset clears both.

BTB
  ``BtbEntries`` entries in flops, direct mapped, one entry per 8-byte fetch word. Index:
  ``pc[3 +: log2(BtbEntries)]`` xor the hart in the top index bits, so that harts running the
  same code use different entries; the entry holds a valid bit, the hart, the remaining pc
  bits as tag, the halfword slot of the branch and the 31-bit target. It is written from the
  registered ``bp_update_i`` for every taken conditional branch and jump that is not a
  return, with a bit that says whether it is a conditional branch. A word with two branches
  keeps the last written one. Reset clears the valid bits. Every entry of hart *h* is
  invalidated (its stored hart compared in each entry, in parallel) in every cycle that *h* is
  held in reset and in the cycle after ``hart_fencei_i[h]``, and a write for *h* in such a
  cycle is dropped; so after a hart reset or a FENCE.I the hart predicts from no entry written
  before it. The FENCE.I request is in MEM at least one cycle before its writeback redirect, so
  the invalidation is done before the hart fetches behind it.

Prediction
  In IF1, the early redirect described under "Pipeline". In IF2: a conditional branch is predicted
  taken when the BTB hit is for its slot and the counter's upper bit is set; JAL, C.J, C.JAL and
  indirect jumps are taken when the BTB hit is for their slot; a return (JALR or C.JR/C.JALR with
  rs1 = x1 or x5, and rd neither x1 nor x5 or rd different from rs1) is predicted taken to the RAS
  top when the stack is not empty and its top entry passes its parity check, else as an
  indirect jump. A BTB hit on an instruction that is
  not a control transfer is ignored. A predicted-taken instruction carries ``pred_taken = 1`` and
  ``pred_target``; otherwise ``pred_target`` is the next sequential pc.

Return-address stack
  Per hart, ``RasEntries`` entries in a circular stack (a push on a full stack overwrites the
  oldest entry; a pop of an empty stack leaves it empty). Calls (JAL, JALR, C.JAL, C.JALR with
  rd = x1 or x5) push pc + 2/4; returns pop; a JALR that is both pops then pushes. Restore
  policy: a second stack per hart, the resolved stack, is updated from the registered
  ``bp_update_i`` (``is_call``/``is_ret``) by instructions resolved in execute; a third, the
  committed stack, by the calls and returns that have left writeback (see "Commit of branch
  updates"). In the cycle after an execute redirect (index 0) of the hart the speculative
  stack is copied from the resolved stack (every older instruction has passed execute, no
  younger one has); in the cycle after a writeback redirect (index 1) both the speculative and
  the resolved stacks are copied from the committed stack, so a flushed call or return leaves
  no trace. Hart reset empties all three. Every entry carries a parity bit, checked at a pop
  and at a restore (see "Error events").

Commit of branch updates
  The return-stack and history parts of a registered update (its instruction in MEM in cycle
  *k* + 1) pass two more registers: in *k* + 2 the instruction is in WB, and at the end of
  *k* + 3 the update reaches the committed stack and history. A writeback redirect of the
  update's hart in *k* + 1 (an older instruction traps or replays) or *k* + 2 (the
  instruction itself takes a trap or an interrupt) drops it, and so does a reset of the hart.
  The committed copy loaded in the cycle after a writeback redirect in *t* holds exactly the
  instructions that left WB before *t*. A WB flush without a redirect (a debug halt by a
  trigger, a register parity stop) is not seen by the front end: the update of the one
  younger instruction then in MEM still reaches the committed state.

Redirects, misses, wakes and errors
-----------------------------------

Redirect (either port) of hart *h* in cycle *t*: its fetch-word queue, leftover half, stop and
wait state are dropped in that cycle, its in-flight fetch (request accepted in *t* - 1 or *t*)
is discarded when it returns, and its fetch pc takes the redirect pc so that it may request
again in *t* + 1. Its fetch buffer is emptied at the end of *t* + 1 and its head is hidden
(``fe_valid_o[h]`` low) during *t* + 1; its aligner pc takes the redirect pc at the end of
*t* + 1. Both come from a register of the flush and its pc: in *t* + 1 the hart's queue and
leftover half are empty and its in-flight fetch is discarded, so the aligner has nothing to
align (asserted), and the first word of the new pc reaches the queue at the end of *t* + 2
at the earliest; the redirect latency is unchanged. Port 1 wins over port 0 for the same hart.
Other harts are untouched. A hart held in reset is treated as redirected to its boot pc every
cycle.

Timing of the redirect inputs. The redirect index 0 comes from the EX branch compare late in
the cycle, so the front end's decisions are made so that it ends at a few flops or at the last
select: the queue entries load without it (only their three valid bits are cleared), the
fetch buffer and the aligner pc take the registered flush, the return-stack push and pop of
the cycle are not gated by it (the speculative stack is restored or emptied in the next cycle
anyway, and the aligner is then idle), the response's miss and early-redirect terms and the
kill of the cycle's request leave it out where the flush wins anyway (it enters the kill's
last OR), and it reaches the request registers and the fetch pc only at their last 2:1
select. It still reaches, directly: the kill flag of the cycle's request, the queue valid,
leftover, stop and wait flops, the fetch pc select, the request registers, the history shift
enable (the global history is restored only after a mispredict update, so a shift in the
redirect cycle is still gated by it) and the restore flags of the next cycle. None of these
costs a mispredict cycle.

``hit = 0``: the hart enters "wait for wake", its fetch pc returns to the missed word, and the
request it may have sent in the same cycle is discarded when it returns. ``ic_wake_i[h]``
ends the wait; a wake while not waiting is ignored. A wake in the cycle of a ``hit = 0``
response of the same hart belongs to an earlier answer: the miss wins, and the cache pulses
again for the new answer. A redirect or a predicted-taken flush of the hart also ends the
wait (the missed word was on a path that is no longer fetched; a new miss gets a new wake).

Response discard: a response is dropped when, in its request cycle, the same hart had a
redirect, reset, IF2 flush, early redirect or ``hit = 0`` response, or when a redirect, reset
or IF2 flush of the hart happens in the response cycle.

Quiesce
-------

A hart whose ``hart_sleep_i`` is high in cycle *t* sends no new request from *t* + 1 on
(asserted); a request presented in *t* is answered in *t* + 1, so from *t* + 2 the hart has no
fetch in flight. The compute core derives that from the cache port itself: a hart's fetch is
busy exactly when the cycle's request or the cycle's response is the hart's (one fetch in flight
at most, answered one cycle after acceptance), and ``HART_STATUS.QUIESCED`` waits for it. A hart
parked by the load-store unit does not sleep: it keeps fetching from the replayed instruction,
so its fetch buffer is full when the wake lets it issue. A ``hit = 0`` answer leaves the refill
to the instruction cache (its ``ic_hart_idle`` reports it to the hart run controller); the hart
keeps its wait state, which a hart reset clears. The fetch buffer and word queue keep their
contents (nothing outstanding); a reset drops them.

Assertions
----------

Thread select one-hot, no request for a hart that slept, was in reset or was disabled in the
previous cycle, the registered request equal to its hart's fetch pc and entry parcel for a hart
that is not waiting, has no fetch error outstanding and has room, an aligned address, response
exactly one cycle after acceptance with the hart of the request, at most one fetch in flight,
no push into a full fetch-word queue, pop of at most one hart and only of a valid head,
redirect harts in range, the leftover half only at parcel 3, no early parcel skipped by the
aligner, no output while stopped, stack pointers and counts in range, no hit on a BTB entry
and no taken direction from a row whose parity is wrong, at most one return-stack check per hart
and cycle, a return-stack injection only with a push of that hart and into one hart, the
return-stack event grant one-hot and given to a waiting event first, known outputs (fetch
buffer data only while valid). The combinational predecode and compressed expander check
invariants on every input (``IDSCP_ASSERT_COMB``, the common cells page, "Assertions"): at
most one control-transfer class, a call is a jump and a return an indirect jump; an illegal
parcel expands to zero, a legal compressed one to a 32-bit encoding and a 32-bit parcel to
zero; known inputs give known outputs.

Error events
------------

The BTB, the gshare pattern table and the return-address stacks carry parity. Every entry is
checked where it is used, from its stored bits: each entry has a parity tree fed by the
array's flops, and the tree's output passes the same select as the entry's fields (see
"Pipeline" for the timing), so an upset is seen by the first use of the entry after it.

Stored words
  A BTB entry is stored as one word with even parity (the XOR of all its bits, parity bit
  included, is 0). Bit numbering, used by the injection: bits 0-30 the target (pc bits 31:1),
  31 the conditional bit, 32-33 the slot, then the tag (``29 - log2(BtbEntries)`` bits), the
  hart (``HartIdW`` bits), the valid bit and the parity bit: in server-main (tag of 24 bits)
  tag 34-57, hart 58-59, valid 60, parity 61; in bringup-min (tag of 26 bits) tag 34-59, hart
  60-61, valid 62, parity 63. Every field of every entry is reset (to zero, which has even
  parity), so that the parity of an entry never written is defined. A row of the pattern table
  (the four counters of one fetch word, "gshare") is stored as nine bits with even parity:
  bits 2c+1:2c counter *c*, bit 8 the parity bit; reset value four weakly not-taken counters,
  parity 0. A return-stack entry (of the speculative, resolved and committed stacks alike) is
  stored as 32 bits with even parity: bits 0-30 the return address (pc bits 31:1), bit 31 the
  parity bit. A push writes the entry with the parity of its address; a restore copies entries
  with their parity bits. The stack entries are not reset: only the entries from a stack's top
  down to its count are ever read, and each of those has been written since the hart's reset.

Lookup
  A lookup is every cycle in which the cache answers (IF1), whether or not the response is
  then dropped: it reads the BTB entry at the word's index and the pattern-table row of the
  word. When the entry's parity is wrong, there is no BTB hit (no early redirect, and the
  aligner sees no entry for the word); when the row's parity is wrong, the direction is not
  taken. Either way only a mispredict can follow, never a wrong-path commit. The bad entry is
  repaired at the end of the lookup cycle: a BTB entry is invalidated and its parity bit
  rewritten to match its fields; a row is reset to four weakly not-taken counters with
  parity 0. One correctable event is raised per bad entry read, in the cycle after the lookup,
  from flops: ``src`` = ``ErrSrcBtb``, ``sev`` = correctable, ``addr`` = the BTB entry index or
  the row index (zero-extended), ``syndrome`` = 0x01 for the BTB (``err_o[0]``) or 0x02 for the
  pattern table (``err_o[1]``), requester ``{SrcHart, hart of the lookup}``. A lookup with
  both bad raises both, on the two ports. The next lookup of a repaired entry finds it good,
  so a bad entry is reported once. A BTB write into the entry in the repair cycle wins (the
  entry then holds the new word); a counter update of the repaired row in that cycle is
  dropped.

Updates
  A BTB write stores a whole new word with its parity. The invalidation of a hart's entries
  (hart reset, FENCE.I) clears the valid bit and inverts the parity bit when the valid bit was
  set, so an error in an invalidated entry stays and is reported at its next lookup. A counter
  update rewrites the row's parity bit with the difference of the old and the new counter
  (new parity = old parity xor the parity of the old counter xor that of the new), so an error
  elsewhere in the row stays as well.

Return-address stacks
  A hart's stack entries are used, and checked, at two places:

  * A pop of the speculative stack (a return aligned in IF2, the stack not empty) reads the top
    entry. When its parity is wrong the entry is not used: the return is predicted as with an
    empty stack (as an indirect jump, from the BTB, which never holds a return, so not taken),
    and execute corrects it like any mispredict. The pop still removes the entry, which is the
    repair: the entry is outside the stack until a push writes it again (a JALR that pops and
    pushes writes it in the same cycle).
  * A restore copies a whole stack: the resolved stack into the speculative one in the cycle
    after an execute redirect, the committed stack into both others in the cycle after a
    writeback redirect. The source's entries are checked from its top down to its count, as
    they are after the source's own update of that cycle (an entry written in that cycle is
    good). At the first bad entry the count of the source, and so of its copies, is cut to
    the entries above it: the bad entry and every older one are dropped, and a return that
    would have used them finds the stack empty (a mispredict at most). The cut is the repair
    of the source stack: the dropped entries are outside every stack until pushes write them
    again. Dropped entries are not checked further, so a second bad entry among them is not
    reported.

  A hart reset empties the three stacks and checks nothing. A hart makes at most one of these
  checks in a cycle (the aligner pushes and pops nothing in a restore cycle, and a writeback
  restore replaces an execute one). A failed check raises one correctable event: ``src`` =
  ``ErrSrcBtb``, ``sev`` = correctable, ``addr`` = the index of the bad entry in its stack (0
  to ``RasEntries`` - 1, zero-extended), ``syndrome`` = 0x03 for the speculative stack (a
  pop), 0x04 for the resolved stack (a restore after an execute redirect), 0x05 for the
  committed stack (a restore after a writeback redirect), requester ``{SrcHart, hart}``.

  The events of all harts share ``err_o[2]``, which comes from flops and carries one event a
  cycle: that of the lowest-numbered hart whose event is waiting, or, with none waiting, that
  of the lowest-numbered hart with a new event; the new event of every other hart waits in a
  one-event register of its hart. An event thus leaves in the cycle after its check when no
  other hart's return-stack event is waiting or new, and at most ``NumHarts`` - 1 cycles
  later otherwise. A new event of a hart whose previous event still waits is lost (two bad
  entries of one hart found within ``NumHarts`` - 1 cycles, which needs two upsets; see the
  known-issues list).

Error injection (``INJ_CTRL[13]``, ``InjBtb``)
  While ``arm`` is high and no injection has been performed since it rose, the range of
  ``bit_a`` selects the array and the write:

  * 0 to 63: the next BTB write is stored with bit ``bit_a`` of its word inverted;
  * 64 to 95: the next pattern-table write (a counter update that is not dropped) is stored
    with bit ``bit_a - 64`` of its row inverted;
  * 96 to 127: the next push into a speculative return stack (a call aligned in IF2; the
    lowest-numbered hart's when harts push in the same cycle) is stored with bit
    ``bit_a - 96`` of its entry inverted.

  With ``double_err``, bit ``bit_b`` is inverted too (relative to the same base) when it lies
  in the same range as ``bit_a``. A bit past the word (past the BTB word, row bits 9 to 31)
  inverts nothing and the injection still completes. ``inj_done_o`` pulses in the cycle after
  that write; a new injection needs ``arm`` to fall first. A single inverted bit is reported at
  the entry's next use; a double one is not detected by parity (it only costs predictions). A
  restore that overwrites the injected return-stack entry before its return pops it (an
  execute redirect or a trap of the hart between the call's alignment and the return, such as
  the call's own mispredict when the BTB does not yet hold it) leaves the upset unused and
  unreported: to exercise the path, inject while the hart runs a call that the BTB predicts,
  with no redirect before its return.

Status
------

Built as described above. What ran on this version:

* ``make lint`` (Verilator ``-Wall``, slang and Verible on the whole design in both
  configurations) and ``make elab`` (Yosys: no latch, loop, undriven or multiply driven net):
  clean.
* ``python3 dv/run_tests.py --tb frontend``: the thirteen lines of ``dv/tb/frontend`` pass; the
  three random tests also passed at 40 further seeds in each configuration, run by hand.
* ``python3 dv/run_tests.py --tb cmp_core``: the 99 lines pass; ``--tb top --test bench``: the
  seven benchmark lines pass, with ``crc32_ipc_1hart`` 0.768 and ``crc32_ipc_4hart`` 1.000
  (targets 0.55 and 0.85). These two runs were made before the testbench-only change that
  added random FENCE.I pulses to ``dv/tb/frontend``.
* ``make synth UNIT=idscp_cmp_frontend``: the front-end row of the synthesis page.
* Issue fields and the registered redirect ends (``IDSCP_NPROC=2 python3 dv/run_tests.py --tb
  frontend --jobs 2``, both configurations): the thirteen lines pass, and the figures that
  ``fe_rate`` and ``fe_accuracy`` print equal those of the commit before. The cmp_core lines
  were run on the issue fields before the registered redirect ends were added (compute pipeline
  page, "Verification so far"); the top-level lines (``top_crc4``, the IPC benchmarks) did not
  run to completion on these changes (their build did not finish on the loaded machine), so
  the IPC figures of this version are not measured.

Predictor parity of the BTB and the pattern table with check flops (2026-12-19, the version
before the next paragraph's): ``make lint`` and ``make elab`` clean;
``python3 dv/run_tests.py --tb frontend``: the fifteen lines pass, with the first version of
``fe_parity`` (random bits instead of the parity bits in its two hierarchy plants); ``--tb emu``:
18 pass; ``--tb cmp_core``: 142 pass, ``cmp_mispred4`` the known failure, and ``cmp_mh_1`` and
``cmp_mh_2`` in server-main failed in the QEMU comparison (no QEMU log: QEMU timed out on the
loaded machine; both passed when run again, and ``cmp_mh_2`` in bringup-min then failed the same
way). ``top_fepar``: the runner's C++ build hit its 30-minute limit on the loaded machine; the
bringup-min binary, finished by hand in the same folder, passed ``top_fepar`` (seed 1, the
list line's arguments: both rounds, one BTB and one pattern-table event, two completions);
server-main was not run. The SEU sample lines of the predictor
arrays (``top_seu_arr_btb``, ``top_seu_arr_pht``) were not run.

Return-stack parity and the check at use (this version, 2026-12-19): a parity bit on every
entry of the three return-address stacks, checked at a pop and at a restore, with the events on
``err_o[2]`` and injection bits 96 to 127; the BTB and the pattern table checked at lookup by
the entries' own parity trees instead of check flops, which closes the previous version's
one-cycle unchecked window. What ran on it:

* ``make lint`` (Verilator ``-Wall``, slang and Verible, both configurations) and ``make elab``:
  clean. ``make seu-targets``: the regenerated table (478 targets) leaves out the protected
  flop arrays, including the pattern-table counters, which the earlier table listed.
* ``IDSCP_NPROC=2 python3 dv/run_tests.py --tb frontend --jobs 2``: the seventeen lines pass
  (``fe_ras_parity`` new; ``fe_parity``'s injection past the row moved from bit 100, now a
  return-stack bit, to bit 90). ``fe_ras_parity`` also passed at ten further seeds in each
  configuration, run by hand with the same binaries.
* On scratch copies of the design with one fault each, ``fe_ras_parity`` (server-main) failed
  for all five: a bad top still used for the prediction, no cut at an execute restore, no cut
  at a writeback restore, a cut that keeps the bad entry, and a waiting event sent with the new
  check's fields.
* ``IDSCP_NPROC=2 python3 dv/run_tests.py --tb cmp_core --jobs 2``: the 153 lines pass (both
  configurations; the testbench fails on any predictor event without an upset), among them the
  44 whose programs have calls, returns, traps, interrupts, FENCE.I, mispredicts or hart
  restarts (``cmp_jump``, ``cmp_branch*``, ``cmp_mispred*``, ``cmp_trap``, ``cmp_crc32*``,
  ``cmp_rand_1*``, ``cmp_fencei*``, ``cmp_irq*``, ``cmp_restart*``, ``cmp_divflush*``), which
  were run first on their own.
* ``make synth UNIT=idscp_cmp_frontend NUM_CORES=1``: the fourth front-end row of the synthesis
  page, with the paths from the protected arrays read by hand.
* ``IDSCP_NPROC=2 python3 dv/run_tests.py --tb top --test top_fepar --jobs 2``: both lines pass
  (server-main for the first time): one BTB and one pattern-table event, no return-stack event,
  two completions.
* ``IDSCP_NPROC=2 python3 dv/run_tests.py --tb seu --jobs 2``: the fourteen lines pass, with the
  new ``top_seu_arr_ras`` (hart 0's speculative entry 3, bit 9, inverted at the pop of cycle
  46,585 that reads it, logged in the next cycle, results unchanged); ``top_seu_arr_btb`` and
  ``top_seu_arr_pht`` are now logged in the cycle after the flipped lookup.

Not run on this version: the full SEU campaign (``make seu``) and the other top-level tests.
``fe_ras_parity``, the return-stack parts of the parity monitor and of the pipeline model, and
the SEU testbench's ``ras`` array were written from this page by the engineer who built the
return-stack parity, not by a separate verification engineer.

The committed tests that cover this page (run by ``make test``; written separately from this
specification) are ``dv/tb/frontend``, the front end between an instruction-cache model and a
pipeline model that checks every popped instruction: ``fe_random`` (random programs on every hart
with fetch-error words, cache misses, stalls and stale wakes, traps, hart resets, fetch-enable and
sleep changes), ``fe_redirect`` (frequent traps, also in the cycle of a mispredict redirect, and
more wrong-path instructions), ``fe_harts`` (a shared program from different start pcs with
frequent hart resets and the one-cycle wake of fetch enable), ``fe_rate`` and ``fe_accuracy``
(the fetch-rate, redirect-latency and accuracy bounds of the test plan, "Compute front end
bounds"), ``fe_straddle`` (both paths of a 32-bit instruction in parcel 3, with misses and
fetch errors behind it), ``fe_parity`` and ``fe_ras_parity`` (the parity of this page's "Error
events": the BTB and pattern table, and the return-address stacks); and ``dv/tb/rvc``,
``rvc_exhaustive``, all 49,152 compressed parcels against an independent expander written from
the RISC-V C extension specification. The IPC at the top level is measured by ``make bench``.

``fe_accuracy`` checks the BTB invalidation after a hart reset and after a FENCE.I (on a copy of
the design with the invalidation removed it fails). No committed test checks the committed
history directly, and the committed return stack only through ``fe_ras_parity`` (the entry its
event names agrees with a model of the committed stack's pointer, and the returns after its
writeback restores are predicted as that model says): the pipeline model sends the branch
updates of the true path only, so the repair after a writeback redirect is exercised (by every
trap of ``fe_random`` and ``fe_redirect``) but checked through the popped stream only, which a
wrong prediction cannot corrupt.

Not built or limited:

* Returns and branches in parcel 3 are predicted in IF2 only (two slots for a hart alone).
* The history recorded with an instruction can lag the exact speculative history (see
  "Global history").
* A writeback flush without a redirect (a debug halt by a trigger, a register parity stop)
  leaves the update of the one younger instruction then in MEM in the committed return stack
  and history (see "Commit of branch updates"); a parity stop ends in a hart reset, which
  clears them.
* One BTB entry per fetch word: a word with two taken control transfers keeps one of them.
* A second return-stack event of a hart while its first still waits for the shared event
  output is lost (see "Error events").
