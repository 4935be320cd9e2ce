Synthesis and timing flow
=========================

The asap7 flow runs the stock OpenROAD-flow-scripts (ORFS) with the settings in ``syn/``. It
synthesizes with Yosys (slang front end), times the netlist with OpenSTA at the slow corner,
and for a release lays out the bringup-min configuration.

Files
-----

==================  ==========================================================================
file                contents
==================  ==========================================================================
``synth.mk``        the ``synth`` and ``pnr`` targets, included by the top ``Makefile``
``config.mk``       the ORFS design configuration: platform, sources, corners, RAM macros
``idscp.sdc``       the top-level constraints (clk_core 2500 ps, clk_aon 10000 ps, port delays)
``unit.sdc``        the constraints of every unit built or laid out alone: ``clk_i`` or
                    ``clk_core_i`` at 2500 ps, ``clk_aon_i`` at 10000 ps where the unit has
                    it, every other port delayed by 30 % of its clock's period, as at the top
``pre_cts.tcl``     the hook of the layout steps before clock-tree synthesis (data pins only)
``sta.tcl``         OpenSTA setup report of a synthesized netlist at the slow corner
``flist.py``        flattens ``rtl/idscp.f`` for ORFS, reading ``syn/ram/ram.f`` (the asap7 RAM
                    wrappers) in place of ``rtl/common/ram.f`` (the simulation models)
``report.py``       summarizes the reports and fails on a missing report or section, or on
                    a failed triplication check
``check_tmr.py``    the triplication check of a mapped netlist (`Triplication on the netlist`_)
``cells/``          the asap7 voter wrapper ``idscp_tmr_vote`` (one ``MAJx2`` per bit) and its
                    file list ``vote.f``, read in place of ``rtl/common/vote.f``
``ram/``            the asap7 versions of ``idscp_ram_1p`` and ``idscp_ram_2p_mask`` (the
                    list takes ``idscp_ram_2p`` from ``rtl/common``) and the macro models
                    for netlist simulation
==================  ==========================================================================

Running
-------

``FLOW_HOME`` must name the ORFS ``flow`` folder; ``yosys``, ``openroad`` and ``sta`` must be
on ``PATH``. The flow uses at most ``NUM_CORES`` (default 4) threads.

``make synth``
  Synthesizes ``idscp_top`` in server-main (``Config = 0``), reports setup timing at the
  slow corner with ``syn/idscp.sdc`` and checks triplication on the netlist (``syn-tmr``).

``make synth UNIT=<module>``
  The same for one unit alone (its ``Cfg`` parameter set to ``idscp_cfg_pkg::ServerMain``)
  with ``syn/unit.sdc``. ``SYN_CFG=bringup-min`` selects the other configuration for either
  form.

