Common cells
============

The small cells every unit builds from, in ``rtl/common``. Technology-dependent cells (RAMs,
clock gate, synchronizers, triplicated register) have a behavioural model here; the asap7 flow
maps the RAM wrappers to macros from ``syn/``. Every cell checks its parameters at elaboration
and carries assertions through ``idscp_assert.svh``.

Port lists
----------

The port lists below are binding for the units that instantiate the cells.

``idscp_tmr_vote #(Width)``
  ``a_i[Width], b_i[Width], c_i[Width], y_o[Width]``: bitwise majority, combinational, one gate
  level. The technology wrapper of the voter: the behavioural model here
  (``rtl/common/vote.f``); synthesis reads ``syn/cells/idscp_tmr_vote.sv`` in its place
  (``syn/cells/vote.f``), which instantiates one asap7 ``MAJx2`` cell per bit. A library cell
  is not merged with an identical one by synthesis (``opt_merge`` merges identical cells even
  where their outputs are keep wires), so each voter stays a cell of its own, and the netlist
  check finds voters by that cell type.

``idscp_tmr_reg #(Width, ResetVal)``
  ``clk_i, rst_tmr_ni[3], en_i, d_i[Width], inj_i[Width], q_o[Width], mismatch_o``. Three
  copies of a ``Width``-bit register, each with its own voter (an ``idscp_tmr_vote`` whose
  inputs are the three copies, in a different order for each copy so that no two voter
  instances are identical) and its own next-state select: copy *x* loads ``en_i ? d_i :
  vote_x`` on each edge, so a single upset in one copy is scrubbed on the next edge whether or
  not the register is enabled, and a transient in one voter or select reaches one copy only.
  Where ``en_i`` is tied high there is no select: the three copies load ``d_i`` from the one
  next-state logic of the unit (only the state is triplicated, not the logic before it). ``q_o``
  is copy A's vote. ``mismatch_o`` is high in a cycle when some copy differs from its own voter
  (that is, when the copies disagree, or when one voter is wrong). ``inj_i`` inverts bits of
  copy A's next state (voter self-test). Copy A resets from ``rst_tmr_ni[0]``, B from ``[1]``, C
  from ``[2]``; a unit with a per-copy reset at hand connects it, others tie ``{3{rst_ni}}``.
  Latency: one cycle, as a plain register.

``idscp_tmr_mm_edge #(NumMm, CountW)``
  ``clk_i, rst_tmr_ni[3], mm_i[NumMm], new_o[NumMm], new_count_o[CountW], mismatch_o[2]``. The
  new voter disagreements of a unit's triplicated registers: ``mm_i`` has one bit per register
  (its ``mismatch_o``); the cell registers the vector (``u_mm_q``) and its new bits
  ``mm_i & ~u_mm_q`` (``u_mm_new_q``), both ``idscp_tmr_reg``, so ``new_o`` is high in cycle *n*
  + 1 for each register whose disagreement began in cycle *n*, and ``new_count_o`` is their
  number, counted from those flops. A register that keeps disagreeing masks only its own later
  upsets. ``mismatch_o`` is the disagreement of the cell's own two registers (vector, new
  bits), which the caller feeds back into two bits of ``mm_i``. Used by the control core
  (:doc:`ctrl`, "Counting rule") and the TCM subsystem (:doc:`tcm`). Latency: one cycle.

``idscp_secded_39_32_enc``, ``idscp_secded_39_32_dec``, ``idscp_secded_72_64_enc``, ``idscp_secded_72_64_dec``
  Hsiao SECDED codes. Encoder: ``data_i`` to ``code_o`` (``{check, data}``, check bits on
  top). Decoder: ``code_i`` to ``data_o`` (corrected), ``syndrome_o``, ``err_single_o``
  (corrected), ``err_double_o`` (uncorrectable). Combinational. The parity-check matrices are
  generated tables (``rtl/common/idscp_secded_pkg.sv``), written by ``util/gen_secded.py``.
  Each of the four is a thin wrapper of the width-generic ``idscp_secded_enc`` /
  ``idscp_secded_dec #(DataW, CheckW, DataMask, Column)`` with its code's tables.

