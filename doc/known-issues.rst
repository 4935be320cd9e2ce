Known issues
============

One line and a reason per item. This list is the single place where a missing feature, a failing
test or a missed target is recorded; ``dv/run_tests.py`` reads the "Known failing tests" section
and reports those tests as known failures instead of failing the run.

Known failing tests
-------------------

Each item is ``<testbench>/<config>/<test>``: reason.

* ``cmp_core/server-main/cmp_mispred4``: the four harts' mispredicts overlap in 19 cycles of the
  run against the test's required 20 (``MispredMinCycles``): with the front end's registered
  fetch request and the pipeline's new issue rules the harts drift out of step sooner; the
  stimulus, not the check, needs strengthening.
* ``seu/bringup-min/top_seu_cmp_fetch_pc``: the sample's fixed upset (bit 3 of hart 0's fetch
  pc at cycle 60,000) makes the fetch pc disagree with the front end's request register chosen
  a cycle ahead, so the front end's ``ReqIsHartState`` assertion fires two cycles later and
  stops the run before an outcome is classified (the campaign runs compute-core upsets past
  assertion messages; this sample does not). Seen in the run of 2026-12-19 after the
  banked register file and the new cache RAMs; earlier runs of the same line ended at the
  testbench watchdog (the hart in a WFI it never left) or, before that, with a wrong CRC at
  cycle 126,045.
