Known issues
============

One line and a reason per item. This list is the single place where a missing feature, a failing
test or a missed target is recorded; ``dv/run_tests.py`` reads the "Known failing tests" section
and reports those tests as known failures instead of failing the run.

Known failing tests
-------------------

Each item is ``<testbench>/<config>/<test>``: reason.

None.

Features not yet built
----------------------

* Top-level retirement comparison (test plan, "Top-level retirement comparison"): in the
  error-injection tests (``top_err_*``) the access faults of injected errors are taken from the
  DUT, not predicted (the model holds no check bits); compute-hart trigger exceptions are
  followed by the scoreboard, not by the compute-hart model (which has no trigger registers);
  abstract writes of CSRs past mtval (register 41), and of dcsr, are not
  applied to the model; the context queue's shadow does not model a ``CONFIG`` write ignored
  while ``BUSY``; the SEU testbench does not compare retirements.
* QEMU comparison at the top level (test plan, "QEMU comparison of the top-level programs"):
  kernel windows of the compute harts of ``top_demo``, ``top_crc4``, ``top_bench_ipc1``,
  ``top_bench_ipc4``, ``top_dbg`` (harts 1 and up), ``top_err_poison`` and ``top_err_cache``
  (hart 0), one QEMU run per hart. Not compared, with the reference model only: the control
  core's streams at the top level (device and register accesses from the first lines of every
  program), the streaming tests (the memory agent's pattern, Zilsd), the interrupt tests, the
  multi-hart directed tests (progress stores into the DTCM inside the kernel loop, which
  QEMU's spike machine has no memory for), the restart tests and the error tests whose harts
  meet the injected error or read device registers; outside the windows, the start-up code
  and the reports of every compared hart. The ``qemu`` marks of ``top_dbg``, ``top_err_poison``,
  ``top_err_cache`` and the two IPC benchmarks ran against the DUT and QEMU in ``.ci/run`` of
  commit ``460dcbc`` (passed).
* Scan insertion: ``scan_en_i`` is reserved and unused.
* Compute harts' ``dcsr``: ``stepie`` is its only writable field; ``ebreakm``, ``ebreaku`` and
  ``step`` are built for the control core only, so an EBREAK on a compute hart always traps and a
  compute hart is single-stepped through the debug module's ``STEP`` only.
* Halt on reset applies to the release of ``NDMRESET`` only, not to ``rst_core_ni`` (the debug
  module is reset with it); the RISC-V debug specification's ``hartreset`` is not built.
* Checkpoint and rollback of a compute hart (next release): specified on the checkpoint page
  (recovery buffer, held stores, triggers, rollback sequence, registers, verification plan);
  no RTL, register, event or test exists yet.
* Redundant-thread mode (next release): not specified or built.
* Control-plane privilege: the control core's machine and user modes reach the peripheral
  crossbar alike (``SrcCtrl``); only a PMP region keeps user-mode code from the registers (the
  crossbar page, "Access rights").
* Access-rights tests at the top level: no top-level test runs the table of the crossbar page
  row by row, and no test sends a compute access out of the AXI4 manager and back through the
  subordinate (the subordinate's register firewall is tested in ``dv/tb/axi_sub``,
  ``sub_reg_fw``); the manager's AxPROT per client is checked in ``top_axprot`` only, where
  the compute clients and the debug module make no access.
* Watchdog per-hart timeout interrupt lines to the control core, the watchdog's pause under a
  debug halt, the protocol of ``sys_reset_req_o`` across a core-only reset, the context queue
  source reader's bounded wait against AXI4 subordinate traffic (and its broadcast figure under
  continuous subordinate traffic), and the hand-over after an abort recovered by a restart are
  not built.

Missed targets
--------------

* Layout (``make pnr``, synthesis page, "Layout of bringup-min, unit by unit"): 17 of the 20 units
  of ``PNR_UNITS`` were laid out at this release's RTL and constraints and passed every check
  (``idscp_axi_sub``, ``idscp_tcm``, ``idscp_tcm_port_mux``, ``idscp_intc``, ``idscp_emu``,
  ``idscp_cmp_frontend``, ``idscp_periph_xbar``, ``idscp_dbg``, ``idscp_hrc``, ``idscp_icache``,
  ``idscp_ctq``, ``idscp_wdt``, ``idscp_sync_2ff_tmr``, ``idscp_sysctrl``, ``idscp_top_glue``,
  ``idscp_periph_tag_echo``, ``idscp_axi_mgr``); ``idscp_ctrl_core``, ``idscp_cmp_pipeline``,
  ``idscp_lsu`` were not (the largest of them take one to three hours each and one at a time), so
  ``make pnr`` as a whole has not run and the release's layout checks are not shown for those
  units.

* Continuous integration: ``.ci/run`` (set-up, ``make lint``, ``make formal``, ``make elab``,
  ``make test``) on a clean clone with an empty HOME took 24 minutes on an 8-core machine
  (2026-12-21, commit ``f521bbb``: 885 passed, 0 failed, no known failure), within the aim of
  half an hour only because ``make coverage`` and ``make mutants`` are not in it (below), so the
  six-target run is not measured; with a layout on four of the cores it took 46 minutes
  (2026-12-20, 825 tests).

* Coverage (test plan, "Sign-off targets"): the full ``make test COVERAGE=1`` run was not made
  (the machine's load was 80 to 100), so the 90 % line and branch target has a figure only for
  ``rtl/emu`` (97.1 % of lines, 98.3 % of branches, its own testbench alone); ``make coverage``
  is not in ``.ci/run``.
* Mutants (test plan, "Sign-off targets"): ``make mutants`` is not in ``.ci/run``, the whole
  table has not been run in one pass on the current tree (its rows ran in batches, the last
  four on 2026-12-20), and its aim of about eight minutes is not measured.

Limitations found in review and by the tests
--------------------------------------------

* AXI4 ports across ``NDMRESET`` (integration guide, "AXI4 ports across NDMRESET"): the ports,
  on ``rst_core_ni`` only, sample the complex's outputs at the edge after the one that sets
  ``NDMRESET`` and ignore them then; the path from the ``NDMRESET`` flop through the complex's
  reset synchronizer and the reset pins to those inputs is a reset-domain crossing that the SDC
  does not constrain (reset paths are not timed before clock-tree synthesis). The ports learn the end of the complex's reset from ``u_sync_dbg`` in the top level's
  glue unit. An AW that the manager granted before the reset is completed with WSTRB-0 beats
  even where the client's data had reached the manager. A manager write burst cut by the reset
  with more beats than the write buffer holds is completed by the filler but no client issues
  one, so no test covers it; the manager alone has no testbench of the reset.

* Formal proofs and ``$onehot0``: Yosys's front end (``read_slang``) does not take
  ``$onehot0``; the TCM arbiter's assertions use ``$countones(x) <= 1`` for it, but the AXI4
  subordinate, its write path, the TCM bank and the TCM top still use ``$onehot0`` in
  ``IDSCP_ASSERT_EXPR``, so none of them could be given a proof as written.
* Load-store unit TCM turn (load-store unit page, "TCM turn"): both DTCM banks share one turn,
  so while a hart waits for one bank the other harts' accesses to the other bank wait too (a
  cost in throughput; every wait stays bounded).
* TCM reservation and the control core (TCM page, "Arbitration"): while a compute requester
  holds a bank's reservation, the control core's and the subordinate's partial writes to that
  bank wait, for at most that holding ((2 + *E*) *P* + 2 cycles for the compute data port,
  *E* its presentations that meet write-backs of corrected errors, or the 64-cycle time-out), so the control core's fixed
  priority is not absolute for sub-word stores. In the ITCM, grants in a compute holder's place
  let the control core's data and fetch ports lose two non-busy cycles in a row (one in a DTCM
  bank with single-word accesses), and up to six cycles in a row with write-backs of corrected
  words. The arbiter's registers (counts, holder, owed turns) are single
  flops: an upset there can delay a grant or move the reservation, within the same bounds, and
  is not reported.
