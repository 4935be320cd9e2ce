Hart run controller
===================

``rtl/hrc/idscp_hrc.sv`` is the register block (offset 0x1000) through which the control core
holds, releases, gates and quiesces each compute hart. This release builds the first part: the
per-hart control, boot address and status registers and the control outputs. The restart
sequence (quiesce, cancel or drain the hart's TCM and AXI requests, drop late responses by ID,
restart at a known-good context) and the watchdog come in a later release; the register they
will use, ``HART_RESTART_PC``, is reserved now and reads as written. The register layout is in
:doc:`../registers`.

Parameters
----------

============  ===================  ================  ==========================================
parameter     type                 default           meaning
============  ===================  ================  ==========================================
``Cfg``       ``idscp_cfg_t``      ``ServerMain``    configuration (checked legal)
``NumHarts``  ``int unsigned``     ``Cfg.NumHarts``  derived; checked equal, at most 4
============  ===================  ================  ==========================================

Ports
-----

=====================  =========  ============================================================
signal                 direction  meaning
=====================  =========  ============================================================
``clk_i``              in         core clock
``rst_ni``             in         asynchronous active-low reset
``req_valid_i``        in         register request from the crossbar
``req_ready_o``        out        constant 1
``req_i``              in         ``idscp_reg_req_t``
``rsp_valid_o``        out        one cycle after every accepted request
``rsp_o``              out        read data (zero for writes and errors) and err
``hart_ctrl_o[h]``     out        ``idscp_hart_ctrl_t`` per hart: ``rst_req``, ``fetch_en``,
                                  ``quiesce_req``, ``boot_pc``; straight from flops
``hart_status_i[h]``   in         ``idscp_hart_status_t`` per hart: ``running``,
                                  ``sleeping``, ``quiesced``, ``halted``
=====================  =========  ============================================================

Registers
---------

Per hart *h* at 0x10 * *h* (four slots, 0x000 to 0x03F):

* ``HART_CTRL`` (+0x0): ``RST`` (bit 0, reset 1: held in reset), ``FETCH_EN`` (bit 1, reset
  0), ``QUIESCE`` (bit 2, reset 0). Drives ``rst_req``, ``fetch_en``, ``quiesce_req``.
* ``HART_BOOT_PC`` (+0x4): bits 31:1, reset 0x8000_0000; bit 0 reads zero. Drives
  ``boot_pc``, which the hart takes when it leaves reset.
* ``HART_STATUS`` (+0x8): read only, ``RUNNING``, ``SLEEPING``, ``QUIESCED``, ``HALTED``
  (bits 0 to 3) from ``hart_status_i`` in the accepting cycle.
* ``HART_RESTART_PC`` (+0xC): reserved for the restart sequence, 32 bits, reads as written,
  no effect.

Access rules
------------

* Only ``SrcCtrl``, ``SrcAxiSub`` and ``SrcDebug`` (``HrcSrcMask``) may access; a compute hart
  gets err (and the crossbar raises an ``ErrSrcPeriph`` event).
* An offset at or past 0x040, or a hole inside a slot, gets err; so does a write to
  ``HART_STATUS``.
* Slots of harts past ``Cfg.NumHarts`` (harts 2 and 3 in bringup-min) read as zero and ignore
  writes, without err.
* Byte enables select the bytes written.

Timing
------

=======  ========================================================================================
cycle    a write of ``HART_CTRL.FETCH_EN`` through the crossbar
=======  ========================================================================================
0        the crossbar accepts the request from the control core
1        the crossbar's slot presents it; the controller accepts it; the register loads at the
         edge ending this cycle
2        ``hart_ctrl_o[h].fetch_en`` is high at the hart (the cycle after the register write);
         the controller's response reaches the control core
3        the front end's first fetch of hart *h* (its thread select takes the hart in the
         cycle after it sees ``fetch_en``: the one-cycle wake)
=======  ========================================================================================

The controller's own latency is one cycle from acceptance to output and to response. Longest
paths: the 12-bit offset decode with the 4:1 slot and 4:1 register multiplexers into the
response flops, and the byte-masked write into the register flops; both well under half the
2.5 ns cycle. The outputs come straight from flops.

Assertions
----------

Response exactly one cycle after each request; known-value checks on the request while valid,
on the response while valid and on ``hart_ctrl_o`` at all times out of reset.

Verification status
-------------------

Run: ``verilator --lint-only -Wall`` and ``slang`` clean; Yosys ``read_slang -D SYNTHESIS``,
``hierarchy -check``, ``proc``, ``check -assert`` clean standalone and, through a wrapper with the
crossbar, in both configurations. The committed top-level tests (``dv/tb/top``, both configurations,
run by ``make test``) cover the reset values of every hart's ``HART_CTRL`` and ``HART_BOOT_PC``
(``top_boot``), and a ``HART_BOOT_PC`` write read back followed by a ``HART_CTRL`` write that
releases reset and enables fetch (``top_demo``, ``top_crc4``, ``top_stream``: the released harts run
their image). No committed test covers the ``HART_STATUS`` read-back or write error,
``HART_RESTART_PC``, the error answer to a compute hart's access or to offset 0x040, or an unbuilt
hart slot reading zero.

Not yet built
-------------

* Restart sequencing: quiesce with a time-out, cancellation or draining of the hart's TCM and
  AXI requests, dropping late responses by ID, restart from ``HART_RESTART_PC`` with the
  context delivered by the context transfer queue.
* The watchdog interface (per-hart timeout interrupts feeding an automatic restart).
