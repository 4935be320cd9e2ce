Known issues
============

One line and a reason per item. This list is the single place where a missing feature, a failing
test or a missed target is recorded; ``dv/run_tests.py`` reads the "Known failing tests" section
and reports those tests as known failures instead of failing the run.

Known failing tests
-------------------

Each item is ``<testbench>/<config>/<test>``: reason.

* ``cmp_core/cmp_zl_pair`` (both configurations): the reference model does not yet implement
  LD and SD, so it traps them as illegal instructions where the pipeline executes them (the
  program's own checks pass when the model comparison is left out).
* ``cmp_core/cmp_zl_pair_one_hart`` (both configurations): the same program on a hart alone,
  the same reason.
* ``seu/bringup-min/top_seu_cmp_fetch_pc``: with the compute pipeline's new timing, the
  sample's fixed upset (bit 3 of hart 0's fetch pc at cycle 60,000) sends the hart along a
  wrong path into a WFI it never leaves, and the control-core program's wait for its result
  (400,000 polls) outlasts the testbench's 3,000,000-cycle watchdog, so the run ends as a
  watchdog failure instead of a classified outcome (run by itself: the watchdog ended it after
  802 s; in the runner it hit the 900 s limit first). Before these changes the same upset gave
  a wrong CRC and the run ended at cycle 126,045.