* TCM turn and code in the ITCM (load-store unit page, "TCM turn"): a hart's bound there needs
  its replay loop *P* within ``TcmTurnTimeout`` (64 cycles). While ``cmp_d`` holds a
  reservation the ITCM grants the replay's fetches in a compute holder's place, so the loop
  stays short; before the holding, each such fetch waits as any compute fetch (2 +
  ``NumHarts`` *W*, *W* = *L* + 4 on an ITCM the control core fetches from), and at a
  starvation limit above the reset value 8 with all harts fetching from the ITCM the loop can
  pass 64 cycles. The turn then passes on between the hart's presentations and the page states
  no per-hart bound for that case (the port's count and reservation still progress); no test
  reaches it.
* TCM subordinate share (TCM page, "Arbitration"): the AXI4 subordinate is the last of the
  fixed group, and no bound is stated for it. Against a control core that fetches from the
  ITCM in every cycle it gets only the cycles its fetch port leaves, and grants in a compute
  holder's place take those too: in ``top_itcm_sub_stream`` at limit 1 with the control core
  at ``j .`` and the harts fetching from the ITCM, no ITCM beat of the stream completed in the
  8,000-cycle window (in both configurations; the bursts completed once the harts stopped). An
  SoC read of a TCM that the control core keeps busy can therefore wait without bound.
* Supervisory-path single registers left: system control's AXI4 window bases and TCM
  starvation limit, the crossbar's round-robin priorities, the untagged requester ports (load-store
  unit, AXI4 subordinate, debug module) and the crossbar's error-event registers are not
  triplicated (the crossbar page, "Triplicated state"); an upset there can move an AXI4 window
  until the next write, delay a grant, or change one response to a requester outside the control
  core or the content of one record. A first-stage flop of the fetch-enable synchronizer is
  outvoted but not reported (the common cells page), and is not a target of the SEU table.