* ``lsu/server-main/lsu_stream``: the load-store unit alone, four streams at 20-cycle AXI4
  latency, measures 3.964 refill bytes per cycle against the specified 4 (``make test``, at the
  runner's seed; ``.ci/run`` of 2026-12-19); the four streams are 32 KB apart and compete for
  the same sets of the two ways. The streaming target itself is met at the top level by the
  register-pair kernel (test plan, ``stream_bytes_per_cycle``).

Features not yet built
----------------------

* Top-level retirement comparison (test plan, "Top-level retirement comparison"): in the
  error-injection tests (``top_err_*``) the access faults of injected errors are taken from the
  DUT, not predicted (the model holds no check bits); compute-hart trigger exceptions are
  followed by the scoreboard, not by the compute-hart model (which has no trigger registers);
  abstract writes of CSRs past mtval (register 41), and of dcsr, are not
  applied to the model; the context queue's shadow does not model a ``CONFIG`` write ignored
  while ``BUSY``; the SEU testbench does not compare retirements.
* QEMU comparison at the top level: only the compute harts' CRC32 work of ``top_demo`` and
  ``top_crc4`` (one QEMU run per hart); the control core's streams and the other top-level
  programs (restart, interrupt, debug, error and multi-hart directed tests, whose harts depend
  on the control core's registers and timing) are compared with the reference model only.
* Predictor arrays: no parity, so ``ErrSrcBtb`` is never raised and the predictor's injection
  register (``INJ_CTRL`` index 13) completes with no effect (a corrupted entry only costs a
  mispredict).
* Scan insertion: ``scan_en_i`` is reserved and unused.

Missed targets
--------------

* Setup margin at 400 MHz: the specification's synthesis target for this release is a worst
  setup slack of at least +250 ps before placement in both configurations. ``make synth`` of the
  whole top (synthesis page, "Whole top level, 2026-12-19"): bringup-min +355.3 ps at commit
  ``c1689c5`` (met); server-main -118.0 ps at the start of the day (commit ``727d9e6``, before
  the fetch request moved onto flops), and -648.2 ps (TNS -33,385 ps) at commit ``c1689c5``:
  missed. The worst paths now end at the write-mask pins of the instruction cache's new masked
  metadata macros, where one unbuffered net drives each half-row's 28 mask pins; the mask
  should leave per-bit flops. Units alone after the day's changes
  (server-main): ``idscp_cmp_core`` +291.1 ps, ``idscp_cmp_frontend`` +708.9 ps, ``idscp_tcm``
  +311.1 ps, ``idscp_ctrl_core`` +189.2 ps, limited by the testbench-only ``trace_o`` (every
  other endpoint +278.5 ps).

* Continuous integration: ``.ci/run`` (set-up, ``make lint``, ``make test``, ``make elab``) took
  17 minutes on an 8-core machine (1,016 s, 2026-12-19), against the aim of ten; most of it is
  the C++ build of the testbenches and the top-level tests' run time.

Limitations found in review and by the tests
--------------------------------------------

* RAM wrappers: ``idscp_ram_2p`` and the new ``idscp_ram_2p_mask`` (the simulation models and
  the asap7 versions) repeat the same tiling and read logic; the unmasked RAM could be the
  masked one with a full mask. Not merged yet: the SEU and register-file tests name the RAM
  instances' arrays by hierarchy path.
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
  line needed next.
* Data cache: a design review reported that a load right after a store hit to a word with a
  corrected single-bit error returned stale data (``d581d12d`` read where ``cafe0000`` had been
  stored). Neither ``lsu_ecc_store`` nor ``lsu_ecc_stress`` (every hart, prefetch running,
  lines of four tags in the same sets so that refills replace lines being stored to, repeated
  injections into refills, prefetch refills and store hits, stores of every size) reproduces
  it, on the design before or after the line-wide arrays; a second reading of the store-hit
  ECC path (the store's write dropped, the line invalidated with the lookups of the next two
  cycles masked, the refill held behind the store's buffer entry, the write-pipeline
  forwarding per word, a refill granted between the store and the load) found no gap. The
  report stays open until its stimulus is known.
* Load-store unit: one parked uncached result per hart: an uncached access interrupted before
  its replay, whose handler is itself interrupted in an uncached access (nested interrupts), is
  performed again. A parked result whose access is never replayed is taken by the hart's next
  equal access.
* Compute front end: a writeback flush without a redirect (a debug halt by a trigger) leaves
  the branch update of the one younger instruction then in MEM in the committed return stack
  and history, which the debug resume restores; no committed test checks the committed return
  stack and history directly (the front-end unit page, "Status").
* Compute front end: the prediction accuracy of ``fe_random``'s loop-heavy stream is printed
  only; its random loops, call depths beyond the return stack and random pipeline timing give
  no derivable bound (the bounds are checked by ``fe_accuracy`` on a fixed kernel).
* Compute issue: a hart whose WB instruction sent a load-store request yields the issue slot to
  any other ready hart, since the response may flush it; alone it still issues, and that issue
  is dropped when the response flushes the hart. When the other ready hart is removed by a
  mispredict in the same cycle, the slot goes unused.
* Register targets that never answer: the control core abandons such an access after
  ``mtimeout`` cycles and the peripheral crossbar lets it go on to other targets with other tags
  (the control-core page, "Access time-out"; the crossbar page, "Outstanding requests";
  ``top_xbar``). Its next request to the same target waits in the crossbar until the late
  response has come, so it times out before acceptance (an access fault and a record each, no
  hang). After four abandoned accesses with no late answer the core itself holds register
  requests back. The other requesters (the load-store unit, the AXI4 subordinate, the debug
  module) keep one request outstanding and have no time-out of their own: a target that never
  answers holds such a requester until it answers. An AXI4 request already presented is never
  withdrawn; the time-out covers only the wait for its response.
* Peripheral crossbar: the tagged requester's response path (rank among same-cycle arrivals,
  write-pointer add, buffer entry select) is estimated at about fifteen gate levels and has
  not been synthesized for timing.
* Data cache: a store lost to a store-buffer parity error is visible to loads answered before
  the entry is dropped (from the store's cache write on); loads answered from the drop's error
  event on replay until the invalidation sweep has ended.
* Load-store unit timing: the response's ``replay`` is the last gate after the SECDED decoder's
  double-bit flag of a load hit, so the pipeline's retire decision still follows the data RAM
  and the decoder (every other response bit and every side-effect enable is decided from
  registered state and the tag compare). Not synthesized since.
* Load-store unit: an 8-byte (Zilsd) DTCM access takes two issues, one 32-bit word each (the
  DTCM takes 32 bits per access), so it is not atomic with respect to the control core's and
  the AXI4 subordinate's DTCM writes, and it costs a replay.
* Load-store unit: a TCM access sent in the cycle after an access of the same hart (back to
  back) is not sent to the TCM and replays with a wake in the next cycle, so that a request the
  unit must discard has no TCM side effect; back-to-back TCM accesses of one hart cost a replay.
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
* The watchdog's refused accesses are logged twice: by the crossbar (``ErrSrcPeriph``) and by the
  watchdog (``ErrSrcWatchdog`` access record). A write-through store that receives SLVERR or
  DECERR is likewise reported by the load-store unit and by the AXI4 manager.
* Interrupt controller: a claim within two cycles after a claim or completion by the same context
  can return 0 while another source is eligible; ``meip`` stays high and the next claim returns
  it.
* Watchdog: an always-on reset alone (without a core reset) during a register access leaves that
  access unanswered; the integration guide asks for the core reset with it.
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
* SEU campaign: the full campaign (``make seu``, 2,000 sampled runs, bringup-min) ran on
  2026-12-19 (figures in the test plan, "SEU campaign") and ended with a failure of its logging
  rule: one data-cache data upset, made on a read whose result the cache did not use, was not
  read again before the run ended, so it was neither logged nor rewritten (the data cache has
  no scrubber: an upset of a line never read again stays latent). Sampling within each frame
  replaces the method's every-bit-in-every-frame sweep. The array upsets reach way 0 of each
  cache and the register files of harts 0 and 1 only; a register-file upset hits read port A's
  register of that cycle, which the hart may not be using.
* SEU campaign: an array upset is made on a word as it is read; a read whose result the cache
  discards (a miss, a replayed access) checks nothing, so such an upset is logged only at a
  later read, or never when the design rewrites the word first (reported as masked, which the
  logging rule accepts).
* SEU campaign: a compute hart that takes an unexpected trap after an upset reports it through
  the compute image's tohost, which ends the run before the watchdog can restart the hart, so
  such a run counts as failed after recovery too (the fetch-PC upset of the reduced campaign in the
  test plan).
* QEMU stands in for Spike as the independent instruction-set simulator. Programs whose
  behaviour is outside QEMU's model (the RV32E register limit, trapping misaligned accesses,
  poison, the firewall, testbench devices, interrupts) are compared with the reference model
  only.