``idscp_parity #(Width, GroupW, Odd)``
  ``data_i[Width], parity_i[Groups], parity_o[Groups], err_o[Groups]`` with ``Groups = Width /
  GroupW``. Even (``Odd = 0``) or odd parity of each ``GroupW``-bit group, group 0 in the low
  bits; ``err_o`` flags the groups whose stored ``parity_i`` differs. Combinational. Tested by
  ``dv/tb/cells`` test ``parity``. The instruction cache and the compute register files still
  compute their parity inline with the reduction operator.

``idscp_fifo_sync #(Width, Depth, FallThrough)``
  ``clk_i, rst_ni, flush_i, push_valid_i, push_ready_o, push_data_i, pop_valid_o, pop_ready_i,
  pop_data_o, count_o``. Valid/ready on both sides. ``FallThrough = 1`` lets a push into an
  empty FIFO appear at the pop side in the same cycle.

``idscp_arb_rr #(N)``
  ``clk_i, rst_ni, req_i[N], advance_i, gnt_o[N], gnt_idx_o``. Round-robin arbiter;
  ``gnt_o`` is one-hot (or zero without requests) and combinational from ``req_i``; the
  priority pointer moves past the granted requester when ``advance_i`` is high.

``idscp_arb_fixed #(N)``
  ``req_i[N], gnt_o[N], gnt_idx_o``. Fixed priority, index 0 highest.

``idscp_sync_2ff #(Width, ResetVal)``
  ``clk_i, rst_ni, d_i, q_o``. Two-flop level synchronizer for single bits or Gray-coded
  values, into the ``clk_i`` domain.

``idscp_sync_2ff_tmr #(Width, ResetVal)``
  ``clk_i, rst_ni, d_i, q_o, mismatch_o``. Three independent two-flop chains of
  ``idscp_sync_2ff``; ``q_o`` is the bitwise majority of the second-stage flops, so an upset of
  any one flop is outvoted and flushed within two edges. ``mismatch_o`` is high in a cycle in
  which the second stages disagree although every first stage agreed one edge earlier (a
  registered flag): the chains may resolve a change of ``d_i`` near an edge one cycle apart,
  which is not reported, and an upset of a first-stage flop looks the same (outvoted, not
  reported). For a strap or level whose single upset must not act (the control core's fetch
  enable).

``idscp_rst_sync``
  ``clk_i, rst_ni, test_mode_i, rst_no``. Asynchronous assertion, synchronous release after
  two edges; in test mode the output is the input reset.

``idscp_rst_sync_tmr``
  ``clk_i, rst_ni, test_mode_i, rst_tmr_no[3]``. Three independent two-flop chains of
  ``idscp_rst_sync``, all reset by ``rst_ni``, and three voted outputs, one per copy of the
  domain's triplicated registers: ``rst_tmr_no[v]`` is the majority of the three chains through
  its own ``idscp_tmr_vote`` cell (each voter takes the chains in a different order). Each
  output is asserted only while two or three chains are in reset: one chain released early
  during a reset, or dropped back to reset while the domain runs, moves no output; a transient
  in one voter moves one output, which resets one copy of each triplicated register, and the
  other two copies outvote it. Assertion immediate (through the voters); release on the second
  edge after ``rst_ni`` rises, as for ``idscp_rst_sync``; in test mode every output is the
  input reset. The top level connects bit 0 to copy A, 1 to B, 2 to C of every triplicated
  register of the control domain, and bit 0 to every other flop of the core domain.