``make pnr``
  The release layout of bringup-min, unit by unit: bringup-min synthesizes to more than
  200,000 cells, far past the 40,000 cells up to which a whole-top layout is asked for, so
  each unit of ``idscp_top`` (``PNR_UNITS`` in ``synth.mk``; every unit once, the compute core
  as its front end and its pipeline, since the core alone is past what one layout on a 24 GB
  machine can route) runs the whole ORFS flow (synthesis, floorplan, placement, clock tree,
  routing, finishing) with its ``Cfg`` set to ``idscp_cfg_pkg::BringupMin`` and
  ``syn/unit.sdc``, one unit at a time. ``report.py`` reads each unit's reports into one row
  of a table: cells, area, setup and hold WNS/TNS at the slow (WC) and fast (BC) corners,
  router DRC count, unrouted nets, and the result. A unit fails on a router DRC violation,
  negative setup or hold slack at either corner, an unclocked register pin, an unconstrained
  endpoint or port (the floorplan's ``check_setup``), or a missing report or metric; the
  table fails when any unit fails. ``UNIT=<module>`` lays out that unit alone. It runs
  outside CI; a unit of about 40,000 cells takes two hours and 15 GB.

Reports go to ``build/synth/``: ``<design>-<config>.rpt`` (cells, area, worst setup slack and
the critical path's end points) and ``<design>-<config>.timing.rpt`` (the full critical path,
the 30 worst endpoints, the 10 worst register-to-register paths, unconstrained endpoints), and
``pnr-bringup-min.rpt`` (the layout table; ``pnr-<unit>.log`` holds each unit's flow output).
ORFS's own logs, reports and results sit under
``build/synth/{logs,reports,results}/asap7/<design>/<config>/``. A target fails when a tool, a
flow step, a report or a report section is missing; negative slack is reported, and fails
only ``make pnr``.

Settings
--------

* ``SYNTH_HDL_FRONTEND = slang``: the full SystemVerilog front end, with ``SYNTHESIS``
  defined, so assertions and simulation-only code are left out.
* ``SYNTH_ARGS = -noabc``: Yosys's generic script maps no gates itself; ORFS then maps once,
  to the liberty cells, with ABC against the 2500 ps clock (``ABC_CLOCK_PERIOD_IN_PS``, set
  in ``config.mk`` because the SDC files give their periods through Tcl variables).
* ``ADDER_MAP_FILE`` is empty: adders are built from the flow's parallel-prefix
  (Kogge-Stone) carry map and ABC, not from chains of the platform's full-adder cells.
* ``CORNER = WC`` (synthesis and the single-corner reports at the slow corner, 0.63 V,
  100 C); ``CORNERS = WC BC`` for the layout steps, each corner's libraries being the
  platform's standard cells plus the RAM macros (``ADDITIONAL_LIBS``).
* The 18 asap7 fakeram and fakeregfile macros are given in ``ADDITIONAL_LEFS`` and
  ``ADDITIONAL_LIBS``; the RAM wrappers choose among them
  (``syn/ram/idscp_ram_macro_pkg.sv``). ``MACRO_PLACE_HALO = 2 2`` (microns).
* Before placement the clocks are ideal and the reset nets unbuffered, so ``sta.tcl`` times
  data pins only; recovery and removal of the asynchronous resets and all hold checks are
  left to ``make pnr``.
* In the layout, the steps before clock-tree synthesis (floorplan, global and detailed
  placement) time data pins only too (``PRE_FLOORPLAN_TCL``, ``PRE_GLOBAL_PLACE_TCL`` and
  ``PRE_DETAIL_PLACE_TCL`` name ``syn/pre_cts.tcl``): a reset net that is still one
  unbuffered net to thousands of flops has no meaningful transition time, and the
  floorplan's timing repair otherwise spends its iterations on those recovery endpoints. The
  resize step buffers the reset trees by transition and capacitance, and from clock-tree
  synthesis on OpenSTA's default applies again: recovery and removal are timed and
  repaired, and the final reports check them at both corners.
* ``GDS_ALLOW_EMPTY = fakeram.*|fakeregfile.*``: the platform ships no GDS for its
  fakeregfile macros (nor real layouts for its fakeram macros), so the final merge keeps
  those abstract cells empty instead of failing.
* ``unit.sdc`` adds a setup uncertainty of 50 ps and a hold uncertainty of 10 ps on each
  clock, a 320 ps transition limit, and ``test_mode_i`` held at 0 by case analysis (the scan
  bypass of the reset synchronizers is not timed); its comments say how each asynchronous
  input (resets, interrupt sources, fetch enable, boot address) is treated and why. No port
  is exempted from timing except the testbench-only trace ports.

Triplication on the netlist
---------------------------

Keep attributes hold three flops per bit in the netlist, but not the logic in front of them:
``opt_merge`` (run by ``synth``) merges identical cells even where their outputs are keep wires,
and after ``read_slang``, which flattens, identical submodule instances too. With voters written
as expressions, every triplicated register loaded its three copies from one voter and one
next-state select. The voters are therefore library cells (:doc:`common`, ``idscp_tmr_vote``),
and ``syn/check_tmr.py`` checks the mapped netlist. It reads two Yosys JSON files of one
flattened design: the RTL after ``proc`` (which names every ``idscp_tmr_reg`` instance and shows
whose ``en_i`` is tied high) and the netlist. For every voted bit of every instance:

* three flops drive ``copy_a_q``, ``copy_b_q``, ``copy_c_q`` of the bit (through at most one
  inverter or buffer, for flops with an inverted output), unless the three copies are the same
  constant (a field that synthesis removed);
* three distinct voter cells (type ``MAJ...``) each read the three copies;
* unless the register is loaded on every edge: three distinct D nets, each reaching its own
  voter within six cells (a matching of copies to voters), so each copy has its own voter and
  its own next-state select. A register whose ``en_i`` is tied high has no select; its three
  copies load the one next-state logic and may share a D net.

For every ``idscp_rst_sync_tmr``: three chain output flops and three distinct voter cells, each
reading the three chains. For the control core, every flop must be a copy of a triplicated
register (``--all-flops``). The check fails on any violation, on a missing file, and when it
finds no triplicated register.

Where it runs:

``make elab`` (``elab-tmr``)
  Each of ``idscp_ctrl_core``, ``idscp_ctq``, ``idscp_tcm`` and ``idscp_rst_sync_tmr`` at its
  default configuration (server-main) is read with the synthesis file list (the asap7 voter
  wrapper, the RAM macros as black boxes) and mapped by ``synth -flatten`` to generic gates.
  The voter's library cell is read from the asap7 liberty when ``FLOW_HOME`` has it; CI may run
  without the flow, so otherwise ``make elab`` writes a black-box declaration of the cell's four
  pins into ``build/elab`` and reads that: the check needs only the cell's type and pins, so it
  runs, and fails, the same either way.
``make synth`` (``syn-tmr``)
  The flow's own netlist (``1_2_yosys.v``, read back with the liberty views) of the design
  synthesized, against the RTL read with the same file list; the summary is the
  ``triplication`` line of ``<design>-<config>.rpt``, and a failed check fails ``make synth``.

On the design before the voter cells (the triplicated register with its voters written as
expressions), ``make elab``'s check of the control core fails: 2,274 voted bits without three
voter cells (the netlist has none), 1,899 of the 2,026 bits with a hold select with one D net
for all three copies and the other 127 with copies B and C sharing one (copy A's differs only
by the self-test XOR); with the 248 bits loaded on every edge, 2,147 bits load all three copies
from one net. The check of ``idscp_rst_sync_tmr`` failed too, with its three voter cells in
place: ``synth`` had merged the three chains into one pair of flops (their flops are identical
and only their wires carried keep), so one flop upset would have reset the domain; with keep on
each chain's process as well the three chains stay, and the check passes. Run 2026-12-20: all
four units pass (control core 77 registers, 2,434 voted bits; context queue 48 registers, 975
bits; TCM 9 registers, 62 bits, one of them a constant; one reset synchronizer).

Results
-------

Measured on 2026-12-18, one run each on the RTL of that day, at the slow corner (WC) and
before placement (ideal clocks, no wires, reset nets unbuffered), each unit alone in
server-main with ``syn/unit.sdc``. Cells include the RAM macros; area is the library area in
square microns, standard cells and RAM macros apart. The worst slack is over all paths, ports
included (their delays being 30 % of the period); the register-to-register column is the
worst path between flops or macros only. Every unit row was measured by
``make synth UNIT=<design>``; the ``idscp_top`` row by ``make synth`` (Yosys synthesis) and
its timing step, run with ``syn/idscp.sdc`` corrected as the committed file now is (see
`Failing paths`_).

.. list-table::
   :header-rows: 1

   * - design
     - cells (macros)
     - area: cells + macros
     - worst slack (ps)
     - reg-to-reg slack (ps)
     - critical path
   * - ``idscp_top``
     - 198,843 (100)
     - 26,387 + 101,400
     - -28.7 (TNS -35.6)
     - -28.7
     - a data-cache RAM (``u_lsu.u_dcache``) through the SECDED correction, the load-store
       response and the compute writeback retire decision into ``minstret_q[62]`` of hart 1;
       measured by ``make synth`` with the committed ``syn/idscp.sdc``
   * - ``idscp_tcm``
     - 9,507 (24)
     - 1,139 + 80,500
     - +128.8
     - +908.2
     - ``cmp_d_req_i`` to ``cmp_d_req_ready_o``: request decode, firewall and bank
       arbitration to ready, combinational through the unit
   * - ``idscp_axi_sub``
     - 4,589 (0)
     - 628
     - +1147.9
     - +1826.1
     - ``u_wr.u_burst.beats_left_q`` to ``reg_req_o``: burst state to the register request
   * - ``idscp_periph_xbar``
     - 2,904 (0)
     - 393
     - +528.1
     - +1949.8
     - ``req_i`` to ``req_ready_o``: address decode to ready, combinational
   * - ``idscp_ctrl_core``
     - 44,867 (0)
     - 6,010
     - +128.7
     - +304.2
     - ``u_csr.gen_pmpaddr[2].u_pmpaddr_q`` (voted) to ``trace_o``: PMP address vote,
       NAPOT mask, region match and priority, access fault to the trace port; worst
       register path ``u_csr.u_mie_q`` to ``u_csr.u_minstret_q`` (64-bit increment)
   * - ``idscp_cmp_core``
     - 111,362 (0)
     - 14,404
     - +291.1
     - +732.1
     - measured on 2026-12-19 at commit ``5f1abef``: ``minstret_q`` through the CSR read and
       the WB result into ``trace_o`` (see `Compute core`_; the row of 2026-12-18 was
       -227.9 ps from ``rst_req``)
   * - ``idscp_lsu``
     - 34,783 (40)
     - 4,596 + 11,000
     - +226.8
     - +1081.0
     - ``hart_cancel_i`` to ``lsu_rsp_o``: cancel gating of the load response,
       combinational through the unit
   * - ``idscp_icache``
     - 4,903 (36)
     - 598 + 9,910
     - +375.8
     - +1188.8
     - ``axi_rsp_i`` to the data macros' ``waddr_in``: refill write address; 1 ns of it is
       one gate driving 32 macro pins, which placement buffers
   * - ``idscp_axi_mgr``
     - 9,419 (0)
     - 1,224
     - +171.1
     - +1270.7
     - ``client_req_i`` to ``client_rsp_o``: request to response, combinational through the
       unit

Whole top level, 2026-12-19
---------------------------

``make synth NUM_CORES=2`` and ``make synth SYN_CFG=bringup-min NUM_CORES=2`` on the RTL of
the start of the day (commit ``727d9e6``, before the unit changes below), one run each:

.. list-table::
   :header-rows: 1

   * - configuration
     - cells (macros)
     - area: cells + macros
     - worst slack (ps)
     - critical path
   * - server-main
     - 308,023 (100)
     - 39,536 + 101,400
     - -118.0 (TNS -1577.0)
     - ``u_cmp.u_frontend.if1_hart_q[0]`` (compute fetch) through the ITCM port's grant into
       the ITCM macros' ``addr_in``: 620 ps of logic, then one INVx1 driving 37 pins
       (181 fF, 1.17 ns) and a gate driving eight macro address pins (0.3 ns)
   * - bringup-min
     - 270,337 (8)
     - 35,547 + 6,050
     - +434.3
     - an ITCM macro's read data into hart 1's ``mcycle_q[63]``

The same two runs on the RTL after the day's changes (commit ``c1689c5``):

.. list-table::
   :header-rows: 1

   * - configuration
     - cells (macros)
     - area: cells + macros
     - worst slack (ps)
     - critical path
   * - server-main
     - 333,732 (70)
     - 43,097 + 93,200
     - -648.2 (TNS -33,385.0)
     - ``u_icache.walk_active_q`` (the invalidation walk) through the metadata write select
       into way 0's metadata macro ``wmask_in``: 0.68 ns of logic, then two gates each driving
       about 28 macro mask pins (140 fF each; 0.9 ns and 1.5 ns). The failing endpoints listed
       in the report are the mask pins of the instruction cache's metadata macros
   * - bringup-min
     - 230,717 (12)
     - 30,178 + 6,922
     - +355.3 (TNS 0)
     - hart 0's ``mcycle_q[1]`` to ``mcycle_q[63]``: the 64-bit increment's carry chain

So the day's changes took the compute fetch out of the worst server-main path, but the
instruction cache's new masked metadata RAM (the instruction cache page, "RAM use") drives each
half-row's write mask from one net: the server-main target is missed by 898 ps, and the fix is
in the RTL (the mask from per-bit flops, or a write pipeline stage) rather than in the flow.
The same netlist after ``repair_design`` (electrical repair only, run by hand as below, not a
make target) still has -71.4 ps (TNS -1,997.8 ps) on that path.

At the start of the day, the server-main path is mostly the unbuffered fan-out of the synthesized netlist: the same
netlist after OpenROAD's ``repair_design`` (electrical repair only: slew, capacitance and
fan-out buffering and sizing, no timing-driven change; run by hand with the flow's libraries
and ``syn/idscp.sdc``, not a make target) has a worst slack of +135.7 ps with TNS 0. The
front end's fetch request now leaves flops (see `Compute front end, 2026-12-19`_), which takes
the compute fetch out of that path in the RTL.

Whole top level, registered instruction-cache metadata write
-----------------------------------------------------------

The instruction cache's metadata write now leaves a register in each way (the instruction cache
page, "Metadata write register"): the macros' address, data and mask pins are driven from
flops, and a read of the set being written takes the registered word. ``make synth
NUM_CORES=2`` at commit ``137de71`` (that change alone on top of ``c1689c5``), one run:

