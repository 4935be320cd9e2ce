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

Features not yet built
----------------------

* Context transfer queue: specified (architecture, registers), not built; the top level drives
  its register target absent, so accesses answer an error.
* Watchdog (always-on domain): specified, not built; ``sys_reset_req_o`` is held low.
* Error management unit: specified, not built; error events are gathered at the top level but
  not logged; ``err_uncorrectable_o`` and ``err_fatal_o`` are held low and no firmware-first
  interrupt reaches the control core.
* Interrupt controller: specified, not built; no external, timer or software interrupt reaches
  a hart.
* Debug module: specified, not built; the APB port answers every access with PSLVERR and the
  cores' debug request inputs are tied inactive.
* Hart restart sequencing (quiesce, cancel, late-response drop): the per-hart reset, fetch enable
  and boot pc registers exist; the restart sequence does not.
* TCM background scrubber: its arbiter slot exists; the scrubber does not.
* Error-injection registers of the protected arrays: not built (part of the error management
  unit).

Missed targets
--------------

* Streaming loads at 20-cycle AXI4 latency: 2.126 bytes per cycle at the top level against the
  specified 4 (``make bench``, ``BENCH stream_bytes_per_cycle``). The compute pipeline issues at
  most one instruction per cycle across all harts and a load moves at most 4 bytes, so the
  target needs a load in every cycle; the streaming kernel's loop overhead and the replay of
  each missing load keep it near half of that. The load-store unit alone reaches 3.996 (see
  ``lsu_stream`` above).

* Setup timing at 2.5 ns: ``make synth`` (server-main, slow corner, before placement) gives a
  worst slack of -28.7 ps (TNS -35.6 ps) on the path from a data-cache RAM through the SECDED
  correction, the load-store response and the writeback retire decision into a compute hart's
  ``minstret``. Moving the ``minstret`` carry chain ahead of the retire select (the first
  attempt) left the retire decision itself late; the planned fix registers the load data in
  writeback (one more load-use cycle). An earlier run, before the control-core and TCM timing
  changes, gave +28 ps with the compute fetch to ITCM macro address as the worst path.

Other limitations
-----------------

* A control-core access to a device-window or register target that never answers hangs the
  core: there is no response timeout; the watchdog (not yet built) is the recovery.
* DTCM LR/SC reservations are cleared only by the load-store unit's own writes: a store by the
  control core or the AXI4 subordinate to a reserved DTCM word does not make the SC fail.
* The context transfer queue's page proposes register-map additions (a context source reader,
  a per-hart register loader, wider word counts) that the 200-cycle broadcast target needs;
  they are not yet in the register map.
* A write-through store that receives SLVERR or DECERR is reported twice: by the load-store unit
  (hart address and hart) and by the AXI4 manager (SoC address, requester kind cache).
* The branch predictor arrays have no parity, so ``ErrSrcBtb`` is never raised (a corrupted
  entry only costs a mispredict).
* The instruction cache raises one error event per cycle: a tag and a data parity error in the
  same lookup invalidate the line but report only the tag error.
* The data cache's two-port RAMs (256 x 39 per word column) have no asap7 macro of that shape;
  the RAM wrapper tiles them onto the platform's macros (``make synth UNIT=idscp_lsu``: 40
  macros). No layout has been run with them yet.
* QEMU stands in for Spike as the independent instruction-set simulator. Programs whose
  behaviour is outside QEMU's model (the RV32E register limit, trapping misaligned accesses,
  poison, the firewall, testbench devices, interrupts) are compared with the reference model
  only.