* ``top_rst_refill``: no trial has another hart hit the set of the refill being cancelled
  (its other way); only the same way in other sets is reached at the top level, in both
  caches (the instruction cache's ``icache_cancel`` covers the same set).
* Divider claim turn: no test reaches a division killed at issue while another hart waits for
  the divider (``cmp_divissue``: hundreds of kills at issue in every line, none with another
  hart waiting), so the rule that such a kill leaves the claim turn where it was is checked
  only where no other hart competes for the turn.
* Supervisory voter event: two sources rising in the same cycle make one record (two syndrome
  bits); an upset that lands on a copy already disagreeing is not counted again.
* Peripheral crossbar: one request at a time is at each target (the target-side tag rule), so
  two requesters' back-to-back requests to one target are taken one per cycle only when the
  target answers in the cycle after acceptance; the watchdog (one access at a time) was already
  serial. The tag compare gates the slot's offer to the target (about four gate levels from the
  target's response flops); not synthesized.
* Formal proofs (test plan, "Formal proofs"): each block is proved at small parameters (the
  FIFO at depths 3 and 4 with 2-bit data, the round-robin arbiter at N = 4, the allocation with
  3 inputs and 2 or 3 banks), not at every instantiated size; the triplicated register's upset
  is made through copy A's injection input (any value) or a copy's reset pulse (the reset value
  only), not by an arbitrary value in copies B or C, which the voter's symmetry covers; the CDC
  handshake is proved with one reset for both domains.

* Triplication, logic in front of the flops: a triplicated register whose ``en_i`` is tied high
  (248 of the control core's original 2,274 voted bits) has no next-state select, and its three
  copies load the one next-state logic of the unit; a transient in that logic, or in copy A's
  voter whose ``q_o`` feeds it, is captured by all three copies and is neither outvoted nor
  counted. Only the state is triplicated (the common cells page, ``idscp_tmr_reg``); the
  netlist check accepts a shared D net for those bits only.
* Triplication, counting granularity: ``mtmrerr`` and the TCM's voter events count per
  register (the control-core page, "Counting rule"): a new upset of another bit or copy of a
  register that already disagrees (a copy stuck at a wrong value), or of the same register in
  the cycle after its first upset, is not counted. Counting per bit would need a history flop
  per voted bit.
* Triplication, other reporters: the context transfer queue reports one voter event per cycle
  with a disagreement (a level), so a stuck copy there repeats an event every cycle, and its
  disagreements are not counted per register; the TCM port multiplexer's voter is reported by
  the top level as a level per cycle with ``ErrSrcCtrlVoter`` and syndrome 0xFE, not as
  ``ErrSrcTcmVoter`` edges.
* Per-copy resets: the flops of the core domain that are not triplicated all reset from
  ``rst_core_tmr_n[0]``, so a transient in that voter resets all of them. The unit testbenches
  of the control core, the context queue and the TCM tie ``rst_tmr_ni`` to one reset; distinct
  per-copy resets are exercised only by the cell test ``rst_sync_tmr`` and at the top level.
* A write of ``mtmrerr`` wins over the count of new disagreements of the same cycle, which is
  then lost (as specified).
* The voters of copies B and C of a register whose ``en_i`` is tied high drive only
  ``mismatch_o``; as library cells they stay in the netlist (two majority cells per such bit).
* Synthesis of single units (synthesis page, "Last runs of single units"): ``idscp_tcm`` at
  the current RTL (+141.1 ps; runs of the grants in a compute holder's place: +164.2 ps, +92.3
  ps with the DTCM holding's term, then +141.1 ps with the request multiplexer's select off the
  fixed grants; laid out at +163.0 ps) and,
  at their last runs before this release's port constraints, ``idscp_cmp_core`` (+177.7 ps, to
  its testbench-only ``trace_o``), ``idscp_lsu`` (+157.2 ps, the next item) and
  ``idscp_axi_mgr`` (+171.1 ps) are below the +250 ps margin alone, the last three and the TCM
  on port-to-port paths that spend 60 % of the period on the two port budgets. The whole top
  meets it in both configurations at the current RTL (+431.1 ps server-main, +465.2 ps
  bringup-min).
* Layout unit by unit (synthesis page, "Paths the unit-by-unit layout leaves unchecked"): the
  paths between units (each half held only to its port budget, which together allow more than
  a period), the wires between units, the top level's combinational merges, the reset
  distribution from the glue unit and the skew between the units' clock trees are not placed,
  routed or timed after placement; the compute core's own ``hart_rst_q`` flops are in no laid-out
  unit.
* Data-cache scrubber: a double error that stays in the RAM (stuck cells) is reported as a
  correctable event at every sweep that finds the refilled line failing again; only a
  lookup's second failure escalates it to uncorrectable with a poison fault.
* Cache scrubbers: the data of an invalid line is not checked (an invalid line keeps no valid
  data parity or codes), and a second upset in the same checked word group of a line whose
  first upset invalidated it is not reported (the refill rewrites it).
* Cache scrubbers at the top level: they are on from reset. ``top_err_cache`` expects its
  injected cache errors to be logged with requester ``{SrcHart, 0}``, which a scrubber read of
  that set finding the error first would change; it passes at the runner's seeds (``.ci/run``
  of 2026-12-19, commit ``2771e71``, with ``top_scrub``, ``top_fepar`` and the SEU sample's
  predictor lines), but its check depends on that order.