.. list-table::
   :header-rows: 1

   * - configuration
     - cells (macros)
     - area: cells + macros
     - worst slack (ps)
     - critical path
   * - server-main
     - 335,187 (70)
     - 43,284 + 93,200
     - **+251.3** (TNS 0)
     - hart 3's ``retire_q`` (the late ``minstret`` count) through the CSR read view and the
       WB result into an even register-file bank word of hart 1: a register-to-register path
       inside the compute core

So at ``137de71`` server-main meets the specification's +250 ps before placement, by 1.3 ps;
no mask pin is among the reported endpoints. The unit run ``make synth UNIT=idscp_icache
NUM_CORES=1`` on the same RTL gave +702.8 ps. The later changes of the day (the cache
scrubbers, predictor parity, the 8-byte DTCM access, the issue fields, the retry bit) are not
in this figure; their run follows.

``make synth NUM_CORES=2`` and ``make synth SYN_CFG=bringup-min NUM_CORES=2`` at commit
``9884570`` (every change of the day merged), one run each. Both reported -617.3 ps on one
path, from the ``rst_aon_ni`` port (input delay 3,000 ps against ``clk_aon``) through the
watchdog's interface reset into the first flop of its level synchronizer ``u_if_sync``, timed
against ``clk_core`` by the crossing bound. That path is a reset sampled by a synchronizer; the
top-level constraints now exempt ``rst_aon_ni`` into ``clk_core`` with that reason (commit
``230a45a``). The rows below are the same two netlists timed again with those constraints by
the make target's own timing step (``syn/sta.tcl`` through the flow's ``run`` target, started
by hand, not through ``make synth``):

