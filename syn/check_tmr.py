#!/usr/bin/env python3
"""Check on a mapped netlist that triplicated state kept its three copies and three voters.

Reads two Yosys JSON files of one design, flattened: RTL.json (after read_slang and proc,
before any optimization: it names every idscp_tmr_reg instance and tells which are loaded on
every edge, en_i tied high) and NETLIST.json (after synth -flatten, generic gates, or the flow's
asap7 netlist read back). A voter is a cell whose type contains MAJ (the voter wrapper's
library cell, a black box when no liberty is read). For every bit of every idscp_tmr_reg:
  * three flops drive copy_a_q, copy_b_q and copy_c_q of that bit (through inverters and
    buffers only: an inverted flop output, and the buffer tree the flow builds on a copy of
    large fan-out), unless all three copies are the same constant (a bit that synthesis
    removed, such as an unused field: a constant net, or in the flow's netlist a net that
    inverters and buffers drive from a TIELO or TIEHI cell);
  * three distinct voter cells each read the three copies;
  * unless the register is loaded on every edge, the three flops have three distinct D nets,
    and each D net reaches its own voter within a few cells (a matching of copies to voters),
    so that each copy has its own voter and its own next-state select. A register loaded on
    every edge has no select: its copies may share the D net of the one next-state logic.
For every idscp_rst_sync_tmr instance: three chain output flops, and three distinct voter cells,
each reading the three chains. With --all-flops every flop of the design must be a copy of an
idscp_tmr_reg (the control core). Prints one summary line per design, every violation (the
first 20 of each kind, then a count), and exits 1 on any violation, when neither a
triplicated register nor a triplicated reset synchronizer is found, or when a file is missing: a check that cannot run fails.

Usage: syn/check_tmr.py [--all-flops] RTL.json NETLIST.json TOP
"""

import argparse
import collections
import json
import re
import sys

COPIES = "abc"
REG_RE = re.compile(r"^(?P<inst>.+)\.copy_a_q$")
CHAIN_RE = re.compile(r"^(?P<inst>(?:.+\.)?)gen_chain\[0\]\.rst_out_q$")
VOTER_RE = re.compile(r"MAJ")
# A D net is searched backwards this many logic cells deep for its voter: the select, the
# copy-A injection XOR and the enable logic mapped with them; inverters and buffers are free.
CONE_DEPTH = 6
PASS_TYPES = re.compile(r"^(\$_NOT_|\$_BUF_|INVx|BUFx|HB\dx)")
# Longest chain of inverters and buffers walked from a copy's net back to its flop or tie cell.
PASS_DEPTH = 16
TIE_TYPES = {"TIELOx1_ASAP7_75t_R": "0", "TIEHIx1_ASAP7_75t_R": "1"}


def load(path, top):
    try:
        with open(path, encoding="utf-8") as handle:
            modules = json.load(handle)["modules"]
    except (OSError, ValueError, KeyError) as err:
        sys.exit(f"TMR CHECK FAILED: cannot read {path}: {err}")
    if top not in modules:
        sys.exit(f"TMR CHECK FAILED: {path} has no module {top}")
    return modules[top]


def is_flop(cell):
    kind = cell["type"]
    return kind.startswith(("$_DFF", "$_SDFF", "$_ALDFF", "$_DLATCH", "$dff", "$adff",
                            "$sdff", "$aldff", "$dffe", "$adffe", "$dffsr")) or \
        bool(re.match(r"^(DFF|ASYNC_DFF|DHL|DLL|SDF)", kind))


class Netlist:
    """Drivers, flops and voters of a flattened JSON netlist."""

    def __init__(self, module):
        self.names = module["netnames"]
        self.cells = module["cells"]
        self.driver = {}
        for name, cell in self.cells.items():
            dirs = cell.get("port_directions", {})
            for port, bits in cell["connections"].items():
                if dirs.get(port, "input") == "output":
                    for bit in bits:
                        self.driver[bit] = (name, port)
        self.voters_of = collections.defaultdict(list)
        for name, cell in self.cells.items():
            if VOTER_RE.search(cell["type"]):
                ins = frozenset(b for p in ("A", "B", "C") for b in cell["connections"].get(p, []))
                self.voters_of[ins].append(name)

    def bit(self, net, index):
        bits = self.names.get(net, {}).get("bits")
        if bits is None:
            # A netlist whose vectors were split into one wire per bit (the flow's splitnets).
            bits = self.names.get(f"{net}[{index}]", {}).get("bits")
            return bits[0] if bits else None
        if index >= len(bits):
            return None
        return bits[index]

    def source_of(self, bit):
        """(cell, inversions): the cell that drives a bit through inverters and buffers only,
        and the number of inverters on the way; (None, 0) when there is none."""
        inversions = 0
        for _ in range(PASS_DEPTH + 1):
            if bit not in self.driver:
                return None, 0
            name, _port = self.driver[bit]
            cell = self.cells[name]
            if not PASS_TYPES.match(cell["type"]):
                return name, inversions
            if re.match(r"^(\$_NOT_|INVx)", cell["type"]):
                inversions += 1
            ins = [b for p, bs in cell["connections"].items()
                   if cell.get("port_directions", {}).get(p) == "input" for b in bs]
            if len(ins) != 1 or ins[0] in ("0", "1"):
                return None, 0
            bit = ins[0]
        return None, 0

    def flop_of(self, bit):
        """The flop driving a bit, directly or through inverters and buffers."""
        name, _ = self.source_of(bit)
        return name if name is not None and is_flop(self.cells[name]) else None

    def const_of(self, bit):
        """'0' or '1' for a constant bit or one driven from a tie cell through inverters and
        buffers, else None."""
        if bit in ("0", "1"):
            return bit
        name, inversions = self.source_of(bit)
        if name is None or self.cells[name]["type"] not in TIE_TYPES:
            return None
        return str(int(TIE_TYPES[self.cells[name]["type"]]) ^ (inversions & 1))

    def d_net(self, flop):
        conns = self.cells[flop]["connections"]
        for port in ("D", "d"):
            if port in conns:
                return conns[port][0]
        return None

    def cone_voters(self, bit, voters):
        """The cells of `voters` reached backwards from a bit within CONE_DEPTH logic cells
        (inverters and buffers, which the mapper adds on a voter of large fan-out, are free)."""
        found = set()
        seen = set()
        stack = [(bit, 0)]
        while stack:
            b, depth = stack.pop()
            if (b, depth) in seen or b not in self.driver:
                continue
            seen.add((b, depth))
            name, _port = self.driver[b]
            if name in voters:
                found.add(name)
                continue
            cell = self.cells[name]
            if is_flop(cell) or VOTER_RE.search(cell["type"]):
                continue
            step = 0 if PASS_TYPES.match(cell["type"]) else 1
            if depth + step > CONE_DEPTH:
                continue
            dirs = cell.get("port_directions", {})
            for port, bits in cell["connections"].items():
                if dirs.get(port) == "input":
                    stack.extend((x, depth + step) for x in bits if not isinstance(x, str))
        return found