* Test runner: a testbench build that passes ``BUILD_TIMEOUT_S`` is reported as failed, but
  its make and compiler processes keep running; on 2026-12-19, with the machine at a load
  average near 80, a rerun then built into the same folder at the same time and both failed.
* Context transfer queue: a write into the source buffer of a busy source-reader hand-over
  (forbidden to firmware by the queue page, "Source reader", "Buffer ordering") is neither
  refused nor reported by the hardware; the hand-over then carries old or new words depending
  on the cycle. Only the top-level testbench checks the rule (``tb_top_ctx_src.svh``, every
  test).
* Streaming with word loads: the register-pair kernel meets the streaming target (test plan,
  ``stream_bytes_per_cycle``), but the same stream with ``LW`` (``BENCH
  stream_lw_bytes_per_cycle``, no target) measures 1.775 bytes per cycle (``make bench``), 2.126
  before the data cache's LRU replacement: a word load moves 4 bytes per issue slot, and the four
  harts' regions map to the same sets of the two ways, a cyclic pattern for which LRU evicts the
  line needed next. The load-store unit alone takes one request per cycle, so word loads reach
  at most 4 bytes per cycle there (measured: 3.964); ``lsu_stream`` measures the target with
  8-byte loads (4.128).
* Data cache: a design review reported that a load right after a store hit to a word with a
  corrected single-bit error returned stale data (``d581d12d`` read where ``cafe0000`` had been
  stored). Not reproduced. ``lsu_ecc_store`` and ``lsu_ecc_stress`` did not, nor does
  ``lsu_ecc_b2b`` (test plan: the error in the stored word, in the other word of its 8-byte
  block, in word 0 by the refill or in the tag; the store and its loads from one hart or two,
  the first load in the next cycle or one idle cycle after the store's answer; a refill of the
  same set in flight, a prefetched line, the store buffer full, a second store behind it for
  the write-pipeline forwarding; byte to 8-byte stores, word and 8-byte loads), which passes
  in both configurations at the runner's seeds with every load checked against the model. A
  reading of the store-hit ECC path (the store's write dropped, the line invalidated with the
  lookups of the next two cycles masked, the refill held behind the store's buffer entry, the
  per-word forwarding, a refill granted between the store and the load) found no gap. On a
  copy of the design without the lookup's mask of the ways invalidated in the current cycle 1
  (a load right behind such a store then hits the line whose store write was dropped),
  ``lsu_ecc_b2b`` fails by a checked value (server-main, seed 1: an 8-byte load's ``rdata_hi``
  ``9145dd21``, model ``20598036``), and so do ``lsu_ecc_store`` and ``lsu_ecc_stress``: the
  stimulus reaches the case, and the reported load is not explained by it. The report stays
  open until its stimulus is known.
