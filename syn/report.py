#!/usr/bin/env python3
"""Summarize and check the asap7 flow's reports for make synth and make pnr.

synth STAT TIMING TMR: reads the Yosys statistics (synth_stat.txt), the OpenSTA report of
syn/sta.tcl and the triplication check of the netlist (syn/check_tmr.py's report) and prints
cells, area (RAM macros apart), the worst setup path, the named paths of syn/sta.tcl, the
check_setup counts and the triplication summary; exits 1 when the worst setup slack is below
the pre-placement margin (SETUP_MARGIN_PS), when check_setup counts any unclocked register pin
or unconstrained endpoint or port, or when the triplication check failed.
pnr LOG_DIR REPORT_DIR: reads one unit's layout metrics (the logs' JSON files) and the
floorplan's check_setup, and prints one tab-separated row: cells, area, setup and hold WNS/TNS
at the slow (WC) and fast (BC) corners, router DRC count, unrouted nets (counted on the routed
design by syn/pnr_corners.tcl); exits 1 when a release check fails.
pnr-table ROWS: prints the rows of every unit as one table; exits 1 when a row failed.
Either mode exits 1 when a report or one of its sections is missing: a check that cannot
run fails.
"""

import glob
import json
import os
import re
import sys

MACRO = re.compile(r"^fakeram|^fakeregfile")
# Setup margin before placement: the netlist has no wires, no clock tree and unbuffered
# high-fan-out nets, which placement, buffering and clock-tree synthesis add; the synthesis
# page ("Running") gives the margin that the synthesized netlist must keep for them.
SETUP_MARGIN_PS = 250.0
CHECK_SETUP = re.compile(r"There (?:is|are) (\d+) (unclocked register/latch pins?|"
                         r"unconstrained endpoints?|input ports? missing set_input_delay|"
                         r"output ports? missing set_output_delay)")


def fail(message):
    print("report.py: " + message)
    sys.exit(1)


def read(path):
    if not os.path.isfile(path):
        fail("missing report " + path)
    with open(path, encoding="utf-8", errors="replace") as handle:
        return handle.read()