``idscp_rdc_sync``
  ``clk_i, rst_ni, test_mode_i, rst_no, up_o``. Reset-domain crossing: the asynchronous reset
  of another domain, brought into ``clk_i`` as a reset asserted and released on ``clk_i``
  edges. An ``idscp_rst_sync`` (``u_rst_sync``, its bypass off) holds the assertion until the
  second edge after ``rst_ni`` rises, so an assertion of any length is seen; two assertion
  flops (``assert_meta_q``, ``assert_out_q``) take that level on ``clk_i`` edges. ``rst_no``
  comes from ``assert_out_q`` (in test mode it is ``rst_ni``), ``up_o`` is the same level
  from a twin flop, for logic that reads it as data, so that no net is both a reset and data.
  The two assertion flops have no reset (a reset would make the assertion asynchronous
  again); they take the reset state two edges after ``rst_ni`` falls, so ``clk_i`` must run
  while ``rst_ni`` is low, as for any reset release. Use: logic of one domain that must see
  another domain's reset only as a change launched by its own clock edges, with its flops
  reset by ``rst_no`` and not by the other domain's reset directly (the watchdog's core-side
  handshake halves and register interface, :doc:`wdt`, "Reset-domain crossings"). Only the
  reset synchronizer's flops see ``rst_ni`` itself, at their asynchronous reset.

``idscp_rst_state``
  ``clk_i, rst_ni, released_o``. A flop cleared asynchronously by ``rst_ni`` and set on the
  first ``clk_i`` edge after its release: the reset state of a domain as data. A reader never
  samples a reset net itself (it drives every flop of its domain and is unbuffered until
  clock-tree synthesis, so as data it has no bounded delay); ``released_o`` falls
  asynchronously with the reset, so a reader in another reset domain takes it through
  ``idscp_sync_2ff``. The top level's glue uses it for the complex's reset state that the
  debug module waits for.

``idscp_pulse_sync``
  ``src_clk_i, src_rst_ni, src_pulse_i, dst_clk_i, dst_rst_ni, dst_pulse_o``. Toggle-based
  single-cycle pulse transfer; source pulses must be at least three destination cycles apart.

``idscp_cdc_handshake #(Width, SrcUserReset)``
  ``src_clk_i, src_rst_ni, src_user_rst_ni, src_valid_i, src_ready_o, src_data_i, dst_clk_i,
  dst_rst_ni, dst_valid_o, dst_ready_i, dst_data_o``. Four-phase request/acknowledge transfer
  of a held multi-bit value; one transfer at a time. ``src_rst_ni`` resets the source side's
  transfer state (request, acknowledge synchronizer), ``dst_rst_ni`` the destination's; after
  its reset the destination presents nothing until it has seen the request low, so a request
  that a source not yet reset still holds is never taken as a new one. ``SrcUserReset = 0``:
  the request rises on the accepting edge; ``src_user_rst_ni`` is unused (tie it to
  ``src_rst_ni``). ``SrcUserReset = 1``: the logic that drives ``src_valid_i`` and
  ``src_data_i`` has a reset of its own, ``src_user_rst_ni``, asserted asynchronously to
  ``src_rst_ni``; the value is captured on the accepting edge, ``src_ready_o`` falls, and the
  request rises on the next edge from a flag that ``src_user_rst_ni`` clears. A user reset
  asserting inside the setup window of the accepting edge, which can tear the captured value,
  clears the flag before the request could rise; one asserting inside the setup window of the
  next edge meets a value held since the edge before, and only the request flop can take
  either value: a whole value is transferred or none. The user's ``src_valid_i`` must be low
  in the cycle after an acceptance and stay low through its reset (a valid qualified by the
  user's own ready flop), so that the capture enable cannot change when its reset asserts.

``idscp_clk_gate``
  ``clk_i, en_i, test_en_i, clk_o``. Latch-based integrated clock gate model (latch
  transparent while the clock is low).

``idscp_cache_scrub_seq #(Ways, IdxW, SubW, MaxWait)``
  The sequencer shared by the instruction- and data-cache background scrubbers: read
  position over ``Sets * 2^SubW`` reads, gap timer (at least ``max(interval, 2)`` cycles
  between reads), the read request from a register (taken in a cycle without a lookup read),
  the bounded wait (after ``MaxWait`` denied cycles of one request, 1 to 1,023, the urgent
  flag ``rd_urgent_o``, a register: the cache gives the scrubber the next read and holds its
  lookup), and the invalidation a failing check leaves waiting at the lowest priority of each
  way's tag write port, with the ways a lookup must treat as invalid meanwhile. The check of
  the arrays and the error events stay in each cache's scrubber (the cache pages,
  "Background scrubber").

