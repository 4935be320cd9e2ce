#!/usr/bin/env python3
"""Check that every flop of the control core is a copy of a triplicated register.

Reads a flattened Yosys JSON netlist of idscp_ctrl_core elaborated as the top (written by
`make elab` after `opt -full` and `opt_merge -share_all`, so that copies which synthesis could
merge would already be merged) and checks that:
  * every flop bit drives a net named <path>.copy_a_q, copy_b_q or copy_c_q, the three copies
    of an idscp_tmr_reg;
  * every such register has the same number of bits in each of its three copies.
Prints one summary line and exits non-zero on any violation or if no flop was found.

Usage: syn/check_tmr.py NETLIST.json [TOP]
"""

import collections
import json
import re
import sys

FLOP_TYPES = ("$dff", "$adff", "$dffe", "$adffe", "$sdff", "$sdffe", "$sdffce", "$aldff",
              "$aldffe", "$dffsr", "$dffsre")
COPY_RE = re.compile(r"^(?P<reg>.+)\.copy_(?P<copy>[abc])_q$")


def main():
    if len(sys.argv) not in (2, 3):
        print(__doc__)
        return 2
    top = sys.argv[2] if len(sys.argv) == 3 else "idscp_ctrl_core"
    with open(sys.argv[1], encoding="utf-8") as handle:
        netlist = json.load(handle)
    if list(netlist["modules"]) != [top]:
        print(f"TMR CHECK FAILED: expected the flattened module {top} alone, found "
              f"{sorted(netlist['modules'])}")
        return 1
    module = netlist["modules"][top]

    bit_names = collections.defaultdict(list)
    for name, net in module["netnames"].items():
        for bit in net["bits"]:
            bit_names[bit].append(name)

    copies = collections.defaultdict(collections.Counter)
    bad = []
    for cell_name, cell in module["cells"].items():
        if cell["type"] not in FLOP_TYPES:
            continue
        for bit in cell["connections"]["Q"]:
            names = bit_names.get(bit, []) or [cell_name]
            match = next((COPY_RE.match(n) for n in names if COPY_RE.match(n)), None)
            if match is None:
                bad.append(f"{cell_name} drives {names[0]}: not a triplicated register copy")
            else:
                copies[match.group("reg")][match.group("copy")] += 1

    for reg, count in sorted(copies.items()):
        if not count["a"] == count["b"] == count["c"]:
            bad.append(f"{reg}: copies have {count['a']}/{count['b']}/{count['c']} bits")

    total = sum(sum(c.values()) for c in copies.values())
    if total == 0:
        bad.append(f"no flop found in {top}")
    for line in bad:
        print("TMR CHECK FAILED:", line)
    if bad:
        return 1
    print(f"TMR check: {top}: {len(copies)} registers, {total} flop bits, "
          f"{total // 3} voted bits, three copies each")
    return 0


if __name__ == "__main__":
    sys.exit(main())