def matching(cands):
    """True when copies a, b, c can each take a distinct voter from their candidate sets."""
    def rec(i, used):
        if i == len(COPIES):
            return True
        return any(rec(i + 1, used | {v}) for v in cands[i] if v not in used)
    return rec(0, frozenset())


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--all-flops", action="store_true")
    parser.add_argument("rtl")
    parser.add_argument("netlist")
    parser.add_argument("top")
    args = parser.parse_args()
    rtl = load(args.rtl, args.top)
    net = Netlist(load(args.netlist, args.top))

    regs = {}
    for name, info in rtl["netnames"].items():
        match = REG_RE.match(name)
        if match:
            inst = match.group("inst")
            en = rtl["netnames"].get(inst + ".en_i", {}).get("bits", [])
            regs[inst] = (len(info["bits"]), en == ["1"])
    chains = sorted(m.group("inst") for n in rtl["netnames"] if (m := CHAIN_RE.match(n)))

    bad = collections.defaultdict(list)
    copy_flops = set()
    held_bits = 0
    loaded_bits = 0
    const_bits = 0
    for inst, (width, loaded) in sorted(regs.items()):
        for i in range(width):
            where = f"{inst}[{i}]"
            qbits = [net.bit(f"{inst}.copy_{c}_q", i) for c in COPIES]
            consts = [net.const_of(b) if b is not None else None for b in qbits]
            if None not in consts and len(set(consts)) == 1:
                const_bits += 1
                continue
            flops = [net.flop_of(b) if b is not None else None for b in qbits]
            if None in flops or len(set(flops)) != 3:
                bad["three flops"].append(f"{where}: flops {flops}")
                continue
            copy_flops.update(flops)
            voters = net.voters_of.get(frozenset(qbits), [])
            three_voters = len(set(voters)) == 3
            if not three_voters:
                bad["three voters"].append(f"{where}: {len(set(voters))} voter cells")
            if loaded:
                loaded_bits += 1
                continue
            held_bits += 1
            dnets = [net.d_net(f) for f in flops]
            if len(set(dnets)) == 1:
                bad["one D net for all three copies"].append(where)
                continue
            if len(set(dnets)) == 2:
                pair = "".join(c for c, d in zip(COPIES, dnets) if dnets.count(d) == 2)
                bad["two copies share a D net"].append(f"{where}: copies {pair}")
                continue
            if not three_voters:
                continue
            cands = [net.cone_voters(d, set(voters)) for d in dnets]
            if not matching(cands):
                bad["D nets without a voter each"].append(
                    f"{where}: voters reached " + ", ".join(f"{c}:{len(v)}"
                                                           for c, v in zip(COPIES, cands)))
    for inst in chains:
        qbits = [net.bit(f"{inst}gen_chain[{c}].rst_out_q", 0) for c in range(3)]
        flops = [net.flop_of(b) if b is not None else None for b in qbits]
        if None in flops or len(set(flops)) != 3:
            bad["three flops"].append(f"{inst}gen_chain: flops {flops}")
            continue
        voters = net.voters_of.get(frozenset(qbits), [])
        if len(set(voters)) != 3:
            bad["three voters"].append(f"{inst}rst_tmr_no: {len(set(voters))} voter cells")
    if args.all_flops:
        for name, cell in net.cells.items():
            if is_flop(cell) and name not in copy_flops:
                bad["flop that is no copy"].append(name)

    if not regs and not chains:
        bad["no triplicated register or reset synchronizer found"].append(args.top)
    for kind, lines in bad.items():
        for line in lines[:20]:
            print(f"TMR CHECK FAILED: {kind}: {line}")
        print(f"TMR CHECK FAILED: {kind}: {len(lines)} in all")
    total = sum(w for w, _ in regs.values())
    print(f"TMR check: {args.top}: {len(regs)} registers, {total} voted bits "
          f"({held_bits} with a hold select, {loaded_bits} loaded on every edge, "
          f"{const_bits} constant), "
          f"{len(chains)} reset synchronizers: " + ("FAILED" if bad else "passed"))
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
