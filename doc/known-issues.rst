Known issues
============

One line and a reason per item. This list is the single place where a missing feature, a failing
test or a missed target is recorded; ``dv/run_tests.py`` reads the "Known failing tests" section
and reports those tests as known failures instead of failing the run.

Known failing tests
-------------------

Each item is ``<testbench>/<config>/<test>``: reason.

(none)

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

(none measured yet)