.. list-table::
   :header-rows: 1

   * - configuration
     - cells (macros)
     - area: cells + macros
     - worst slack (ps)
     - critical path
   * - server-main
     - 343,001 (70)
     - 44,474 + 93,200
     - +16.8 (TNS 0)
     - hart 1's ``retire_q`` through the ``minstret`` read view's increment (about 22 gates of
       carry chain, 1.7 ns), the CSR read and the WB result into an odd register-file bank
       word of hart 3
   * - bringup-min
     - 235,031 (12)
     - 30,943 + 6,922
     - **+410.2** (TNS 0)
     - hart 0's ``minstret_q[0]`` into an even register-file bank word: the same read view

Server-main therefore misses the +250 ps target again after the day's features (+251.3 ps at
``137de71``): the read view adds the late retirement bit to the 64-bit counter with a carry
chain. The fix, the incremented counter in a register beside it so that the read view is a
2:1 select by ``retire_q``, is measured in the next section.

Whole top level, ``minstret`` read view from registers
------------------------------------------------------

The compute CSRs keep ``minstret_q + 1`` in a register beside the counter, so that the read
view of a pending retirement is a 2:1 select by ``retire_q`` between two registers (the
compute pipeline page, counters). ``make synth NUM_CORES=2``, server-main, one run each:

.. list-table::
   :header-rows: 1

   * - commit
     - cells (macros)
     - area: cells + macros
     - worst slack (ps)
     - critical path
   * - ``46b0248``: the incremented register loaded with the next value plus one
     - 345,142 (70)
     - 44,687 + 93,200
     - +122.8 (TNS 0)
     - a WB pipeline register (the CSR write) through the written ``minstret`` value into
       the 64-bit incrementer of hart 3's ``minstret_plus_q``: the write select runs into
       the carry chain
   * - ``1a60dce``: the incremented register loaded with the read view plus one (a write
       leaves no pending retirement behind it, so the stale value is never selected)
     - 346,042 (70)
     - 44,866 + 93,200
     - **+498.1** (TNS 0)
     - an ITCM macro's read data through a compute load's answer into an odd register-file
       bank word of hart 3

At ``1a60dce`` server-main meets the specification's +250 ps before placement; with
bringup-min's +410.2 ps at ``9884570`` (above), both configurations meet it at their last
runs. Not in these figures, and not synthesized at the whole top yet: the cache scrubbers'
bounded wait, the register-file scrubbers and the return-stack parity, merged after
``1a60dce`` (the front end alone with the return-stack parity is in the unit rows below).

Control core and TCM subsystem, 2026-12-19
------------------------------------------

Measured by ``make synth UNIT=idscp_ctrl_core NUM_CORES=1`` and ``make synth UNIT=idscp_tcm
NUM_CORES=1`` (server-main, ``syn/unit.sdc``, slow corner, before placement), one run each, on
the RTL of the start of the day and again after the changes of the control-core and TCM pages
of that day (register-port tags, the TCM's held-state event register, the arbiter's registered
group order). Rows marked *query* were read from the same netlist with OpenSTA, the same
libraries and ``syn/unit.sdc`` (``report_checks`` from and to the named pins), which is not a
make target.