``idscp_ram_1p #(Width, Depth)``
  ``clk_i, req_i, we_i, addr_i, wdata_i, rdata_o``. Single-port synchronous RAM: read data
  in the cycle after a read request only (see `RAM wrappers`_). No write mask: words
  are written whole (read-modify-write above it).

``idscp_ram_2p_mask #(Width, Depth)``
  ``clk_i, rd_req_i, rd_addr_i, rd_data_o, wr_req_i, wr_addr_i, wr_data_i, wr_mask_i``. One
  read and one write port, synchronous; a write stores the bits selected by ``wr_mask_i``;
  read data in the cycle after a read request only, and undefined for a read of the word
  being written in the same cycle.

``idscp_ram_2p #(Width, Depth)``
  ``clk_i, rd_req_i, rd_addr_i, rd_data_o, wr_req_i, wr_addr_i, wr_data_i``. The same with
  words written whole: one ``idscp_ram_2p_mask`` (instance ``u_ram``) with an all-ones mask,
  one file for simulation and for the asap7 flow, so the tiling and read logic exist once.

Files and file lists
--------------------

``rtl/common/common.f`` includes ``cells.f`` (every cell except the RAMs, in dependency order,
the generated SECDED package first) and ``ram.f`` (the behavioural RAM models). ``rtl/common``
holds the behavioural models that simulation, lint and ``make elab`` use. The asap7 flow reads
``rtl/common/cells.f`` with ``syn/ram/ram.f`` instead of ``ram.f``: ``idscp_ram_macro_pkg``
and the macro versions of ``idscp_ram_1p`` and ``idscp_ram_2p_mask``, with the same names,
parameters and ports, and the same ``idscp_ram_2p`` (``rtl/common/idscp_ram_2p.sv``) on top of
``idscp_ram_2p_mask``. The macros' behavioural models, for simulating the wrappers or a
netlist, are listed in ``syn/ram/models/models.f``. The voter is chosen the same way: ``rtl/common/vote.f``
(behavioural ``idscp_tmr_vote``, read first by ``common.f``) for simulation and lint,
``syn/cells/vote.f`` (the asap7 wrapper) for synthesis and the netlist check of ``make elab``.
A file list, not an ``ifdef``, chooses the implementation.

Latency and handshakes
----------------------

=====================  ====================================================================
cell                   timing
=====================  ====================================================================
idscp_tmr_reg          one cycle, as a flop; ``q_o`` and ``mismatch_o`` are combinational
                       from the three copies (a 3-input majority and a 3-way compare)
idscp_tmr_mm_edge      one cycle: ``new_o`` and ``new_count_o`` from flops (the count is a
                       sum of ``NumMm`` one-bit terms after them)
SECDED enc/dec         combinational; encoder about four XOR2 levels, decoder a syndrome
                       tree (five levels for 72,64), an 8-bit compare per data bit and the
                       correcting XOR: plan one cycle for decode plus a lane select
idscp_fifo_sync        push to pop: one cycle (``FallThrough = 0``) or zero (``= 1``);
                       ``push_ready_o`` is registered state (not full), never a function of
                       ``pop_ready_i``; ``count_o`` is registered
idscp_arb_rr           combinational grant; the priority mask moves on the edge after a grant
                       with ``advance_i``
idscp_arb_fixed        combinational
idscp_sync_2ff         two to three destination edges
idscp_sync_2ff_tmr     as ``idscp_sync_2ff``, through the majority voter
idscp_rst_sync         assertion immediate; release on the second edge after ``rst_ni`` rises
idscp_rst_sync_tmr     as ``idscp_rst_sync``, each output through its own majority voter
idscp_rdc_sync         ``rst_no`` falls two to three edges after ``rst_ni`` falls, rises four
                       edges after it rises; from a flop
idscp_rst_state        falls with ``rst_ni`` (asynchronous); rises on the first edge after
                       its release
idscp_pulse_sync       two to three destination edges; source pulses at least three
                       destination cycles apart