def synth(stat_path, timing_path, tmr_path):
    stat = read(stat_path)
    timing = read(timing_path)
    tmr = read(tmr_path)
    tmr_line = re.search(r"^TMR check: .*$", tmr, re.M)
    if not tmr_line:
        fail("triplication summary missing in " + tmr_path)
    total = re.search(r"^\s+(\d+)\s+\S+\s+cells$", stat, re.M)
    area = re.search(r"Chip area for module '\\?(\S+)': ([0-9.]+)", stat)
    if not total or not area:
        fail("cell count or chip area missing in " + stat_path)
    macros = 0
    macro_area = 0.0
    cells_block = stat[total.end():area.start()]
    seen = set()
    for count, cell_area, name in re.findall(r"^\s+(\d+)\s+(\S+)\s+(\S+)$", cells_block, re.M):
        if MACRO.match(name) and name not in seen:
            seen.add(name)
            macros += int(count)
            macro_area += float(cell_area)
    for section in ("== Worst setup slack", "== Critical path", "== Worst endpoints",
                    "== Worst register-to-register paths", "== Named paths",
                    "== Unclocked and unconstrained checks", "== End of report"):
        if section not in timing:
            fail("section '%s' missing in %s" % (section, timing_path))
    slack = re.search(r"^worst slack (?:max )?(\S+)", timing, re.M)
    tns = re.search(r"^tns (?:max )?(\S+)", timing, re.M)
    # The section holds one path per path group (clock); the critical path is the one of
    # least slack among them.
    crit = timing.split("== Critical path", 1)[1].split("\n== ", 1)[0]
    paths = []
    for part in crit.split("Startpoint: ")[1:]:
        path_slack = re.search(r"^\s*(-?[\d.]+)\s+slack \((?:MET|VIOLATED)\)", part, re.M)
        end_name = re.search(r"^Endpoint: (.*)$", part, re.M)
        if path_slack and end_name:
            paths.append((float(path_slack.group(1)), part.split("\n", 1)[0], end_name.group(1)))
    if not slack or not tns or not paths:
        fail("worst slack, TNS or critical path missing in " + timing_path)
    _, start_name, end_name = min(paths)
    problems = []
    worst = float(slack.group(1))
    if worst < SETUP_MARGIN_PS:
        problems.append("worst setup slack %.1f ps below the +%.0f ps margin"
                        % (worst, SETUP_MARGIN_PS))
    checks = section_text(timing, "Unclocked and unconstrained checks")
    setup_counts = CHECK_SETUP.findall(checks)
    for count, what in setup_counts:
        problems.append("check_setup: %s %s" % (count, what))
    named = named_paths(timing, timing_path)
    print("design            %s" % area.group(1))
    print("cells             %s (%d RAM macros)" % (total.group(1), macros))
    print("area              %.0f um2 (standard cells %.0f, RAM macros %.0f)"
          % (float(area.group(2)), float(area.group(2)) - macro_area, macro_area))
    print("worst setup slack %s ps at WC" % slack.group(1))
    print("TNS               %s ps" % tns.group(1))
    print("critical path     %s" % start_name)
    print("               -> %s" % end_name)
    for title, path_slack, path_start, path_end in named:
        print("named path        %s: %s ps" % (title, path_slack))
        print("                  %s -> %s" % (path_start, path_end))
    print("setup margin      +%.0f ps: %s" % (SETUP_MARGIN_PS,
                                              "met" if worst >= SETUP_MARGIN_PS else "MISSED"))
    print("check_setup       %s" % ("; ".join("%s %s" % c for c in setup_counts)
                                    if setup_counts else "no unclocked or unconstrained pin"))
    print("triplication      %s" % tmr_line.group(0).split(": ", 1)[1])
    for line in re.findall(r"^TMR CHECK FAILED: .* in all$", tmr, re.M):
        print("                  %s" % line)
    if tmr_line.group(0).endswith("FAILED"):
        problems.append("triplication check failed")
    print("synth checks      " + ("; ".join(problems) if problems else "passed"))
    if problems:
        sys.exit(1)


def section_text(text, name):
    """The body of one '== name' section of a report written by syn/sta.tcl."""
    return text.split("== " + name, 1)[1].split("\n== ", 1)[0]


def named_paths(timing, timing_path):
    """The paths of the section 'Named paths': (title, slack, start, end) each; a title whose
    path was not found in the netlist fails, since the check it stands for did not run."""
    body = section_text(timing, "Named paths")
    found = []
    for part in body.split("-- path: ")[1:]:
        title = part.split("\n", 1)[0].strip()
        path_slack = re.search(r"^\s*(-?[\d.]+)\s+slack \((?:MET|VIOLATED)\)", part, re.M)
        start = re.search(r"^Startpoint: (.*)$", part, re.M)
        end = re.search(r"^Endpoint: (.*)$", part, re.M)
        if not path_slack or not start or not end:
            fail("named path '%s' not found in %s" % (title, timing_path))
        found.append((title, path_slack.group(1), start.group(1), end.group(1)))
    return found


CORNERS = ("WC", "BC")


def pnr_metrics(log_dir):
    metrics = {}
    paths = sorted(glob.glob(os.path.join(log_dir, "*.json")))
    if not paths:
        fail("no metrics files in " + log_dir)
    for path in paths:
        with open(path, encoding="utf-8") as handle:
            try:
                metrics.update(json.load(handle))
            except json.JSONDecodeError:
                fail("unreadable metrics file " + path)
    return metrics