.. list-table::
   :header-rows: 1

   * - design, RTL
     - cells (macros)
     - area: cells + macros
     - worst slack (ps)
     - reg-to-reg slack (ps)
     - critical path
   * - ``idscp_ctrl_core``, start of day
     - 58,839 (0)
     - 7,189
     - +131.8
     - +512.6
     - ``trig_i[84]`` to ``trace_o[64]``
   * - ``idscp_ctrl_core``, after
     - 58,986 (0)
     - 7,216
     - **+189.2**
     - +598.8
     - ``trig_i[99]`` to ``trace_o[64]``: trigger compare and trap decision into the
       testbench-only trace port (unconnected at the top level)
   * - ``idscp_tcm``, start of day
     - 14,022 (24)
     - 1,793 + 80,500
     - +151.9
     - +929.3
     - ``cfg_i[24]`` (``starve_limit``) to ``sub_req_ready_o``: the starvation compare in the
       grant path
   * - ``idscp_tcm``, registered group order
     - 13,376 (24)
     - 1,728 + 80,500
     - +201.6
     - +903.5
     - ``ctrl_d_req_i[84]`` (address) to ``cmp_d_req_ready_o``: the control core's bank
       decode, the DTCM bank arbiter and the compute port's ready, both ends at the 30 %
       port budget
   * - ``idscp_tcm``, after (flat per-bank decode)
     - 13,678 (24)
     - 1,753 + 80,500
     - **+311.1**
     - +841.7
     - ``cmp_d_req_i[103]`` to ``ctrl_d_req_ready_o``: the compute port's bank decode, the
       bank arbiter and the control core's ready, both ends at the 30 % port budget

The paths that the control core and the TCM subsystem form at the top level, taken apart at the
units' ports (the last runs of both units; arrivals in ps from the clock edge, port budgets
removed):

.. list-table::
   :header-rows: 1

   * - path
     - part, measured (*query*)
     - sum against required
   * - control-core data PMP check into the TCM request and back to the fetch ready:
       ``d_req_valid_o``, TCM ``ctrl_d_req_valid_i`` to ``ctrl_if_req_ready_o``, core
       ``if_req_ready_i`` to the fetch address and request registers
     - 1385.4 (flop to ``d_req_valid_o``), 110.2, 429.7
     - 1925.3 against 2456.7: **+531 ps, estimated**
   * - control-core data request valid into the TCM macros: ``d_req_valid_o``, TCM
       ``ctrl_d_req_valid_i`` to the macros' ``we_in`` (grant, write-enable select, macro bank
       decode, and a last gate driving nine macro pins that the layout flow resizes)
     - 1385.4, 782.1 (``addr_in`` 741.7, ``wd_in`` 693.9, ``ce_in`` 669.1)
     - 2167.5 against 2450.0: **+282 ps, estimated**
   * - control-core request fields (from the EX/MEM register) into the TCM macros:
       ``ctrl_d_req_i`` to the macro pins
     - 989.9 after the field leaves its flop (about 150 with the voter)
     - about 1140 against 2450.0: about +1.3 ns, estimated
   * - compute data request valid into the TCM macros: TCM ``cmp_d_req_valid_i`` to the macro
       pins
     - 753.0 (the load-store unit's part was not measured here)
     - not summed
   * - control-core EX loop: load data register (``u_mw_rsp_q``, after the lane select) through
       the load alignment, forwarding, branch compare and taken decision into the front-end
       redirect register ``u_fe_pc_q``
     - 1721.2 (*query*, register to register)
     - +761.8 ps (worst register into ``u_fe_pc_q`` or ``u_fe_ctrl_q``: +692.0)

So every path that the specification's target names meets +250 ps in these estimates, but the
sums are not a measurement of the top level (no ``make synth`` of ``idscp_top`` was run for
them). The TCM subsystem alone now meets the target (+311.1 ps): its bank arbiters' group order
is a register (the TCM page, "Arbitration"), which removed ``cfg_i`` from every ready path, and
each bank's target decode is one flat AND of the region compare, that bank's strobe rules and
the firewall (no ``addr[2]`` mux and no shared error term before the arbiters), which took the
control core's valid to its fetch ready through the unit from 318.4 ps to 110.2 ps. The control
core alone misses it by its testbench-only trace port (its worst endpoint other than ``trace_o``
has +278.5 ps, *query*: ``axi_req_o`` after the data PMP check; ``d_req_valid_o`` +364.6,
``reg_req_valid_o`` +363.0).

Compute front end, 2026-12-19
-----------------------------

``make synth UNIT=idscp_cmp_frontend NUM_CORES=1`` (server-main, ``syn/unit.sdc``), run on
2026-12-19 on the design before and after the front end's fetch request was moved onto
registers (the front-end unit page, "Thread select"); one run each:

.. list-table::
   :header-rows: 1

   * - version
     - cells (macros)
     - area
     - worst slack (ps)
     - reg-to-reg slack (ps)
     - critical path
   * - request chosen in its own cycle
     - 41,230 (0)
     - 5,681
     - +542.5
     - +1412.4
     - ``hart_rst_i`` to ``ic_req_o``: eligibility, round-robin pick and pc select into the
       cache address, combinational through the unit
   * - request from registers
     - 47,586 (0)
     - 6,563
     - +708.9
     - +1339.0
     - ``ic_req_ready_i`` to ``req_pc_q``: acceptance, the next fetch pc (increment) and the
       select of the chosen hart's pc into the request register
   * - predictor parity (BTB and pattern table with check flops, all BTB fields reset)
     - 58,573 (0)
     - 7,927
     - +848.9
     - not read
     - ``ic_req_ready_i`` to ``req_pc_q`` (as above)
   * - return-stack parity, every predictor array checked at use (no check flops)
     - 59,420 (0)
     - 8,123
     - +617.0
     - +1196.8
     - ``ic_req_ready_i`` to ``req_pc_q[30]``: the same input path, the next-fetch-pc increment
       mapped as a ripple of OR3 cells

In the second version ``ic_req_valid_o`` leaves a flop and arrives 202.2 ps after the clock
edge, ``ic_req_o`` at most 139.9 ps (OpenSTA ``report_checks`` to those ports on the same
netlist, run by hand), so no front-end input reaches the cache request in the same cycle: the
whole-top path from a compute hart's debug state through the fetch request into the ITCM
macro address no longer exists. The whole top has not been synthesized with this version. The
added cells are the request registers, the third fetch-word queue entry per hart and the
committed return-address stacks. The third run (2026-12-19, one run, on a loaded machine) is
the version with predictor parity: 10,987 more cells and 1,364 square micrometres more area
(the check flops, the per-entry parity trees, the reset BTB fields and the repair and
injection logic); the worst path is the same input path as before, and the slack of the IF1
prediction path (BTB read to the fetch pc) was not read from this run.
The fourth run (2026-12-19, one run, machine load about 17) has the return-stack parity (a
parity bit per entry of the three stacks of each hart, the checks at a pop and at a restore,
the per-hart event registers) and checks the BTB and the pattern table at lookup from the
entries' own parity trees instead of check flops: 847 more cells and 196 square micrometres
more area. Its worst path is the same input path; the 231.9 ps less slack than the third run
come from that path's mapping (its next-pc increment became a ripple of OR3 cells), which the
change does not touch. Paths from the protected arrays, read by hand from the same netlist with
OpenSTA (``report_checks -from`` the registers, the same libraries and ``syn/unit.sdc``; not a
make target): from a BTB entry, through its parity tree (seven XOR levels, 0.39 ns), the 32:1
select, the hit and the early redirect into ``req_pc_q``, 1107.9 ps (slack +1382.0); from a
pattern-table row into the pattern table's repair (``cnt_q``), 1164.0 ps (+1296.8), into
``req_pc_q`` 1052.6 ps; from a speculative return-stack entry through its tree, the pointer
select and the return's prediction into ``req_slot_q``, 1116.1 ps (+1373.9); from a resolved or
committed entry into the event register, 1019.3 ps (+1467.8). The register-to-register worst,
+1196.8 ps, runs from the lookup's hart register (``if1_hart_q``: history select, row index,
row select and check) into the pattern table's repair.

