Known issues
============

One line and a reason per item. This list is the single place where a missing feature, a failing
test or a missed target is recorded; ``dv/run_tests.py`` reads the "Known failing tests" section
and reports those tests as known failures instead of failing the run.

Known failing tests
-------------------

Each item is ``<testbench>/<config>/<test>``: reason.

* ``lsu/server-main/lsu_stream``: the load-store unit alone, four streams at 20-cycle AXI4
  latency, measures 3.996 refill bytes per cycle against the specified 4 (``make test``, at the
  runner's seed); the four streams are 32 KB apart and compete for the same sets of the two
  ways.
* ``cmp_core/server-main/cmp_zilsd``: Zilsd not decoded yet (``LD`` traps as illegal).
* ``cmp_core/server-main/cmp_zilsd_one_hart``: Zilsd not decoded yet (``LD`` traps as illegal).
* ``cmp_core/server-main/cmp_zilsd_stress``: Zilsd not decoded yet (``LD`` traps as illegal).
* ``cmp_core/server-main/cmp_zilsd_rand_1``: Zilsd not decoded yet (``LD`` traps as illegal).
* ``cmp_core/server-main/cmp_zilsd_rand_2``: Zilsd not decoded yet (``LD`` traps as illegal).
* ``cmp_core/server-main/cmp_zilsd_rand_1_stress``: Zilsd not decoded yet (``LD`` traps as illegal).
* ``cmp_core/bringup-min/cmp_zilsd``: Zilsd not decoded yet (``LD`` traps as illegal).
* ``cmp_core/bringup-min/cmp_zilsd_one_hart``: Zilsd not decoded yet (``LD`` traps as illegal).
* ``cmp_core/bringup-min/cmp_zilsd_rand_1``: Zilsd not decoded yet (``LD`` traps as illegal).
* ``cmp_core/bringup-min/cmp_zilsd_rand_2``: Zilsd not decoded yet (``LD`` traps as illegal).
* ``top/server-main/top_stream_ld``: Zilsd not decoded yet (``LD`` traps as illegal).
* ``top/bringup-min/top_stream_ld``: Zilsd not decoded yet (``LD`` traps as illegal).
* ``top/server-main/top_stream_ld_bench``: Zilsd not decoded yet (``LD`` traps as illegal).
* ``cmp_core/server-main/cmp_rf_valid``: an upset of the first valid-bit copy reads x10 as zero
  with no parity event (see "Compute register files" below).
* ``cmp_core/server-main/cmp_rf_valid2``: an upset of the second valid-bit copy is overwritten
  at the next edge and never reported (see "Compute register files" below).
* ``top/server-main/top_rst_rand``: fails (exit code 23, ``RST_ERR_CTX``: no context start
  counted on the three harts restarted with a register-load hand-over) since control-core
  register responses pass through the peripheral crossbar's response buffer, one cycle later
  than before; the same program, seed and build command pass on the tree without the tagged
  crossbar port. Not root-caused: the hand-over's ``CONFIG`` write and the ``HART_CTRL`` release
  that follows it now reach their targets one cycle further apart.
* ``cmp_core/bringup-min/cmp_rf_valid``: as in server-main.
* ``cmp_core/bringup-min/cmp_rf_valid2``: as in server-main.

Features not yet built
----------------------

* Register-pair loads and stores (the Zilsd extension) on the compute harts: not built in the
  compute pipeline (the reference model, the compute-core testbench's load-store model and the
  tests above have them); the streaming target below needs them.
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
  specified 4 (``make bench``, the ``LW`` kernel, now ``BENCH stream_lw_bytes_per_cycle``;
  ``BENCH stream_bytes_per_cycle`` is the register-pair kernel's). The compute pipeline issues at
  most one instruction per cycle across all harts and a load moves at most 4 bytes, so the
  target needs a load in every cycle; the streaming kernel's loop overhead and the replay of
  each missing load keep it near half of that. The load-store unit alone reaches 3.996 (see
  ``lsu_stream`` above). The planned fix is register-pair loads (above). Found by counting
  the instructions of the test plan's register-pair kernel (``top_stream_ld``: 8 ``LD``,
  16 ``ADD``, one ``ADDI`` and one branch per 64 bytes), not by a run: at one instruction per
  cycle it can reach at most 64 / 26 = 2.46 bytes per cycle, so the kernel cannot show the
  target even once ``LD`` is decoded; the figure before that is the ``LW`` kernel's
  (``BENCH stream_lw_bytes_per_cycle``).
* Setup margin at 400 MHz: the specification's synthesis target for this release is a worst
  setup slack of at least +250 ps before placement in both configurations. The last whole-top
  figure is in the synthesis page with the commit it was measured at; bringup-min was not
  synthesized whole. Units alone (server-main, 2026-12-19): ``make synth UNIT=idscp_ctrl_core``
  +189.2 ps, limited by the testbench-only ``trace_o`` (every other endpoint +278.5 ps);
  ``make synth UNIT=idscp_tcm`` +311.1 ps. The top-level paths of the control core into and
  through the TCM are estimated from the unit runs at +282 ps to +531 ps, not measured at the
  top level.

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
* Compute register files, found by ``cmp_rf_valid`` and ``cmp_rf_valid2``: the second copy of
  the valid bits loads its next state from the first copy's (``valid2_q`` from ``valid_d``,
  which is computed from ``valid_q``), so an upset of either copy is gone from the
  disagreement after one clock edge: an upset of the first copy makes a written register read
  as zero with no parity error from the next cycle on (silent corruption), and one of the
  second copy is overwritten. The specification ("Register files") has it detected as a data
  bit's upset, at the next read. The earlier note that a testbench write of one hart's valid
  bit disturbed another hart came from reading the scoreboard's ``hart`` (``mhartid``, 1 + the
  hart index) as the hart index: the register that read as zero was hart 0's own.
* Compute issue: a hart flushed by a decision of the load-store response (replay, access fault,
  FENCE.I) can still win that cycle's issue slot, which is then wasted; the issue select with the
  flushed-hart mask is estimated near 2.3 ns, not yet synthesized.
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
* Data cache: a double-bit error that stays in the RAM (stuck cells) makes the access refetch
  and log a correctable record on every try; the hart makes no progress.
* Data cache: a store lost to a store-buffer parity error stays visible to loads until the sweep
  that follows it ends.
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
  single-beat accesses, and their responses take one more cycle.
* ``rtl/lsu/idscp_lsu.sv`` is about 850 lines, past the coding standard's 600.
* The corner case "poison arriving for a load that a mispredict is flushing" cannot occur: a
  wrong-path load never reaches the memory system (branches resolve in EX, loads issue in MEM
  behind them). ``top_err_wrongpath`` arms poison for a load on a mispredicted path and checks
  that it is taken only on the correct path.
* ``BENCH ctq_broadcast_cycles`` is measured with the harts running a loop and with the harts
  waiting in WFI; a hart held quiesced by the hart run controller does not fetch its restart pc
  until firmware clears ``QUIESCE``, so that case is not measured.
* QEMU stands in for Spike as the independent instruction-set simulator. Programs whose
  behaviour is outside QEMU's model (the RV32E register limit, trapping misaligned accesses,
  poison, the firewall, testbench devices, interrupts) are compared with the reference model
  only.