def pnr(log_dir, report_dir):
    """One unit's layout: prints one table row (tab-separated) and exits 1 on a failed check."""
    metrics = pnr_metrics(log_dir)
    read(os.path.join(report_dir, "6_finish.rpt"))
    problems = []
    # The floorplan step runs OpenSTA's check_setup on the constraints: a unit with an
    # unclocked register pin or an unconstrained endpoint or port cannot be signed off.
    floorplan_log = read(os.path.join(log_dir, "2_1_floorplan.log"))
    if "Floorplan check_setup" not in floorplan_log:
        fail("check_setup section missing in the floorplan log of " + log_dir)
    for count, what in CHECK_SETUP.findall(floorplan_log):
        problems.append("%s %s" % (count, what))
    row = {}
    for kind in ("setup", "hold"):
        for corner in CORNERS:
            for value in ("ws", "tns"):
                key = "finish__timing__%s__%s__corner:%s" % (kind, value, corner)
                if key not in metrics:
                    fail("metric %s missing in %s" % (key, log_dir))
                row["%s_%s_%s" % (kind, value, corner)] = float(metrics[key])
                if value == "ws" and float(metrics[key]) < 0:
                    problems.append("%s slack %s at %s" % (kind, metrics[key], corner))
    for key in ("detailedroute__route__drc_errors", "finish__design__instance__count",
                "finish__design__instance__area", "finish__route__net__unrouted"):
        if key not in metrics:
            fail("metric %s missing in %s" % (key, log_dir))
    drc = int(metrics["detailedroute__route__drc_errors"])
    if drc != 0:
        problems.append("%d router DRC violations" % drc)
    # Counted on the routed design by syn/pnr_corners.tcl (nets of two or more pins without
    # a routed wire), not taken from the flow's own stop on an unrouted net.
    unrouted = int(metrics["finish__route__net__unrouted"])
    if unrouted != 0:
        problems.append("%d unrouted nets" % unrouted)
    cells = int(metrics["finish__design__instance__count"])
    area = float(metrics["finish__design__instance__area"])
    fields = [str(cells), "%.0f" % area]
    for kind in ("setup", "hold"):
        for corner in CORNERS:
            fields.append("%.1f/%.1f" % (row["%s_ws_%s" % (kind, corner)],
                                         row["%s_tns_%s" % (kind, corner)]))
    fields += [str(drc), str(unrouted), "; ".join(problems) if problems else "passed"]
    print("\t".join(fields))
    sys.exit(1 if problems else 0)


PNR_COLUMNS = ["unit", "cells", "area um2", "setup WC ws/tns", "setup BC ws/tns",
               "hold WC ws/tns", "hold BC ws/tns", "DRC", "unrouted", "result"]


def pnr_table(rows_path):
    """The table of make pnr: one row per unit from pnr_row's output; fails on a failed row."""
    text = read(rows_path)
    rows = [line.split("\t") for line in text.splitlines() if line.strip()]
    if not rows:
        fail("no layout rows in " + rows_path)
    widths = [max([len(c)] + [len(r[i]) for r in rows if len(r) > i])
              for i, c in enumerate(PNR_COLUMNS)]
    print("  ".join(c.ljust(w) for c, w in zip(PNR_COLUMNS, widths)))
    ok = True
    for row in rows:
        if len(row) != len(PNR_COLUMNS):
            ok = False
            print("  ".join(row) + "  (unparsed row)")
            continue
        ok = ok and row[-1] == "passed"
        print("  ".join(c.ljust(w) for c, w in zip(row, widths)))
    print("pnr checks: " + ("passed" if ok else "FAILED"))
    sys.exit(0 if ok else 1)


def main():
    if len(sys.argv) == 5 and sys.argv[1] == "synth":
        synth(sys.argv[2], sys.argv[3], sys.argv[4])
    elif len(sys.argv) == 4 and sys.argv[1] == "pnr":
        pnr(sys.argv[2], sys.argv[3])
    elif len(sys.argv) == 3 and sys.argv[1] == "pnr-table":
        pnr_table(sys.argv[2])
    else:
        fail("usage: report.py synth STAT TIMING TMR | report.py pnr LOG_DIR REPORT_DIR | "
             "report.py pnr-table ROWS")


if __name__ == "__main__":
    main()