idscp_cdc_handshake    source accept to ``dst_valid_o``: two to three destination edges (one
                       source edge more with ``SrcUserReset``); ``src_ready_o`` again after
                       the acknowledge returns and falls (a full four-phase round trip, about
                       four synchronizer delays)
idscp_clk_gate         none; enable sampled while the clock is low
idscp_cache_scrub_seq  read request from a register; check one cycle after the taken read;
                       a waiting invalidation is written at the earliest in the next cycle;
                       the urgent flag in the cycle after the ``MaxWait``-th denied cycle
idscp_ram_1p / _2p     read data in the cycle after the read request only; undefined in every
                       other cycle (`RAM wrappers`_)
=====================  ====================================================================

Notes per cell
--------------

``idscp_tmr_reg``
  The copies are ``copy_a_q``, ``copy_b_q``, ``copy_c_q`` (the names fault injection forces);
  the voters are ``u_vote_a``, ``u_vote_b``, ``u_vote_c``. Each copy's declaration carries
  ``(* keep *)`` and so does each copy's ``always_ff``: Yosys (``read_slang``) puts the
  attribute of the process on the flop cell it creates, and ``opt_merge`` does not merge cells
  marked keep, so the three flops survive. The keep attribute does not protect the logic in
  front of them: with voters written as expressions, ``synth`` merged the three voters and
  selects into one (every copy loaded from one voter and one select, so a transient there was
  captured by all three and never counted). The voter cells cannot merge, and the selects read
  distinct cell outputs, so they cannot either; ``make elab`` checks this on the mapped netlist
  (:doc:`synthesis`, "Triplication on the netlist"). ``mismatch_o`` is the OR over the bits of
  (a xor vote_a) or (b xor vote_b) or (c xor vote_c), one cycle wide per upset, because the
  upset copy is overwritten by the vote on the next edge. Cost: three majority cells per bit
  (the voters of B and C of a register whose ``en_i`` is tied high drive only ``mismatch_o``).

``idscp_fifo_sync``
  Storage is a flop array without reset; pointers and count are reset. ``flush_i`` has priority over
  a push in the same cycle. Depth need not be a power of two (the pointers wrap by compare, not by
  modulo, and the array index is guarded by a range check). ``CountW`` is a derived parameter
  (``$clog2(Depth + 1)``).

``idscp_arb_rr``
  The priority state is a mask of the indices above the last advanced grant (reset: empty, so
  index 0 wins first). Holding ``advance_i`` low keeps the grant stable for a requester that
  must wait for a downstream ready.

``idscp_cdc_handshake``
  ``dst_data_o`` is driven by the source-domain register, which is loaded only while the cell
  is idle and therefore stable whenever ``dst_valid_o`` is high; the crossing needs a
  max-delay constraint on that bus, not a synchronizer.

``idscp_clk_gate``
  ``clk_o = clk_i & en_latch``; ``en_latch`` follows ``en_i | test_en_i`` while ``clk_i`` is
  low. This is the one intended latch of the common cells; the asap7 flow maps it onto the
  library's integrated clock-gating cell.

RAM wrappers (asap7)
  Arrays of more than 4,096 bits are tiled from one macro kind: for ``idscp_ram_1p`` the
  one-port ``fakeram7_*`` / ``fakeram_*`` macros, for ``idscp_ram_2p_mask`` (and so
``idscp_ram_2p``) the 1R1W
  ``fakeregfile_*`` macros. The kind is the one of least cost, where the cost is the total
  macro area from the library plus 1,000 square microns per macro (halo and power straps), so
  a large array is not cut into many small macros. Examples: 72 x 8,192 (ITCM) and 39 x 16,384
  (a DTCM bank) take eight ``fakeram7_2048x39``; 64 x 128 one ``fakeram7_128x64``; 8 x 1,024
  two ``fakeram_512x8``. The low address bits address the macro rows, the high bits enable one
  bank of macros; the word is split across the macros of a bank and padded with zeros. The
  one-port macros have no write mask, so every write is a whole word, as in the model; the
  register-file macros get the write mask (all ones from ``idscp_ram_2p``, zero on the padding). The bank of the last read is registered and
  holds the output selection; the macro outputs themselves are defined only after a read
  (`RAM wrappers`_). Arrays up to 4,096 bits stay in flops, written like the model.