* Compute front end: a writeback flush without a redirect (a debug halt by a trigger) leaves
  the branch update of the one younger instruction then in MEM in the committed return stack
  and history, which the debug resume restores; no committed test checks the committed
  history directly, nor the committed return stack beyond the entry indices and predictions of
  ``fe_ras_parity`` (the front-end unit page, "Status").
* Compute front end, predictor parity: a double-bit upset of an entry, row or return-stack
  entry is not detected. An upset of a BTB entry that the next write replaces before a lookup
  is never reported (masked), nor is one of a return-stack entry that leaves its stack unused:
  popped from the resolved or committed stack (those pops read no entry), dropped by a hart
  reset, overwritten by a restore or a push (an injected entry included), or older than the
  first bad entry that a restore's cut drops.
* Compute front end, return-stack events: the harts share one event output with a one-event
  wait register per hart (front end page, "Error events"), so a second failed check of a hart
  within ``NumHarts`` - 1 cycles of its first, while that first still waits (two upsets), is
  not logged.
* Compute front end: the prediction accuracy of ``fe_random``'s loop-heavy stream is printed
  only; its random loops, call depths beyond the return stack and random pipeline timing give
  no derivable bound (the bounds are checked by ``fe_accuracy`` on a fixed kernel).
* Compute issue: the EX mispredict still removes its hart from the issue arbiter of the same
  cycle (compute pipeline page, "Timing of each stage": branch compare, arbiter and the 4:1
  head select, about 2.3 ns estimated, the longest IS path); the issue fields moved only the
  head decode off that path. Not measured at the whole top.
* Compute issue: a hart whose WB instruction sent a load-store request yields the issue slot to
  any other ready hart, since the response may flush it; alone it still issues, and that issue
  is dropped when the response flushes the hart. When the other ready hart is removed by a
  mispredict in the same cycle, the slot goes unused.
* Register targets that never answer: the peripheral crossbar abandons a target's oldest
  request after ``RspTimeout`` = 256 cycles (err to its requester, one record), withdraws a
  request the target never took, and drops the late answer by its target-side tag; later
  accesses to the same target work (the crossbar page, "Response time-out"; ``xbar_timeout``).
  At the top level no target keeps a tag of its own: each gets the crossbar's tag back from an
  ``idscp_periph_tag_echo``, which is exact while every target answers within its bound. A
  target fault that answers after the time-out and after taking a new request would have its
  old answer taken for the new request's. The top level has no test of the crossbar's time-out
  (no target there can be made to stay silent without a force; the unit testbench covers it).
  The control core's own time-out (``mtimeout``) still ends a wait first when it is set below
  256. An AXI4 request already presented is never withdrawn; the core's time-out covers only
  the wait for its response.
* Peripheral crossbar: the tagged requester's response path (rank among same-cycle arrivals,
  write-pointer add, buffer entry select) is estimated at about fifteen gate levels; the
  crossbar alone was not synthesized at this RTL (the whole top meets the margin, every path
  included).