* ``lsu/server-main/lsu_stream``: the load-store unit alone, four streams at 20-cycle AXI4
  latency, measures 3.996 refill bytes per cycle against the specified 4 (``make test``, at the
  runner's seed); the four streams are 32 KB apart and compete for the same sets of the two
  ways.

Features not yet built
----------------------

* Register-pair loads and stores (the Zilsd extension): the compute pipeline decodes, issues,
  forwards and writes LD and SD, but the load-store unit does not yet serve 8-byte requests
  (``rdata_hi`` is zero), so they work with the core testbench's load-store model only; the
  streaming target below needs them.
* Back-to-back memory operations: the compute pipeline sends a hart's younger request in the
  cycle of the response to its older one, but the load-store unit does not yet discard a
  request received in the cycle of a replay, fault or FENCE.I response to its hart, so at the
  top level such a request is performed and then performed again after the flush: an AMO or
  a device-window access takes effect twice, and a replayed load can return the data of the
  younger store to the same address (data corruption until that side lands).
* SEU time-frame campaign: ``make seu`` and its fixed sample in ``make test`` (``dv/tb/seu``)
  exist; the full campaign has not been run (a reduced 30-run campaign was: control core 0 of 10
  failed, compute core 2 of 20), and the compute core's P_FAIL after watchdog recovery is not
  built. The compute-core targets are bringup-min flop positions only, and arrays kept as
  memories are not targets.
* The top-level testbench checks each hart's results, not its retirements: no per-hart
  comparison with the reference model at the top level (the core testbenches have it), so the
  random debug halts of ``top_dbg`` are checked by final results and each step's effect only.
* The unit testbenches' own models of the load-store unit, the TCM and the AXI4 subordinate
  still decode regions with the design's package function; the reference model no longer does.
* Predictor arrays: no parity, so ``ErrSrcBtb`` is never raised and the predictor's injection
  register (``INJ_CTRL`` index 13) completes with no effect (a corrupted entry only costs a
  mispredict).
* Scan insertion: ``scan_en_i`` is reserved and unused.

Missed targets
--------------

* Streaming loads at 20-cycle AXI4 latency: 2.126 bytes per cycle at the top level against the
  specified 4 (``make bench``, ``BENCH stream_bytes_per_cycle``). The compute pipeline issues at
  most one instruction per cycle across all harts and a load moves at most 4 bytes, so the
  target needs a load in every cycle; the streaming kernel's loop overhead and the replay of
  each missing load keep it near half of that. The load-store unit alone reaches 3.996 (see
  ``lsu_stream`` above). The planned fix is register-pair loads (above).
* Setup margin at 400 MHz: the specification's synthesis target for this release is a worst
  setup slack of at least +250 ps before placement in both configurations. The last whole-top
  figure is in the synthesis page with the commit it was measured at; bringup-min was not
  synthesized whole. The compute core alone now reaches +291.1 ps in server-main
  (``make synth UNIT=idscp_cmp_core``); the whole top has not been timed with it.

* Continuous integration: ``.ci/run`` (set-up, ``make lint``, ``make test``, ``make elab``) took
  16.5 minutes on an 8-core machine, against the aim of ten; most of it is the C++ build of the
  testbenches and the top-level programs.

Limitations found in review and by the tests
--------------------------------------------

* Data cache: a design review reported that a load right after a store hit to a word with a
  corrected single-bit error returned stale data (``d581d12d`` read where ``cafe0000`` had been
  stored). The directed and random test ``lsu_ecc_store`` does not reproduce it and a reading of
  the RTL found no gap; the report stays open until its stimulus is known.
* Load-store unit: an uncached device or register load interrupted before its replay takes its
  held result, unless the interrupt handler itself makes a device or register access, which
  drops the held result, so the interrupted load is performed again.
* Replacement in both caches is not LRU, and instruction-cache refills of different lines of
  one set serialize.
* Compute front end, from the design review, not yet fixed: the branch history is not restored
  on a writeback redirect, BTB entries are not invalidated on FENCE.I or hart reset, and the
  return stack is updated before commit. A fix of all three passed its directed test but made
  the front end's random test fail (a halfword fetched from the wrong address), which points at
  an aligner bug the new predictions expose; not found yet.
* Compute register files: the valid bits are kept in a second copy compared on read; no test
  injects into them (a testbench force on one hart's valid bit disturbed another hart's read in
  Verilator).
* A divider that ignored kill is caught by ``cmp_divflush_one_hart`` only through the cycle
  watchdog (a hang), not by a wrong result.
* Compute issue: a hart whose WB instruction sent a load-store request yields the issue slot to
  any other ready hart, since the response may flush it; alone it still issues, and that issue
  is dropped when the response flushes the hart. When the other ready hart is removed by a
  mispredict in the same cycle, the slot goes unused.
* A control-core access to a register target that never answers ends after ``mtimeout`` cycles
  with an access fault and an error record, but the core allows one register request
  outstanding, so every later register access also times out: the core keeps running, its
  register port does not recover until reset. An AXI4 request already presented is never
  withdrawn; the time-out covers only the wait for its response.
* TCM: an upset caught in the held write of a bank replaces the error event of the access behind
  it in the same cycle, so that event is not logged.
* Data cache: a double-bit error that stays in the RAM (stuck cells) makes the access refetch
  and log a correctable record on every try; the hart makes no progress.
* Data cache: a store lost to a store-buffer parity error stays visible to loads until the sweep
  that follows it ends.
* A compute-hart store to ITCM addresses 0x0 to 0x1C was seen by the load-store unit's testbench
  to raise no firewall event; not investigated.
* The watchdog's refused accesses are logged twice: by the crossbar (``ErrSrcPeriph``) and by the
  watchdog (``ErrSrcWatchdog`` access record). A write-through store that receives SLVERR or
  DECERR is likewise reported by the load-store unit and by the AXI4 manager.
* Interrupt controller: a claim within two cycles after a claim or completion by the same context
  can return 0 while another source is eligible; ``meip`` stays high and the next claim returns
  it.
* Watchdog: an always-on reset alone (without a core reset) during a register access leaves that
  access unanswered; the integration guide asks for the core reset with it.
* AXI4 manager: the clients with response buffers (control core, debug module) are limited to
  single-beat accesses, and their responses take one more cycle.
* ``rtl/lsu/idscp_lsu.sv`` is about 850 lines, past the coding standard's 600.
* The corner case "poison arriving for a load that a mispredict is flushing" cannot occur: a
  wrong-path load never reaches the memory system (branches resolve in EX, loads issue in MEM
  behind them). ``top_err_wrongpath`` arms poison for a load on a mispredicted path and checks
  that it is taken only on the correct path.
* ``BENCH ctq_broadcast_cycles`` is measured with the harts running a loop and with the harts
  waiting in WFI; a hart held quiesced by the hart run controller does not fetch its restart pc
  until firmware clears ``QUIESCE``, so that case is not measured.
* The triplicated reset synchronizer has no committed test of its own.
* QEMU stands in for Spike as the independent instruction-set simulator. Programs whose
  behaviour is outside QEMU's model (the RV32E register limit, trapping misaligned accesses,
  poison, the firewall, testbench devices, interrupts) are compared with the reference model
  only.