Failing paths
-------------

``idscp_top`` (``make synth``, server-main): the worst path above ends at a compute hart's
``minstret``: ``retire_i`` waits for the load-store unit's response (data RAM, SECDED
correction, fault and replay decision), and synthesis turns the multiplexer between
``minstret_q + 1`` and ``minstret_q`` into an add whose carry-in is that select, so the late
enable starts the 64-bit carry chain. The compute pipeline now counts a retirement one cycle
late (a one-bit register; reads see the register plus that pending count, see the compute
pipeline page), so the response ends at that register; the whole top has not been synthesized
since. The other unit rows above were measured before the latest control-core, TCM,
compute-pipeline and load-store changes and have not been rerun.

Load-store unit
~~~~~~~~~~~~~~~

``make synth UNIT=idscp_lsu NUM_CORES=1`` (server-main, ``syn/unit.sdc``), run on 2026-12-20
at the RTL with the data cache's row registers and the uncached hold: 60,844 cells (28 RAM
macros), 7,822 + 7,710 square microns, worst slack **+177.6 ps** and register-to-register
+905.8 ps. The worst path runs from ``hart_cancel_i`` through the cancel gating of the
decision and the load alignment into the upper load-data bits (``lsu_rsp_o[63:54]``, the
sign extension), combinational through the unit with the 750 ps port delays at both ends
(+213.9 ps on the same path in the unit's run with the data-like ``retry``, load-store unit
page, "Verification status"). With OpenSTA on the same netlist (``report_checks -from`` the data
RAM macros, the same libraries and constraints): to the load data +298.8 ps (the
sign-extension bits; bit 0 +465.4 ps), to ``retry`` +532.5 ps (+587.2 ps in that run), to a register +905.8 ps (a reservation); into the row registers +1,071.5 ps
(``row_base_q``) and +1,263.0 ps (``row_prev_q``), and from ``row_prev_q`` to the response
+415.5 ps; from ``hart_unc_hold_i`` +1,119.2 ps (registers only). The target's triplication
check reports a failure for this unit, which holds no triplicated register, and the make
target ends with it. Not run: bringup-min, and the whole top with this RTL, so the path from
the data RAM through the response into the compute pipeline's register write is measured
only in parts (the compute core's worst from ``lsu_rsp_i`` is in the next section).
At the RTL with the TCM turn (load-store unit page, "TCM turn"), the same target on the same
day: 60,844 cells, 7,827 + 7,710 square microns, worst slack +157.2 ps on the same path
(``hart_cancel_i`` to ``lsu_rsp_o[54]``); with OpenSTA on that netlist, from
``tcm_req_ready_i`` +1,181.5 ps (into the turn's registers), to ``tcm_req_valid_o`` +349.1 ps
(port delays at both ends), and through the turn module at worst +598.9 ps.

Compute core
~~~~~~~~~~~~

``make synth UNIT=idscp_cmp_core NUM_CORES=1`` (server-main, ``syn/unit.sdc``), run four times
on 2026-12-19, with the paths below the specification's +250 ps found by OpenSTA on each
netlist (the critical path, and the worst path from every input port, to every output port
and between registers):

.. list-table::
   :header-rows: 1

   * - RTL
     - cells
     - area
     - worst slack (ps)
     - reg-to-reg (ps)
     - worst path
   * - commit ``0cc5702`` (before these changes)
     - 109,846
     - 14,054
     - +146.6
     - +869.5
     - ``dbg_req_i`` (abstract access address) through the shared CSR read multiplexer and
       the WB result into ``trace_o`` (``rd_wdata``); next ``hart_ctrl_i`` (``rst_req``) to
       ``trace_o``, +324.9
   * - commit ``0dac36c`` (Zilsd, back-to-back memory operations, registered ``rst_req`` and
       sleep, debug CSR read port, late ``minstret`` count, EX result last into the operands)
     - 112,207
     - 14,409
     - +216.1
     - +655.7
     - ``dbg_req_i`` (abstract CSR write enable) into ``mcycle_q[63]``: synthesis had made
       the write's select the carry-in of the 64-bit increment; next a register to
       ``trace_o``, +282.1; worst register path ``minstret_q`` (the read view's increment)
       through the CSR read and the WB result into the odd register bank's parity bit
   * - commit ``b03deb2`` (mcycle's increment as the register XOR its carries)
     - 111,746
     - 14,396
     - +179.5
     - +694.2
     - ``dbg_req_i`` into ``mcycle_q[63]`` again: the mapping still placed the late write
       select at the start of the carry chain
   * - commit ``5f1abef`` (abstract CSR write registered, WB CSR write enable without the
       load-store response)
     - 111,362
     - 14,404
     - **+291.1**
     - +732.1
     - ``minstret_q`` (the read view's increment) through the CSR read and the WB result
       into ``trace_o`` (``rd_wdata``); worst from ``lsu_rsp_i`` +500.1 (to ``trace_o``),
       ``trig_i`` +534.1, ``hart_ctrl_i`` +577.8 (to ``ic_req_o``), ``dbg_req_i`` +643.9;
       worst register path a CSR read into the odd register bank's parity bit

The compute core alone therefore meets the specification's +250 ps before placement at commit
``5f1abef`` (``make synth UNIT=idscp_cmp_core NUM_CORES=1``). Not measured: the whole top with
this pipeline (the other compute paths of the last whole-top run, the hart's debug and run
state through the front end's fetch request into the ITCM address and the EX mispredict into
the front end's kill and fetch-queue push, cross the front end and the instruction memories;
this run has the front end but not the instruction cache and its macros; the hart's sleep
request now leaves a flop), bringup-min, and any figure after placement.


Compute issue fields and front-end redirect ends, 2026-12-19
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make synth UNIT=idscp_cmp_frontend NUM_CORES=1`` and ``make synth UNIT=idscp_cmp_core
NUM_CORES=1`` (server-main, ``syn/unit.sdc``), one run each, on commit ``137de71`` (before) and
on the RTL with the pipeline split, the issue fields in the fetch buffer and the front end's
registered redirect ends (after; the compute pipeline and front-end pages, "Issue select" and
"Redirects, misses, wakes and errors"). The machine was heavily loaded during these runs (load
average 75 to 105), which changes run time, not the results.

.. list-table::
   :header-rows: 1

   * - design, RTL
     - cells
     - area
     - worst slack (ps)
     - reg-to-reg (ps)
     - worst path
   * - ``idscp_cmp_frontend``, before
     - 47,586
     - 6,563
     - +708.9
     - +1339.0
     - ``ic_req_ready_i`` to ``req_pc_q[31]``: acceptance, next fetch pc and the request select
   * - ``idscp_cmp_frontend``, after
     - 48,780
     - 6,746
     - **+767.3**
     - +1379.4
     - the same path; the added cells are the per-hart issue-field decode and the registered
       flush and flush pc of each aligner
   * - ``idscp_cmp_core``, before
     - 118,488
     - 15,367
     - +186.8
     - +592.7
     - ``minstret_q[2]`` of hart 0 through the CSR read and the WB result into ``trace_o``
       (the testbench trace port); worst register path ``minstret_q[2]`` into the odd
       register bank's parity bit of hart 1
   * - ``idscp_cmp_core``, after
     - 119,921
     - 15,545
     - +177.7
     - +609.2
     - the same path (``minstret_q[1]`` to ``trace_o``), on RTL the changes do not touch; the
       register paths gain 16.5 ps

The compute core's figure at commit ``137de71`` (+186.8 ps) is below the +291.1 ps of commit
``5f1abef`` above: the changes between those commits (Zilsd pairs, banked register file and
others) were not synthesized before, so the core alone no longer meets the specification's
+250 ps (known-issues list).

Where the redirect inputs end in the front end, read from the same two front-end netlists with
OpenSTA, the same libraries and ``syn/unit.sdc`` (``report_checks -from`` the ``redirect_i``
ports, run by hand, not a make target; the figure is the arrival after the port minus its
750 ps input delay, the worst over each register group):

.. list-table::
   :header-rows: 1

   * - endpoint
     - before (ps after the port)
     - after
   * - request address and parcel (``req_pc_q``, ``req_slot_q``)
     - 767.8, 706.0
     - 550.3, 501.3
   * - fetch pc (``fetch_pc_q``)
     - 689.3
     - 389.9
   * - kill of the cycle's request (``if1_kill_q``)
     - 684.4
     - 396.5
   * - speculative return stack (count, entries, pointer)
     - 600.3, 594.7, 565.2
     - not reached
   * - fetch-word queue entries (``wq_word_q``)
     - 532.9
     - not reached (valid bits 380.4)
   * - fetch buffer entries (``u_fetch_buffer.mem_q``)
     - 474.7
     - not reached
   * - aligner pc (``al_pc_q``), leftover half (``lo_*``)
     - 451.4, 449.6
     - not reached (registered flush pc 389.9)
   * - global history (``u_bpred.ghr_q``)
     - 428.5
     - 420.3

At the top level the EX mispredict arrives late in the cycle (the compute pipeline page, "Timing
of each stage", estimates 1.6 ns), so the front end's part of that path is now at most 550 ps
into two small register groups instead of 768 ps into the wide ones. The whole top has not been
synthesized with these changes.

Control core with voter cells, 2026-12-20
-----------------------------------------

``make synth UNIT=idscp_ctrl_core NUM_CORES=2`` (server-main, ``syn/unit.sdc``, slow corner,
before placement) on the control core with the voter cells (three ``MAJx2`` per voted bit),
before the per-copy resets and the counting pipeline of ``mtmrerr`` were added, on a loaded
machine; then ``syn-tmr`` on its netlist.

.. list-table::
   :header-rows: 1

   * - design, RTL
     - cells (macros)
     - area: cells + macros
     - worst slack (ps)
     - reg-to-reg slack (ps)
     - triplication on the flow's netlist
   * - ``idscp_ctrl_core``, voters as expressions (`Control core and TCM subsystem,
       2026-12-19`_, "after")
     - 58,986 (0)
     - 7,216
     - +189.2
     - +598.8
     - not checked then; ``make elab``'s check fails on that RTL (`Triplication on the
       netlist`_)
   * - ``idscp_ctrl_core``, voter cells
     - 62,215 (0)
     - 8,367
     - **+306.6**
     - +756.7
     - passed: 75 registers, 2,274 voted bits, 8,068 ``MAJx2`` cells in all (6,822 of them
       voters, the rest mapped by ABC from other logic), 6,822 flops
   * - ``idscp_ctrl_core``, voter cells, per-copy resets and the counting pipeline
       (``3fc1601``)
     - 64,319 (0)
     - 8,741
     - **+364.7**
     - +601.5
     - passed (by ``make synth`` itself): 77 registers, 2,434 voted bits, 8,646 ``MAJx2``
       cells in all

The voter cells cost 1,151 um2 (16 %). The critical path of the second row is unchanged in kind
(``trig_i[19]`` to ``axi_req_o[148]``, port to port at the 30 % budgets); the worst register-to-register path
ends in the multiplier's partial-product register. In the first run of ``syn-tmr`` on this
netlist four bits failed "D nets without a voter each": the mapper had put up to five
inverters and buffers between copy A's voter (``q_o``, of large fan-out) and copy A's select;
the check now walks through inverters and buffers without counting them toward its depth, and
then passes. With the counting pipeline (the mismatch vector and its new bits, 154 voted bits,
and the count) the core grows by 374 um2 more; its worst path runs from ``trig_i[81]`` into
``minstret`` (copy A), and the population count is not on the worst paths.

Units added since
-----------------

The context transfer queue, the error management unit, the watchdog, the interrupt controller,
the debug module and the restart, scrubber and injection logic came after the run above, so
none of the figures above includes them, and the whole top has not been timed with them.
``make synth UNIT=idscp_ctrl_core`` on the control core with its triggers, time-out and voter
self-test gave a worst slack of +162.7 ps (59,000 cells, up from about 46,200); the later runs
of the control core and the TCM subsystem are in `Control core and TCM subsystem,
2026-12-19`_. The specification's target for this release, at least +250 ps before placement
in both configurations, is therefore not yet shown (known-issues list).

What was not run
----------------

* ``make pnr`` has not been run, so no figure here is after placement, with wires, with a
  clock tree or at the fast corner, and no hold slack has been measured. The compute core
  alone is past 40,000 cells, so bringup-min is expected to need the unit-by-unit layout
  (``make pnr UNIT=<module>``).
* The units and the top were synthesized in server-main only. Synthesis of the whole top
  took 36 minutes (30 of them in ABC) with 4 cores; its timing took one minute.

Layout of bringup-min, unit by unit
-----------------------------------

``make pnr UNIT=idscp_wdt`` (bringup-min, ``syn/unit.sdc`` with both clocks, the RTL of commit
``e310edc``, 2026-12-20), one run; the only unit laid out so far. The run's final report step
was run a second time after the per-corner hook (``syn/pnr_corners.tcl``) was added, on the
same routed design.

.. list-table::
   :header-rows: 1

   * - unit
     - cells
     - area (um2)
     - setup WC / BC ws (ps)
     - hold WC / BC ws (ps)
     - TNS
     - router DRC
     - unrouted
   * - ``idscp_wdt``
     - 3,021
     - 363
     - +1141.9 / +1447.0
     - +48.8 / +17.7
     - 0
     - 0
     - 0

The floorplan's ``check_setup`` found no unclocked register pin and no unconstrained endpoint
(both clocks defined, 397 flops). A run of ``idscp_emu`` was started and stopped in its
floorplan to free the machine for the tests; the other units were not laid out. The
netlist simulation of bringup-min (one top-level test on the flow's netlist, the X check from
reset in Icarus) was not built.

Whole top level, server-main, with the voter cells
--------------------------------------------------

``make synth NUM_CORES=2`` (server-main, ``syn/idscp.sdc``) on the RTL of commit ``df5b2ce``
(the merged design of 2026-12-20: voter cells, per-copy resets, supervisory triplication,
NDMRESET and the load-store changes), one run of 46 minutes on a loaded machine:

.. list-table::
   :header-rows: 1

   * - cells (macros)
     - area: cells + macros
     - worst setup slack (ps)
     - worst clk_core slack of a logic path (ps)
     - triplication check of the flow's netlist
   * - 396,821 (70)
     - 52,757 + 93,200
     - -104,911.4 (one endpoint)
     - +448.3 (``u_ctrl.u_ex_stage.u_mul.u_partial_q``, all three copies)
     - failed on 5 of 5,332 voted bits

The one failing endpoint is ``u_sync_dbg.sync_meta_q[1]``: the top level samples the complex's
reset ``rst_core_n`` as data into the debug module's synchronizer (the reset state that system
bus access waits for), so the data path includes the reset net itself, unbuffered before
placement with tens of thousands of loads. It is a real path of the RTL: the reset state must
come from a flop of its own (reset by ``rst_core_n``, set to 1 on release) whose output drives
only the synchronizer. Every other clk_core endpoint meets the specified +250 ps margin; the
next worst is the control core's multiplier partial product (+448.3 ps), then the compute
register-file scrubber's reported flags (+465.8 ps). The triplication check of the flow's
netlist (the same script as ``make elab``'s, on ``1_2_yosys.v``) found copy A of bits 2 to 5 of
the context queue's control register (``u_ctq.u_regs.u_ctl_q``) missing from the netlist and
bit 2 of the ITCM bank's control register (``u_tcm.u_itcm.u_ctl``) with no flop in any copy
(a constant bit, which the unit check counts as constant but the whole-top check does not);
both are in the known-issues list. bringup-min was not synthesized at this RTL.
