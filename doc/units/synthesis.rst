Synthesis and timing flow
=========================

The asap7 flow runs the stock OpenROAD-flow-scripts (ORFS) with the settings in ``syn/``. It
synthesizes with Yosys (slang front end), times the netlist with OpenSTA at the slow corner,
and for a release lays out the bringup-min configuration.

Files
-----

====================  ==========================================================================
file                  contents
====================  ==========================================================================
``synth.mk``          the ``synth`` and ``pnr`` targets, included by the top ``Makefile``
``config.mk``         the ORFS design configuration: platform, sources, corners, RAM macros
``idscp.sdc``         the top-level constraints (clk_core 2500 ps, clk_aon 10000 ps, port delays,
                      driving cell and load)
``unit.sdc``          the constraints of every unit built or laid out alone: ``clk_i`` or
                      ``clk_core_i`` at 2500 ps, ``clk_aon_i`` at 10000 ps where the unit has
                      it, every other port with the same delays, driving cell and load as at the
                      top
``units/``            settings of single units (those without a ``Cfg`` parameter)
``pre_cts.tcl``       the hook of the layout steps before clock-tree synthesis (data pins only)
``pnr_corners.tcl``   the hook after the layout's final report: setup and hold slack per corner
                      and the count of unrouted nets, as metrics
``sta.tcl``           OpenSTA setup report of a synthesized netlist at the slow corner, with the
                      named paths of the whole top
``flist.py``          flattens ``rtl/idscp.f`` for ORFS, reading ``syn/ram/ram.f`` (the asap7 RAM
                      wrappers) in place of ``rtl/common/ram.f`` (the simulation models)
``report.py``         summarizes the reports and fails on a missing report, section or named
                      path, on a missed setup margin, on an unclocked or unconstrained pin, on a
                      failed triplication check, and in the layout table on any failed check
``check_tmr.py``      the triplication check of a mapped netlist (`Triplication on the netlist`_)
``cells/``            the asap7 voter wrapper ``idscp_tmr_vote`` (one ``MAJx2`` per bit) and its
                      file list ``vote.f``, read in place of ``rtl/common/vote.f``
``ram/``              the asap7 versions of ``idscp_ram_1p`` and ``idscp_ram_2p_mask`` (the
                      list takes ``idscp_ram_2p`` from ``rtl/common``) and the macro models
                      for netlist simulation
====================  ==========================================================================

Running
-------

``FLOW_HOME`` must name the ORFS ``flow`` folder; ``yosys``, ``openroad`` and ``sta`` must be
on ``PATH``. The flow uses at most ``NUM_CORES`` (default 4) threads.

``make synth``
  Synthesizes ``idscp_top`` in server-main (``Config = 0``), reports setup timing at the
  slow corner with ``syn/idscp.sdc`` (``sta.tcl``) and checks triplication on the netlist
  (``syn-tmr``). It fails when the worst setup slack is below **+250 ps**, the margin that a
  netlist before placement must keep for what placement, buffering, wires and the clock tree
  add (ideal clocks, no wires, unbuffered high-fan-out nets before it); when OpenSTA's
  ``check_setup`` counts any unclocked register pin, unconstrained endpoint or port without a
  delay; when a named path of ``sta.tcl`` is not found in the netlist; or when the
  triplication check fails.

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
  ``syn/unit.sdc``, one unit at a time. The top level's own cells are units too:
  ``idscp_top_glue`` (the reset synchronizers, the top's crossings, the voter-event and status
  registers), and the two cells the top instantiates beside it, ``idscp_periph_tag_echo`` (laid
  out once for its six instances) and ``idscp_sync_2ff_tmr`` (the fetch-enable synchronizer).
  ``report.py`` reads each unit's reports into one row of a table: cells, area, setup and
  hold WNS/TNS at the slow (WC) and fast (BC) corners, router DRC count, unrouted nets, and
  the result. The unrouted count is taken on the routed design by ``pnr_corners.tcl``: every
  signal net with two or more pins and no routed wire (and no connection by abutment). A unit
  fails on a router DRC violation, an unrouted net, negative setup or hold slack at either
  corner, an unclocked register pin, an unconstrained endpoint or port (the floorplan's
  ``check_setup``), or a missing report or metric; the table fails when any unit fails.
  ``UNIT=<module>`` lays out that unit alone. It runs outside CI; a unit of about 40,000
  cells takes two hours and 15 GB.