RAM wrappers
------------

What the macros' library views promise, and so all a RAM wrapper's user may rely on. The
LIB of every ``fakeram7_*`` and ``fakeram_*`` macro gives ``rd_out`` one timing arc,
``rising_edge`` from ``clk`` with no ``when`` condition, and a ``memory_read`` on
``addr_in``; the ``fakeregfile_*`` LIB gives ``rdata_out`` the same unconditional arc from
``rclk`` and the write pins ``setup_rising``/``hold_rising`` arcs to ``wclk``, with nothing
for a read of the word written at the same edge (the LEF has both ports). So the output may
change at every clock edge. The wrappers guarantee:

* read data is valid in the cycle after a read request (``req_i`` with ``we_i`` low, or
  ``rd_req_i``), and only in that cycle;
* in the cycle after a write (one port), after a cycle with no request, or after a read of
  the word that the write port writes in the same cycle (two ports), the output is
  undefined;
* a write never changes the stored word outside its mask bits, and a read in any later
  cycle returns the written data.

A user that needs a read value for longer registers it (with an enable) in the cycle after
the read. The simulation models (``rtl/common/idscp_ram_1p.sv``, ``idscp_ram_2p_mask.sv``,
and through it ``idscp_ram_2p``) enforce the contract under plusargs: with ``+ram_poison=1``
their output is random data in every cycle that does not follow a read (drawn when the output
stops being valid), so a user that relies on a held output reads something else; with
``+ram_rdw_poison=1`` a read of the word written in the same cycle is random as well (and
``+ram_poison=1`` is implied). Without them the models hold the last read and return old data
on a same-word read, because the caches' users have not all been shown to keep the contract
(known issues list); the test lines that set the plusargs show which do. Synthesis
(``SYNTHESIS`` defined) reads plain registers. The macros' behavioural models in ``syn/ram/models`` follow the LIB the
same way (random data after a write or an edge without a read; the register files with both
ports and random data for a same-word read and write), unlike the platform's own models,
which OR the write data into the old word, change the read output on a write, drive X when
not enabled and model the register file with one port.

SECDED code layout
------------------

Both codes are Hsiao codes (minimum odd-weight-column SEC-DED). The code word is
``{check, data}``: for (39,32) ``code[31:0]`` is the data and ``code[38:32]`` the seven check
bits; for (72,64) ``code[63:0]`` the data and ``code[71:64]`` the eight check bits. Check bit
*i* is the XOR of the data bits selected by ``Secded3932DataMask[i]`` / ``Secded7264DataMask[i]``
(``idscp_secded_pkg``). The columns of H for the check bits are unit vectors; the data columns
(``Secded3932Column[j]``, ``Secded7264Column[j]``) are distinct odd-weight vectors: (39,32)
uses 32 of the 35 weight-3 columns of 7 bits, chosen greedily for equal row weights (14, 14, 14,
14, 14, 13, 13); (72,64) uses all 56 weight-3 and eight weight-5 columns of 8 bits, every row of
weight 26. ``util/gen_secded.py`` writes the package deterministically; rerun it and compare to
check the committed file.

Decoding: the syndrome is the recomputed check bits XOR the received check bits.

===========================  ===============================  ===========================
syndrome                     meaning                          outputs
===========================  ===============================  ===========================
zero                         no error                         none
equal to data column *j*     data bit *j* wrong: corrected    ``err_single_o``
unit vector (one bit set)    check bit wrong: data unchanged  ``err_single_o``
any other non-zero value     two bits (even weight) or more   ``err_double_o``
                             (odd weight, not a column)
===========================  ===============================  ===========================

The syndrome (7 or 8 bits) goes into the ``syndrome`` field of an error event unchanged. The
all-zero word is a valid code word of both codes, so a unit that initialises an array by
writing zeros need not encode; an all-ones word is not a code word of either.