* Data cache: a store lost to a store-buffer parity error is visible to loads answered before
  the entry is dropped (from the store's cache write on); loads answered from the drop's error
  event on replay until the invalidation sweep has ended.
* Load-store unit and compute pipeline: a double-bit error of a data-cache load hit is answered
  with the data-like ``retry`` (load-store unit page, "Data cache"); the pipeline withdraws the
  load and asks for its redirect one cycle later through the debug resume's port, so the branch
  update of a younger instruction of the hart can reach the front end's committed history and
  return stack before that redirect (a prediction cost, as after a debug halt by a trigger; not
  measured). The unit alone shows no path from the data RAM to ``replay``, ``fault`` or
  ``poison``.
* Load-store unit timing (synthesis page, "Load-store unit", the unit alone, 2026-12-20): the
  worst path, ``hart_cancel_i`` through the decision's cancel gating and the load alignment
  into the sign-extension bits of ``lsu_rsp_o``, has +157.2 ps with the TCM turn (+177.6 ps
  before it, +213.9 ps before the data cache's row registers) with the unit constraints' 750 ps
  port delays at both ends, below the +250 ps margin; the data RAM reaches the response with
  +298.8 ps. The whole top at this RTL meets the margin (synthesis page, "Whole top level").
* Uncached accesses: a register parity error found on the re-issue of a device or peripheral
  access stops the hart after the access was performed (the instruction never retires); the
  hart then needs a restart, which discards its context. Found by reasoning, not tested.
* Debug halt of a compute hart with a device access outstanding: the halt waits until the
  access's instruction retires (load-store unit page, "Uncached accesses"), so a device-window
  read or write that never gets its AXI4 response keeps the hart from halting (the AXI4 port has
  no response time-out; a register-bus access is ended by the crossbar's time-out); a hart
  restart recovers it. The control core's halts with a device access outstanding were not
  analysed.
* Load-store unit: a TCM store, SC or AMO sent in the cycle after an access of the same hart
  (back to back) is not sent to the TCM and replays with a wake in the next cycle, so that a
  request the unit must discard has no TCM side effect; loads are sent (load-store unit page,
  "Request after a replay or fault"). A discarded TCM load's read may report an ECC error of
  the word it read.
* A compute-hart store to ITCM addresses 0x0 to 0x1C was reported by the load-store unit's
  testbench to raise no firewall event. Not reproduced: at the TCM's ports ``tcm_fw_low`` refuses
  and reports every compute write of every size and every AMO to 0x00-0x3C, and the load-store
  unit's testbench with the TCM subsystem, in a scratch copy with 192 stores of every size by
  all harts to 0x00-0x3C, saw 192 faults and 192 firewall events. The load-store unit decodes
  those addresses as ITCM and sends plain stores to the TCM. Those addresses are what that
  testbench's generator makes from an unset hot-line table (zero plus 0 to 7 words); an AMO, LR
  or SC there faults in the load-store unit without reaching the TCM (as the load-store unit
  page specifies), so it raises no firewall event, which that testbench accepts. The original
  stimulus is not known.
* Watchdog: the register interface's wait for the always-on side is bounded by a fixed 64
  core cycles (the watchdog page, "Behaviour across an always-on reset"), sized for the
  specified 4:1 clock ratio: with ``clk_aon`` much slower than specified every crossing access
  would be answered with code 7. An access answered with code 7 after the time-out (not after
  a reset) may still be performed once ``clk_aon`` runs again; firmware reads back.
* Watchdog reset-domain crossing: the handshake cell's proofs (``dv/formal/cdc_handshake``)
  cover the source user's reset at any time; an always-on reset alone (the interface reset
  cell, the destination's guard, the register interface's confirm cycle) is checked by
  simulation with the testbench's timing model (``wdt_aon_reset``, ``wdt_rst_window``), not
  proved. The request flop of the request handshake can go metastable when the core reset
  asserts inside the setup window of the hand-over edge; it has a clk_core cycle to resolve,
  and either value hands over a whole access or none.
* ``syn/idscp.sdc`` has no exception for the always-on inputs into ``clk_core``, on the
  reasoning that under the case analysis of ``test_mode_i`` no path from ``rst_aon_ni`` or
  ``mtime_tick_i`` ends in clk_core (the synthesis page, "Settings"); ``make synth`` of the
  whole top at the current RTL passes ``check_setup`` with no unclocked or unconstrained pin in
  both configurations.
* ``make synth UNIT=<module>`` fails its triplication check on a unit without triplicated
  state (the watchdog: "no triplicated register or reset synchronizer found"), after its
  timing report is written.
* The watchdog's refused accesses are logged twice: by the crossbar (``ErrSrcPeriph``) and by the
  watchdog (``ErrSrcWatchdog`` access record). A write-through store that receives SLVERR or
  DECERR is likewise reported by the load-store unit and by the AXI4 manager.
* AXI4 manager: the clients with response buffers (control core, debug module) are limited to
  single-beat accesses, and their responses take one more cycle. A write burst of more than two
  beats whose later beats arrive late still holds up the W channel behind it (its AW is issued
  with two beats buffered); no client of the complex writes bursts.
* The corner case "poison arriving for a load that a mispredict is flushing" cannot occur: a
  wrong-path load never reaches the memory system (branches resolve in EX, loads issue in MEM
  behind them). ``top_err_wrongpath`` arms poison for a load on a mispredicted path and checks
  that it is taken only on the correct path.
* ``BENCH ctq_broadcast_cycles`` is measured with the harts running a loop and with the harts
  waiting in WFI; a hart held quiesced by the hart run controller does not fetch its restart pc
  until firmware clears ``QUIESCE``, so that case is not measured.
* Corner cases at the top level: "an abort mid-broadcast after one hart has consumed half the
  context" is covered at the top level by ``top_rst_held`` and ``top_rst_sw`` (step 3) with every
  hart consuming alike, not with one hart at half and the others at none, and no top-level test
  compares every register of every hart with the context after the abort (the retirement
  comparison checks the registers a hart uses). "A scrubber write-back colliding with a
  control-core store to the same word" is covered by the TCM subsystem's ``tcm_scrub_collide``
  only, not at the top level.
* Top-level expected values still taken from the design: with ``dut_faults`` (the ``top_err``
  tests) an access fault at the model's pc is entered as the design reports it, not predicted
  from the injection; an interrupt the model finds enabled and pending is not required to be
  taken; ``mtmrerr`` and the loads of the shared mailbox block (a volatile range) take the
  design's value.
* SEU campaign, logging rule: the full campaign of the earlier sampling (``make seu``, 2,000
  sampled runs, bringup-min, 2026-12-19, before the cache scrubbers) ended with a failure of its
  logging rule on one latent data-cache upset. The present method (four faults per (bit, frame)
  pair, array upsets at any word of any way and hart at a random cycle, the error event
  required to name the upset's index) has run as a reduced campaign only (test plan, "SEU
  campaign"); the full campaign has not been run with it, so its logging rule and P_FAIL
  figures at full size are not yet shown.
* SEU campaign, method: four faults per (bit, frame) pair, at cycles spread over the frame,
  stand in for the method's "large amount" of faults per frame; a pair whose critical cycles
  the four miss counts as not critical, so P_FAIL leans low against the method's bound, and
  (bit, frame) pairs are sampled, not swept (the interval is the sampling's only).
* SEU campaign, arrays: the resolved and committed return stacks of the harts are not upset
  (their entries are read only by restores, which the testbench does not watch). The data
  cache's data event does not name the way (its address names the set and word), so for that
  array the logging rule checks the set and the word only. The array class's P_FAIL draws the
  instance uniformly, not in proportion to its bits, so it is not a per-bit figure over all
  arrays.
* SEU campaign, logging rule: the full campaign (``make seu``, 2,000 sampled runs,
  bringup-min, 2026-12-19, before the cache scrubbers) ended with a failure of its logging
  rule on one latent data-cache upset, and the array-only campaign after the cache scrubbers
  (``dv/scripts/seu_campaign.py --no-build --jobs 2 --frames 10 --ctrl-per-frame 0
  --cmp-per-frame 0 --ctq-per-frame 0 --array-per-frame 6 --seed 7``) on one latent
  register-file upset. Both caches and the register files now have a background scrubber, the
  SEU testbench gives an unlogged upset one full sweep of each after the end, and that
  array-only campaign, rerun with the register-file scrubbers, logged, saw rewritten or found
  dead every one of its 60 upsets (test plan, "SEU campaign"). The full campaign has not been
  rerun since the scrubbers, so its logging rule is not yet shown to pass; nor has any
  campaign run with the return-stack array (``ras``), which only the sample line
  ``top_seu_arr_ras`` has upset. Sampling within each frame replaces the method's
  every-bit-in-every-frame sweep. The array upsets reach way 0 of each cache and the register
  files of harts 0 and 1 only; the campaign's register-file draws reach the words, not the
  valid-bit copies (a sample line and a unit test cover those).
* SEU campaign: an array upset is made on a word as it is read; a read whose result the cache
  discards (a miss, a replayed access) checks nothing, so such an upset is logged only at a
  later read, or never when the design rewrites the word first (reported as masked, which the
  logging rule accepts).
* SEU campaign: a compute hart that takes an unexpected trap after an upset reports it through
  the compute image's tohost, which ends the run before the watchdog can restart the hart, so
  such a run counts as failed after recovery too (the fetch-PC upset of the reduced campaign in the
  test plan).
* Debug single step and ``dcsr.stepie``: every step ending halted (also onto a register parity
  stop) and the step's interrupt masking are tested in the core testbenches only
  (``cmp_dbg_perr``, ``cmp_stepie``, ``ctrl_stepie``); there is no top-level test through the
  debug module yet (a compute hart stopped by a parity error needs a hart restart before a
  top-level program can finish). A halt request that comes while a compute hart's resume waits
  for its redirect is taken after the grant, not before it.
* The new ``stepie`` registers (``u_debug.u_stepie_q`` of the control core, ``stepie_q`` of each
  compute hart's run state) are not yet in the generated SEU and voter-injection target
  tables (``make seu-targets`` was not rerun), so ``ctrl_tmr_inject`` and the SEU campaign do
  not upset them.
* Assertions of the combinational cells and stages (``IDSCP_ASSERT_COMB``): the known-value
  checks act only in a four-state simulator (Verilator is two-state); with no valid input,
  the invariants are limited to those true for every input. An invariant of the register-read
  stage's second parity flag was wrong for inputs of an empty stage and was removed.
* QEMU stands in for Spike as the independent instruction-set simulator. Programs whose
  behaviour is outside QEMU's model (the RV32E register limit, trapping misaligned accesses,
  poison, the firewall, testbench devices, interrupts) are compared with the reference model
  only.
* Debug enable: ``dcsr.ebreakm`` / ``ebreaku`` left set by the debugger when ``dbg_en_i`` falls
  still make the control core halt at an EBREAK, and the disabled port then resumes it at the
  EBREAK, which halts again: the core loops on that instruction until ``dbg_en_i`` rises. A
  halt request pending when ``dbg_en_i`` falls is withheld, not dropped. Found by reasoning, not
  tested.
* Timebase: ticks of ``mtime_tick_i`` are counted in the core domain, so ticks that arrive while
  the complex is in reset are lost, and the pulse synchronizer's source flop (always-on reset)
  can add one tick at the release of a core-only reset; mtime restarts from zero at that
  reset anyway. Ratios of clk_core to clk_aon other than 4:1 are not tested.
* Driver coverage: the top-level programs exercise ``idscp_tcm_init_wait``,
  ``idscp_doorbell``, ``idscp_intc_msip``, ``idscp_set_windows``, ``idscp_hart_release``,
  ``idscp_hart_hold`` (of a running hart in ``top_demo``, of a hart in reset in ``top_integ``),
  ``idscp_hart_status``, and ``idscp_hart_restart`` with and without hold and
  ``idscp_hart_restart_release`` (``top_rst_pc``); the watchdog, interrupt claim, error-record
  and context hand-over functions are built with ``-Werror`` for both cores but run in no
  test. The product start-up code and linker scripts are linked (``make -C sw product``) but
  not run.
  ``idscp_hart_hold``'s forced reset after a quiesce time-out is not tested.
* The integration guide's table of logical memories was read from an elaboration of the asap7
  wrappers, not generated; a change of an array's shape must be copied into it.
* The SEU target table and campaign predate the SoC-facing registers (``DOORBELL``,
  ``TIMEBASE_CTRL``, ``DBG_CTRL``, the control core's ``dcsr`` control, the debug TCM
  multiplexer's routing flop) and the compute core's boot-pc registers (``hart_boot_pc_q``):
  those flops are not upset. Synthesis and timing have not been
  rerun with them; the debug TCM multiplexer adds one 2:1 select ahead of the subordinate's
  input of the TCM sub port.
* Runs of the SoC-facing tests on this branch. With the testbench and RTL of the branch head
  (built outside the runner at ``-O0``, because the runner's ``-Os`` build did not finish on
  the loaded machine): ``top/bringup-min/top_integ`` (407 checks) and
  ``top/bringup-min/top_ndm`` (212 checks) passed. With the testbench built at ``919b18b``
  (same RTL, the tests' first version): ``top/bringup-min/top_irq`` passed (with the
  sleeping-output check); the simulations of ``top_dbg`` (both configurations, with the
  halted-output checks) and ``top/bringup-min/top_demo`` (with the driver) passed, but their
  QEMU comparison could not run (``qemu-system-riscv32`` is not installed on the machine), so
  those tests count as failed; ``top/server-main/top_integ`` failed on its first fill bound
  (the boot load's first burst goes to the ITCM, whose fill ends at 8,192 cycles, before the
  DTCM's 16,384) and ``top/server-main/top_ndm`` on reading ``TCM_INIT_STATUS`` before the
  DTCM's fill ended; both are corrected in the testbench and not rerun in server-main. No
  planted-bug copy of the design was run against the new checks (their builds did not finish).
* ``top_integ``'s check that holding a hart in reset does not release it (no compute
  retirement) does not catch the driver's old ``idscp_hart_hold``: run with the old driver it
  still passes, because the old code set ``QUIESCE`` in the same write that cleared ``RST``, so
  the briefly released hart issued nothing (and the program's read of ``HART_CTRL.RST`` after
  the hold passes with both versions). No test shows the fix; a check of the hart's fetches or
  of ``HART_STATUS.RUNNING`` during the hold is not written.