``make netlist-boot SYN_CFG=bringup-min``
  One top-level test on the same netlist in the same simulator: the testbench
  ``dv/tb/netlist/tb_netlist_boot.sv`` boot-loads the program ``dv/tests/cases/netlist_boot.S``
  into the ITCM through the AXI4 subordinate (single-beat writes, each answered OKAY), raises
  ``ctrl_fetch_en_i``, waits for ``doorbell_o`` (which the program sets only when its sum of 1
  to 10 is 55) and reads the stored sum back through the subordinate.

``make netlist-x SYN_CFG=bringup-min``
  The flow's netlist of ``idscp_top`` (run ``make synth`` of that configuration first) from X
  in Icarus Verilog, with the platform's asap7 cell models read where they lie under
  ``FLOW_HOME`` and the macro models of ``syn/ram/models``: the testbench
  ``dv/tb/netlist/tb_netlist_x.sv`` holds both resets low for 16 clk_core cycles with both
  clocks running and every input idle, releases them with the control core's fetch enabled,
  and fails when a control output (every valid, ready and response-error line of the AXI4 and
  APB ports, the error, reset-request, doorbell and status outputs) is unknown at any
  falling clk_core edge of the next 2,000 cycles.

Reports go to ``build/synth/``: ``<design>-<config>.rpt`` (cells, area, worst setup slack and the
critical path's end points, the named paths, the ``check_setup`` counts, the result of each check)
and ``<design>-<config>.timing.rpt`` (the full critical path, the 30 worst endpoints, the 10 worst
register-to-register paths, the named paths in full, unconstrained endpoints),
``pnr-bringup-min.rpt`` (the layout table; ``pnr-<unit>.log`` holds each unit's flow output),
``netlist-x-<config>/sim.log`` and ``netlist-boot-<config>/sim.log``. ORFS's own logs, reports and
results sit under ``build/synth/{logs,reports,results}/asap7/<design>/<config>/``. A target fails
when a tool, a flow step, a report or a report section is missing.

Named paths
~~~~~~~~~~~

``sta.tcl`` reports the worst path of each of these in the whole top (found by the cells and
nets it starts from, runs through or ends at; a pattern that matches nothing fails):

* compute branch resolution to issue: from the EX stage registers (``u_cmp.u_pipeline.ex_q``)
  through the mispredict's per-hart flush of RR and the issue select (``ex_flush_hart``);
* the load-store unit's response into the compute pipeline: from any register or RAM of
  ``u_lsu`` to a register of ``u_cmp.u_pipeline``;
* the data-cache lookup: from the data-cache RAM macros (``u_lsu.u_dcache``) through the SECDED
  decoders, forwarding, way select and alignment, to wherever it ends.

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
* Ports, in ``idscp.sdc`` and ``unit.sdc`` alike: a maximum input and output delay of 30 % of
  the port's clock period (the neighbour's share of the cycle); a minimum input delay of 0 (a
  neighbour's flop with nothing behind it, on a clock that arrives earlier) and a minimum
  output delay of -50 ps (the receiving flop's hold time, under 10 ps in the asap7 flop
  models at the fast corner, and 40 ps of clock skew between the two blocks), so that a port
  path's hold check starts with no margin from the port; an asap7 ``BUFx2`` driving every
  input and a 4 fF load on every output (about four ``BUFx2`` inputs and their wire, the load
  the flow's synthesis step assumes per output).
* ``unit.sdc`` takes a unit's clk_core port delays against the clock's arrival at one of the
  unit's own flops (``-reference_pin``, the first clk_core register's clock pin): a unit laid
  out alone shares the complex's clock tree with its neighbours, so after clock-tree synthesis
  a port is timed against the edge its flops see, not against the ideal edge that no flop
  sees. With the ideal edge, every input path into a flop showed a hold violation of the whole
  insertion delay (``make pnr UNIT=idscp_axi_sub``: 1,092 hold buffers inserted against
  -122 ps on the FIFO inputs, then the flow stopped on the resizer's buffer limit); the skew
  between the neighbours stays in the 50 ps of the minimum output delay. Before clock-tree
  synthesis the reference is the ideal edge, so synthesis results are unchanged.
* ``unit.sdc`` checks no hold from an input port to an output port: such a path runs from a
  flop of one neighbour through the unit to a flop of another, and the launching neighbour's
  own minimum output delay (50 ps after its clock edge) already covers the capturing flop's hold
  time and the skew between them. Checked against the minimum input delay of 0, every
  feedthrough asked for the whole 50 ps again (``make pnr UNIT=idscp_tcm_port_mux``: 254
  response outputs at -48.9 ps, 143 hold buffers, then the resizer's buffer limit). Setup is
  checked on these paths.
* ``HOLD_SLACK_MARGIN = 20``: the flow repairs hold after clock-tree synthesis and global
  routing with parasitics estimated from placement and global routes; the detailed routes then
  moved registered outputs of ``idscp_axi_mgr`` a few ps below the constraint (-2.7 ps at BC,
  a flop straight into ``err_o``). Repairing to 20 ps above the constraint keeps the final
  check positive.
* ``unit.sdc`` adds a setup uncertainty of 50 ps and a hold uncertainty of 10 ps on each
  clock, a 320 ps transition limit, and ``test_mode_i`` held at 0 by case analysis (the scan
  bypass of the reset synchronizers is not timed); its comments say how each asynchronous
  input (resets, interrupt sources, fetch enable, boot address) is treated and why. No port
  is exempted from timing except the testbench-only trace ports and, for the watchdog, the
  always-on reset into ``clk_core`` (below).
* Always-on reset into ``clk_core``. ``idscp.sdc`` has no exception for it: the port
  ``rst_aon_ni`` reaches only the clk_aon flops of the always-on reset synchronizer (its test
  bypass is removed by the case analysis), and clk_core logic sees the always-on reset only
  from flops, the watchdog's interface reset cell (``idscp_rdc_sync``) taking the synchronized
  reset at the asynchronous reset of its own reset synchronizer, a clk_aon-to-clk_core path
  within the crossing bound. ``unit.sdc`` keeps ``set_false_path -from rst_aon_ni -to clk_core``
  for the watchdog alone: there the port itself reaches those two clk_core flops, at their
  asynchronous reset (an assertion at any time is their purpose, the release is re-timed by
  them), and its input delay is stated against clk_aon, so a bound into clk_core would compare
  unrelated edges. No other clk_core flop sees the port (`Watchdog unit, reset-domain
  crossing`_).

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

* three flops drive ``copy_a_q``, ``copy_b_q``, ``copy_c_q`` of the bit, through inverters and
  buffers only (an inverted flop output, and the inverters and buffers that the flow's mapping
  puts after a flop: six of them on copy A of the context queue's ``rst_prev`` bits in
  server-main), unless the three copies are the same constant (a
  field that synthesis removed: a constant net, or in the flow's netlist a net driven from a
  ``TIELO`` or ``TIEHI`` cell through inverters and buffers, such as the AMO bit of the ITCM
  bank's pipeline control, which has no AMO unit);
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

Paths the unit-by-unit layout leaves unchecked
----------------------------------------------

``make pnr`` lays out every unit against its port budgets, so what lies between the units is
never placed, routed or timed after placement:

* Every path that crosses a unit boundary is checked as two halves, each against the 30 %
  budget of the other side: a unit may spend 1,700 ps from a flop to its output and the next
  unit 1,700 ps from its input to a flop, 3,400 ps in all against the 2,500 ps period. The
  sum is timed only by ``make synth`` of the whole top, before placement (ideal clocks, no
  wires). The longest such chains go through the units' combinational port-to-port paths:
  the compute pipeline's requests through the load-store unit, the AXI4 manager's client
  ports and the TCM's compute ports to the ready and response signals, the peripheral
  crossbar's request to its ready, the control core's data request through the TCM port
  multiplexers into the TCM macros.
* The wires between units, and the top level's own combinational logic between unit ports:
  the per-hart interrupt merge of the interrupt controller, error management unit, watchdog
  and context queue lines, the OR of the TCM multiplexers' voter levels and the assembly of
  the supervisory disagreement vector, the debug request routing and the struct packing of the
  AXI4 ports.
* The reset distribution from the glue unit to every unit: each unit takes its reset as a
  port with the budgets above, so recovery and removal at its flops are checked against those
  budgets, not against the glue's reset synchronizer and a real reset tree across the die.
* Clock skew between units: each unit has its own clock tree, balanced to its own flops only,
  while the minimum port delays assume at most 40 ps between two blocks' trees.
* The compute core's own flops outside its two laid-out sub-units (``hart_rst_q``, the
  registered hart reset request, one per hart), which are in no unit of ``PNR_UNITS``.

Results
-------

Whole top level
~~~~~~~~~~~~~~~

``make synth NUM_CORES=2`` (server-main) and ``make synth SYN_CFG=bringup-min NUM_CORES=2``,
slow corner (WC), before placement (ideal clocks, no wires, reset nets unbuffered), with the
port constraints above; one run each, at the RTL with the TCM's grants in a compute holder's
place (server-main about 50 minutes of synthesis at a load average of 6 to 11, bringup-min about 33). Cells include the RAM
macros; area is the library area in square microns, standard cells and RAM macros apart. The
worst path is over all paths, ports included; none of them ends at a testbench-only port (the
top has none).

.. list-table::
   :header-rows: 1

   * - configuration, RTL
     - cells (macros)
     - area: cells + macros
     - worst setup slack (ps)
     - worst path
     - triplication, ``check_setup``
   * - server-main, commit ``c9c0d0f`` (the release's RTL but for a comment)
     - 406,236 (72)
     - 53,964 + 93,700
     - **+431.1** (TNS 0)
     - copy B of the control core's memory-stage instruction register (``u_mw_insn_q``, bit 63)
       through its voter and the forwarding into the multiplier's partial-product register
       (``u_partial_q``, copy A, bit 66): arrival 1,984.2 ps
     - passed: 192 registers, 5,332 voted bits (1 constant), 2 reset synchronizers; no
       unclocked or unconstrained pin
   * - bringup-min, commit ``c9c0d0f`` (the same)
     - 281,298 (12)
     - 38,087 + 6,922
     - **+465.2** (TNS 0)
     - copy A of the control core's memory-stage instruction register (bit 97) through its
       voter and the forwarding into copy A of the multiplier's partial-product register (bit
       130): arrival 1,950.1 ps
     - passed: 162 registers, 4,518 voted bits (1 constant), 2 reset synchronizers; no
       unclocked or unconstrained pin

Both meet the +250 ps margin. The endpoint that failed by 104.9 ns before (the reset net
``rst_core_n`` sampled as data into the debug module's synchronizer ``u_sync_dbg``) now starts at
the reset-state flop ``u_sys_rst_state``: the worst path into that synchronizer (OpenSTA on the
bringup-min netlist of ``530efb8``, ``report_checks -to`` its first flops, not a make target) comes
from the ``dbg_en_i`` port, +1,664.8 ps. The triplication check of the flow's netlist passes after
two corrections of the check itself: copy A of the context queue's ``rst_prev`` bits is its own
flop, behind six inverters and buffers that the check did not walk through, and the ITCM bank's AMO
bit (no AMO unit in that bank) is tied off by a ``TIELO`` cell in all three copies, which the check
now reads as a constant.

The named paths (``sta.tcl``; slack in ps, arrival in ps after it):

.. list-table::
   :header-rows: 1

   * - path
     - server-main
     - bringup-min
   * - compute branch resolution to issue: from an EX operand register (``ex_q``) through the
       branch compare, the mispredict and the per-hart flush to the issue stage's state
     - +647.9 (1,783.0, into ``rr_q``)
     - +747.6 (1,694.0, into ``rr_q``)
   * - load-store response into the compute pipeline: from the load-store unit's state through
       the response decision and the buffer trees of its fan-out into a register-file word
     - +517.7 (1,896.8, from ``u_lsu.u_front.rq_o``)
     - +559.1 (1,882.4, from the data cache's scrubber)
   * - data-cache lookup: a data RAM macro through the lookup (SECDED decode, way select,
       alignment) and the load result's writeback into a register-file word
     - +556.9 (1,873.7)
     - +597.3 (1,844.1)

Layout of bringup-min, unit by unit
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make pnr UNIT=<unit>`` (bringup-min, ``syn/unit.sdc``), one run each; the setup and hold columns
are the worst slack at the slow (WC) and fast (BC) corners after routing (parasitics estimated
from global routing), TNS 0 in every column. At this release's RTL (``idscp_tcm`` at commit
``c9c0d0f``, whose RTL a later commit changes in a comment; the other units at ``6753241``,
whose RTL the later commits change only in ``rtl/tcm`` and in comments), with the constraints of this release; the letters say
which of its three layout settings a run had, each added when a run before it failed
(`Settings`_): A, the port delays against a flop's clock pin; B, no hold check from an input port
to an output port; C, hold repair with a 20 ps margin.

.. list-table::
   :header-rows: 1

   * - unit (settings)
     - cells
     - area (um2)
     - setup WC / BC (ps)
     - hold WC / BC (ps)
     - router DRC
     - unrouted
   * - ``idscp_axi_sub`` (A)
     - 5,452
     - 685
     - +232.2 / +627.4
     - +26.1 / +2.1
     - 0
     - 0
   * - ``idscp_tcm`` (A, B, C)
     - 19,680
     - 7,964
     - +163.0 / +580.4
     - +66.8 / +13.3
     - 0
     - 0
   * - ``idscp_tcm_port_mux`` (A, B)
     - 717
     - 53
     - +559.2 / +768.8
     - +25.8 / +5.0
     - 0
     - 0
   * - ``idscp_intc`` (A, B)
     - 7,601
     - 926
     - +516.8 / +1164.0
     - +2.8 / +1.3
     - 0
     - 0
   * - ``idscp_emu`` (A, B, C)
     - 21,447
     - 2,671
     - +572.8 / +1184.4
     - +46.0 / +13.1
     - 0
     - 0
   * - ``idscp_cmp_frontend`` (A, B, C)
     - 26,407
     - 3,526
     - +528.8 / +1157.6
     - +45.6 / +15.3
     - 0
     - 0
   * - ``idscp_periph_xbar`` (A, B, C)
     - 17,046
     - 2,130
     - +230.9 / +619.9
     - +55.2 / +13.6
     - 0
     - 0
   * - ``idscp_dbg`` (A, B, C)
     - 7,216
     - 766
     - +423.2 / +691.9
     - +52.4 / +15.4
     - 0
     - 0
   * - ``idscp_hrc`` (A, B, C)
     - 6,324
     - 830
     - +904.4 / +1345.7
     - +42.1 / +17.4
     - 0
     - 0
   * - ``idscp_icache`` (A, B, C)
     - 11,338
     - 1,750
     - +461.1 / +730.4
     - +42.3 / +6.9
     - 0
     - 0
   * - ``idscp_ctq`` (A, B, C)
     - 11,372
     - 1,405
     - +650.5 / +1197.0
     - +47.4 / +17.2
     - 0
     - 0
   * - ``idscp_wdt`` (A, B, C)
     - 3,401
     - 394
     - +992.4 / +1385.1
     - +56.8 / +18.1
     - 0
     - 0
   * - ``idscp_sync_2ff_tmr`` (A, B, C)
     - 93
     - 4
     - +1510.9 / +1613.9
     - +52.2 / +17.5
     - 0
     - 0
   * - ``idscp_sysctrl`` (A, B, C)
     - 2,414
     - 292
     - +1026.8 / +1407.0
     - +51.2 / +17.2
     - 0
     - 0
   * - ``idscp_top_glue`` (A, B, C)
     - 484
     - 41
     - +763.4 / +863.9
     - +52.2 / +18.2
     - 0
     - 0
   * - ``idscp_periph_tag_echo`` (A, B, C)
     - 141
     - 14
     - +1328.5 / +1529.1
     - +53.4 / +19.0
     - 0
     - 0
   * - ``idscp_axi_mgr`` (A, B, C)
     - 18,809
     - 2,432
     - +134.4 / +566.2
     - +48.4 / +14.5
     - 0
     - 0

Each row passed every check of the table (the floorplan's ``check_setup`` found no unclocked or
unconstrained pin). The TCM subsystem's WC setup path is port to port, ``ctrl_d_req_i`` to
``cmp_d_req_ready_o`` at the 30 % budgets; register to register +690.3 ps. The runs that failed on the way, each the reason of a setting (`Settings`_
gives their figures): ``idscp_axi_sub`` with the port delays against the ideal edge;
``idscp_tcm_port_mux`` with A only, and before that with too small a core for its 555 ports;
``idscp_periph_xbar`` with A only (-1.0 ps hold at BC, a feedthrough from ``tgt_rsp_i`` to
``rsp_o``); ``idscp_axi_mgr`` with A and B. For a unit this release does not change, a failed run
was at the commit before it. Not laid out at this release's RTL and constraints:
``idscp_ctrl_core``, ``idscp_cmp_pipeline``, ``idscp_lsu``; so ``make pnr`` as a whole has not
run. Earlier runs of four units of the table, at earlier RTL and before the settings above:

.. list-table::
   :header-rows: 1

   * - unit, RTL
     - cells
     - area (um2)
     - setup WC / BC (ps)
     - hold WC / BC (ps)
     - router DRC
     - unrouted
   * - ``idscp_top_glue``, ``888f4d6``
     - 475
     - 40
     - +786.0 / +874.1
     - +18.3 / +2.8
     - 0
     - 0
   * - ``idscp_periph_tag_echo``, ``97201b5``
     - 148
     - 14
     - +1270.9 / +1501.2
     - +20.1 / +1.6
     - 0
     - 0
   * - ``idscp_sync_2ff_tmr``, ``97201b5``
     - 92
     - 4
     - +1502.8 / +1609.3
     - +29.4 / +4.0
     - 0
     - 0
   * - ``idscp_wdt``, ``e310edc`` (the port constraints before the minimum delays, driving
       cell and load)
     - 3,021
     - 363
     - +1141.9 / +1447.0
     - +48.8 / +17.7
     - 0
     - not counted (the column was a constant then)
   * - ``idscp_wdt``, ``0b665f9`` (the reset-domain crossing; port constraints as in the
       previous row)
     - 3,079
     - 369
     - +1144.9 / +1452.5
     - +47.2 / +18.8
     - 0
     - 0

The checks shown failing once, each on a case that must fail:

* ``make synth``'s margin: ``sta.tcl`` and ``report.py synth`` on the glue unit's netlist with
  ``unit.sdc`` at a clk_core period of 800 ps: ``synth checks worst setup slack 141.7 ps below
  the +250 ps margin``, exit 1 (at 2,500 ps: +908.1 ps, passed).
* ``make synth``'s ``check_setup`` counts: the same netlist with ``clk_aon`` left undefined:
  ``check_setup: 3 unclocked register/latch pins; check_setup: 4 unconstrained endpoints``,
  exit 1.
* ``make pnr``'s unrouted count: ``pnr_corners.tcl``'s count on the glue unit's globally
  routed design (``5_1_grt.odb``, before detailed routing) gives 431 unrouted nets; with that
  count in the unit's metrics ``report.py pnr`` prints ``431 unrouted nets`` and exits 1; on the
  routed design the count is 0 and the row passes.

Netlist check from X
~~~~~~~~~~~~~~~~~~~~

``make netlist-x SYN_CFG=bringup-min`` on the netlist of the bringup-min run above (281,298
cells, the asap7 cell models and the macro models; Icarus Verilog 13): every control output
known in each of the 2,000 cycles after reset, ``NETLIST X CHECK PASSED``; about 9 minutes to
compile and simulate on a loaded machine. The same check on the server-main netlist of the
run above (``SYN_CFG=server-main``) passed too. The check watches the ports only: which
internal state was still unknown, and how far the control core got after the TCMs' zero fill,
was not examined.

``make netlist-boot SYN_CFG=bringup-min`` on the same netlist: ``NETLIST BOOT TEST PASSED:
doorbell_o set, sum 55``; ``doorbell_o`` rises 79 cycles after the fetch enable, as with the same
testbench on the RTL in Verilator (not a make target); about 3 minutes to compile and
simulate. Shown failing at an earlier commit: on the netlist of ``530efb8``, whose subordinate's
readies were high while its FIFOs were still held in reset, the first write was taken at the
first edge after the release and never answered; the same testbench on the RTL of ``530efb8`` in
Verilator fails the same way (``NETLIST BOOT TEST FAILED: no write response``).

Watchdog unit, reset-domain crossing
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make synth UNIT=idscp_wdt NUM_CORES=1`` (server-main) on the watchdog with its reset-domain
crossing (``idscp_rdc_sync`` for the interface reset, the request handshake's hand-over one
edge after acceptance): worst setup slack +1,176.4 ps at the slow corner, TNS 0. The make
target then fails in its triplication check, which finds no triplicated register in the
watchdog (it has none). The same netlist timed by OpenSTA with ``unit.sdc`` less its
``rst_aon_ni`` exception and with recovery and removal checks on: the only endpoints from
``rst_aon_ni`` into ``clk_core`` are the asynchronous resets of
``u_rst_if.u_rst_sync.rst_meta_q`` and ``rst_out_q`` (-484.2 ps each against the one-period
crossing bound, from the 3,000 ps input delay against clk_aon), which the exception covers.

Last runs of single units
~~~~~~~~~~~~~~~~~~~~~~~~~

``make synth UNIT=<unit>`` (server-main, ``syn/unit.sdc``), the last run of each unit. Only the
TCM subsystem was run at the current RTL and constraints; the other rows are of earlier RTL,
with one port delay for minimum and maximum and before the driving cell and load.

.. list-table::
   :header-rows: 1

   * - unit, RTL
     - worst setup slack (ps)
     - worst path
   * - ``idscp_ctrl_core``, ``3fc1601``
     - +364.7
     - ``trig_i[81]`` into ``minstret`` (copy A); triplication passed
   * - ``idscp_cmp_core``, ``137de71``
     - +177.7
     - ``minstret_q[1]`` to the testbench-only ``trace_o``, which the unit constraints exempt
       since; register to register +609.2
   * - ``idscp_cmp_frontend``, return-stack parity (2026-12-19)
     - +617.0
     - ``ic_req_ready_i`` to ``req_pc_q[30]``
   * - ``idscp_tcm``, ``c9c0d0f``, the grants in a compute holder's place
     - +141.1
     - ``cmp_d_req_i`` (address) to ``sub_req_ready_o``, port to port at the 30 % budgets: the
       address decode (about 250 ps), the arbiter's terms and the grant, then four buffer
       stages of a fan-out of ten each (184 ps) before the ready's OR; register to register
       +758.2. Laid out, the unit meets the same budgets with +163.0 ps (`Layout of
       bringup-min, unit by unit`_)
   * - ``idscp_icache``, one set per metadata row (2026-12-20)
     - +601.7
     - ``hart_cancel_i`` into the data macros' read address (the last gate driving 20 macro pins
       unbuffered before placement); register to register +1,267.8
   * - ``idscp_lsu``, data-cache row registers, the uncached hold and the TCM turn (2026-12-20)
     - +157.2
     - ``hart_cancel_i`` through the decision and the load alignment into ``lsu_rsp_o[63:54]``,
       port to port at the 750 ps budgets (+177.6 before the TCM turn); register to register
       +905.8 and from the data RAM macros to the load data +298.8, to ``retry`` +532.5 (before
       the TCM turn); from ``tcm_req_ready_i`` into the turn's registers +1,181.5, through the
       turn module +598.9
   * - ``idscp_axi_mgr``, 2026-12-18
     - +171.1
     - ``client_req_i`` to ``client_rsp_o``, port to port
   * - ``idscp_axi_sub``, 2026-12-18
     - +1147.9
     - ``u_wr.u_burst.beats_left_q`` to ``reg_req_o``
   * - ``idscp_wdt``, reset-domain crossing (2026-12-20)
     - +1176.4
     - not recorded; the only endpoints from ``rst_aon_ni`` into ``clk_core`` are the two flops of
       the interface reset cell's synchronizer (`Settings`_)
   * - ``idscp_periph_xbar``, 2026-12-18
     - +528.1
     - ``req_i`` to ``req_ready_o``, port to port

The port-to-port rows spend 60 % of the period on the two port budgets; inside the whole top
those paths are timed end to end, and the whole-top runs above meet the margin.

What was not run
~~~~~~~~~~~~~~~~

* ``make pnr`` of ``idscp_ctrl_core``, ``idscp_cmp_pipeline``, ``idscp_lsu`` at this release's RTL
  and constraints, so the release check "every net routed, no router DRC violation, no negative
  setup or hold slack at either corner" is shown for the 17 units of the table above only.
* ``make netlist-boot`` in server-main, and any top-level test on a netlist other than
  ``netlist_boot``.
* Single-unit synthesis at the current RTL of any unit but the TCM subsystem.