Assertions
----------

Every clocked cell asserts that its control inputs and outputs are known out of reset
(``IDSCP_ASSERT_KNOWN``), and in addition:

* ``idscp_fifo_sync``: count and pointers in range; a held push keeps its data while
  ``push_valid_i`` stays high and ``push_ready_o`` low; a pop only from a non-empty FIFO or
  through the fall-through path.
* ``idscp_arb_rr``: ``gnt_o`` one-hot or zero, a grant only to a requester, some grant while
  any request is high.
* ``idscp_cdc_handshake``: the source keeps ``src_data_i`` stable while it waits; the held
  value changes only on an accepting edge; with ``SrcUserReset`` the request never rises on
  the capturing edge; destination data known while ``dst_valid_o``.
* ``idscp_rdc_sync``: both outputs known after the release, ``up_o`` equal to ``rst_no`` out
  of test mode.
* ``idscp_ram_1p`` / ``idscp_ram_2p``: request known, address known and in range when
  requested (checked on every clock edge; the RAMs have no reset).

The combinational cells have no clock and no reset: they check invariants that hold for every
input with ``IDSCP_ASSERT_COMB`` (a deferred immediate assertion in an ``always_comb``, checked
once the time step has settled, so a glitch between input updates does not fire it), and that
known inputs give known outputs with ``IDSCP_ASSERT_COMB_KNOWN_IF`` (an X input may give an X
output; an X made inside the cell fires):

* ``idscp_arb_fixed``: ``gnt_o`` one-hot or zero, only to a requester, to the lowest one, some
  grant while any request is high, ``gnt_idx_o`` the grant's index.
* ``idscp_parity``: known parity and check from known data and stored parity.
* ``idscp_secded_enc`` and the two code encoders: the data bits pass unchanged; known code.
* ``idscp_secded_dec`` and the two code decoders: at most one data bit corrected, single and
  double error exclusive, an error flag exactly when the syndrome is non-zero, a clean word
  passed unchanged; known outputs.

Their users also assert on the outputs on their own clocks. Verilator runs two-state, so the
known checks act in a four-state simulator only; the invariants act in every run.

Reset ports that an assertion's ``disable iff`` also samples carry a one-line Verilator waiver
for ``SYNCASYNCNET`` with that reason (Verilator counts the sampling as a synchronous use).

Verification status
-------------------

The committed tests of the cells, written from this page and run by ``make test``
(``python3 dv/run_tests.py --tb secded --tb cells``), cover: SECDED encode and decode of both
codes with no error, every single-bit error and every double-bit error of the first words and
random double errors of the rest (``dv/tb/secded``, ``secded_39_32`` and ``secded_72_64``); a
forced upset of one TMR copy, with the mismatch seen and the copy scrubbed on the next edge
(``dv/tb/secded``, ``tmr_reg``); the FIFO, registered and fall-through, against a queue model
with random push, pop and flush (``dv/tb/cells``, ``fifo``); the round-robin rotation and the
fixed priority (``dv/tb/cells``, ``arb``); the pulse synchronizer and the four-phase handshake
between unrelated clocks (``cdc``, ``cdc_fast_dst``), the reset synchronizer (``rst_sync``) and
the triplicated reset synchronizer, with one chain forced wrong outvoted and two not
(``rst_sync_tmr``).
The handshake is proved by SymbiYosys (``dv/formal/cdc_handshake``): its protocol with both
resets applied together (tasks ``same_edge`` and ``user_reset``: the request raised on the
accepting edge and one edge later), and with ``SrcUserReset`` a source user's reset asserting at
any time, also inside the setup window of a source edge, never lets the destination present a
torn or stale value (task ``user_reset_window``). ``idscp_rdc_sync`` and the handshake's
behaviour under one side's reset are checked in the watchdog testbench (:doc:`wdt`, "Checks
run").
``dv/tb/ram`` (``ram_macros``) simulates the asap7 RAM wrappers on the macros' models against a
reference array (test plan, "RAM models that behave like the macros"); it passed at its
first run (2026-12-20).
