#!/usr/bin/env python3
"""Compare a testbench's trace.log with QEMU's commit stream of the same program.

QEMU stands in for Spike (not served by any package registry reachable here); see
qemu_trace.py for how the stream is derived and which QEMU machine runs which program.

The testbench's records of one hart (--hartid; default 0 for ctrl_ programs, 1 for compute
hart 0 otherwise) are compared in order with QEMU's, up to the program's write of tohost's
high word. pc, instruction and traps (cause, tval) must match exactly, as must every register
write and memory access, with these explicit exceptions, where QEMU cannot know the DUT's value:

* CSR reads of mcycle, mcycleh, minstret, minstreth, cycle, time, instret (and high halves),
  mip, mvendorid, marchid, mimpid, mhartid (QEMU's hart 0 is our compute hart 0 with
  mhartid 1) and the custom mtmrerr, mtmrthr and mtimeout (0x7C0 to 0x7C2);
* loads from the peripheral region (0x0200_0000-0x0200_FFFF) and the device window
  (0x4000_0000-0x7FFF_FFFF).

Such a value is accepted and its destination register marked as differing; an instruction
that reads a marked register may differ too and passes its mark on, and a register whose
value matches again is unmarked. Control flow (the pc sequence) must never differ. A trace
with interrupt records cannot be compared (QEMU sees no interrupt lines) and fails.

Multi-hart programs (dv/gen's cmp_mh_<seed>, recognised by their symbol mh_table): every
compute hart runs its own block mh_hart<k>, and QEMU (one hart) runs cmp_mh_<seed>_q<k>.elf,
the same program with the block fixed to k, once per hart. For each hart with records in the
trace, the two streams are compared from the first record at mh_hart<k> (before it the
start-up code of a hart other than 0 takes another path than QEMU's hart 0) to the end of
the test; every hart of the trace must have such a record.

Whole-complex programs (top_<name>, recognised by the control image top_<name>_ctrl.elf): the
control core's stream is not compared (it polls mailboxes and registers whose timing QEMU does
not have). Every compute hart k with records in the trace is compared with QEMU's run of
top_<name>_q<k>_cmp.elf, the compute image with the hart fixed to k (dv/tests/cases/
top_cmp_crc.h), over the kernel: from the hart's first record at crc_run to its first record
at crc_done, which must be at the same addresses in the compute image top_<name>_cmp.elf and
in the variant; both windows must have the same length, and the variant must pass in QEMU.

Exit code 0 when the streams agree and the program passed (tohost = 1).
"""
import argparse
import os
import re
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import qemu_trace  # noqa: E402

UNKNOWN_CSRS = {0xB00, 0xB80, 0xB02, 0xB82, 0xC00, 0xC01, 0xC02, 0xC80, 0xC81, 0xC82, 0x344,
                0xF11, 0xF12, 0xF13, 0xF14, 0x7C0, 0x7C1, 0x7C2}
DEVICE_RANGES = [(0x0200_0000, 0x0200_FFFF), (0x4000_0000, 0x7FFF_FFFF)]

RE_LINE = re.compile(r"^(\w+) (\d+) ([0-9a-f]{8}) ([0-9a-f]{8})(.*)$")


def parse_trace(path, hartid):
    recs = []
    with open(path) as f:
        for n, text in enumerate(f, 1):
            m = RE_LINE.match(text.strip())
            if not m:
                continue
            if int(m.group(2)) != hartid:
                continue
            rec = {"line": n, "core": m.group(1), "pc": int(m.group(3), 16),
                   "insn": int(m.group(4), 16)}
            f_ = m.group(5).split()
            i = 0
            while i < len(f_):
                tok = f_[i]
                if tok.startswith("x") and "=" in tok:
                    rd, val = tok[1:].split("=")
                    rec["rd"] = (int(rd), int(val, 16))
                    i += 1
                elif tok == "ld":
                    rec["ld"] = int(f_[i + 1], 16)
                    i += 2
                elif tok == "st":
                    rec["st"] = (int(f_[i + 1], 16), int(f_[i + 2], 16))
                    i += 3
                elif tok == "trap":
                    rec["trap"] = (int(f_[i + 1], 16), int(f_[i + 2], 16))
                    i += 3
                else:
                    i += 1
            recs.append(rec)
    return recs


def is_csr_read_unknown(q):
    insn = q["insn"]
    if (insn & 0x7F) == 0x73 and ((insn >> 12) & 3) != 0:
        return (insn >> 20) in UNKNOWN_CSRS
    return False


def in_device(addr):
    return any(lo <= addr <= hi for lo, hi in DEVICE_RANGES)


def source_regs(q):
    """Registers an instruction reads, from QEMU's disassembly operands."""
    ops = qemu_trace.split_ops(q["ops"])
    names = []
    for i, op in enumerate(ops):
        for tok in re.findall(r"[a-z][a-z0-9]*", op):
            if tok in qemu_trace.REGNUM:
                names.append((i, tok))
    writes = "rd" in q
    return {qemu_trace.REGNUM[t] for i, t in names if not (writes and i == 0)} - {0}


def compare(tb, qm):
    marked = set()
    notes = []
    for k, q in enumerate(qm):
        if k >= len(tb):
            return False, f"trace ends after {len(tb)} records; QEMU has {len(qm)}", notes
        t = tb[k]
        where = f"record {k} (trace.log line {t['line']}, pc {q['pc']:08x} {q['mnem']} " \
                f"{q['ops']})"
        if "trap" in t and t["trap"][0] & 0x8000_0000:
            return False, f"{where}: interrupt record, not comparable with QEMU", notes
        if t["pc"] != q["pc"]:
            return False, f"{where}: pc {t['pc']:08x}, QEMU {q['pc']:08x}", notes
        fetch_fault = "trap" in q and q["trap"][0] == 1
        if t["insn"] != q["insn"] and not fetch_fault:
            return False, f"{where}: insn {t['insn']:08x}, QEMU {q['insn']:08x}", notes
        if t.get("trap") != q.get("trap"):
            return False, f"{where}: trap {t.get('trap')}, QEMU {q.get('trap')}", notes
        if "trap" in q:
            continue
        srcs_marked = bool(source_regs(q) & marked)
        unknown = is_csr_read_unknown(q) or ("ld" in q and in_device(q["ld"]))
        failed_sc = q["mnem"].startswith("sc.") and "st" not in q
        if t.get("ld") != q.get("ld") and not srcs_marked and not failed_sc:
            return False, f"{where}: load {t.get('ld')}, QEMU {q.get('ld')}", notes
        if t.get("st") != q.get("st") and not srcs_marked:
            return False, f"{where}: store {t.get('st')}, QEMU {q.get('st')}", notes
        trd, qrd = t.get("rd"), q.get("rd")
        if trd != qrd:
            same_reg = trd is not None and qrd is not None and trd[0] == qrd[0]
            if same_reg and (unknown or srcs_marked):
                marked.add(qrd[0])
                notes.append(f"{where}: x{qrd[0]} {trd[1]:08x} taken from the DUT "
                             f"(QEMU {qrd[1]:08x})")
                continue
            return False, f"{where}: rd {trd}, QEMU {qrd}", notes
        if qrd is not None:
            marked.discard(qrd[0])
    return True, f"{len(qm)} records agree", notes


def from_pc(recs, pc):
    for i, r in enumerate(recs):
        if r["pc"] == pc:
            return recs[i:]
    return None


def compare_multi(args):
    """One QEMU run and one comparison per hart of a multi-hart program."""
    base = args.elf[:-len(".elf")] if args.elf.endswith(".elf") else args.elf
    harts = sorted({int(m.group(2)) for m in (RE_LINE.match(t.strip())
                                                for t in open(args.trace)) if m})
    if not harts:
        print("qemu_compare: FAILED: no records in the trace")
        return 1
    failed = False
    for hartid in harts:
        k = hartid - qemu_trace.HARTID["cmp"]
        elf = f"{base}_q{k}.elf"
        if k < 0 or not os.path.isfile(elf):
            print(f"qemu_compare: FAILED: hart {hartid}: no QEMU program {elf}")
            failed = True
            continue
        start = qemu_trace.symbol(elf, f"mh_hart{k}")
        qm, tohost = qemu_trace.trace(elf, "cmp", args.machine, args.timeout)
        code = qemu_trace.exit_code(qm, tohost)
        tb = from_pc(parse_trace(args.trace, hartid), start)
        qs = from_pc(qm, start)
        if tb is None or qs is None:
            print(f"qemu_compare: FAILED: hart {hartid}: no record at mh_hart{k} ({start:08x})")
            failed = True
            continue
        ok, msg, notes = compare(tb, qs)
        if args.verbose:
            for n in notes:
                print(f"qemu_compare: hart {hartid}: note: {n}")
        print(f"qemu_compare: hart {hartid}: {len(notes)} values taken from the DUT")
        if not ok:
            print(f"qemu_compare: FAILED: hart {hartid}: {msg}")
            failed = True
        elif code != 1:
            print(f"qemu_compare: FAILED: hart {hartid}: the program fails in QEMU "
                  f"(tohost = {code})")
            failed = True
        else:
            print(f"qemu_compare: hart {hartid}: {msg}")
    if failed:
        return 1
    print(f"qemu_compare: PASSED: harts {', '.join(str(h) for h in harts)}")
    return 0


TOP_WINDOW = ("crc_run", "crc_done")


def window(recs, begin, end):
    """Records from the first at pc begin up to, not including, the next at pc end."""
    start = next((i for i, r in enumerate(recs) if r["pc"] == begin), None)
    if start is None:
        return None
    stop = next((i for i in range(start, len(recs)) if recs[i]["pc"] == end), None)
    return None if stop is None else recs[start:stop]


def compare_top(args, name):
    """One QEMU run and one comparison per compute hart of a whole-complex program."""
    base = os.path.join(os.path.dirname(args.elf), name)
    dut_elf = f"{base}_cmp.elf"
    harts = sorted({int(m.group(2)) for m in (RE_LINE.match(t.strip())
                                                for t in open(args.trace))
                    if m and m.group(1) == "cmp"})
    if not harts:
        print("qemu_compare: FAILED: no compute-hart records in the trace")
        return 1
    begin, end = (qemu_trace.symbol(dut_elf, s) for s in TOP_WINDOW)
    failed = False
    for hartid in harts:
        k = hartid - qemu_trace.HARTID["cmp"]
        elf = f"{base}_q{k}_cmp.elf"
        if not os.path.isfile(elf):
            print(f"qemu_compare: FAILED: hart {hartid}: no QEMU program {elf}")
            failed = True
            continue
        if (qemu_trace.symbol(elf, TOP_WINDOW[0]), qemu_trace.symbol(elf, TOP_WINDOW[1])) != \
                (begin, end):
            print(f"qemu_compare: FAILED: hart {hartid}: {elf} places the kernel elsewhere")
            failed = True
            continue
        qm, tohost = qemu_trace.trace(elf, "cmp", args.machine, args.timeout)
        code = qemu_trace.exit_code(qm, tohost)
        tb = window(parse_trace(args.trace, hartid), begin, end)
        qs = window(qm, begin, end)
        if tb is None or qs is None:
            print(f"qemu_compare: FAILED: hart {hartid}: no complete window "
                  f"{begin:08x}..{end:08x} (trace {tb is not None}, QEMU {qs is not None})")
            failed = True
            continue
        ok, msg, notes = compare(tb, qs)
        if ok and len(tb) != len(qs):
            ok, msg = False, f"window of {len(tb)} records, QEMU {len(qs)}"
        print(f"qemu_compare: hart {hartid}: {len(notes)} values taken from the DUT")
        if not ok:
            print(f"qemu_compare: FAILED: hart {hartid}: {msg}")
            failed = True
        elif code != 1:
            print(f"qemu_compare: FAILED: hart {hartid}: the program fails in QEMU "
                  f"(tohost = {code})")
            failed = True
        else:
            print(f"qemu_compare: hart {hartid}: {msg}")
    if failed:
        return 1
    print(f"qemu_compare: PASSED: harts {', '.join(str(h) for h in harts)}")
    return 0


def is_multi(elf):
    out = qemu_trace.subprocess.run(["riscv64-unknown-elf-nm", elf], capture_output=True,
                                    text=True, check=True).stdout
    return any(line.split()[-1] == "mh_table" for line in out.splitlines() if line.split())


def main():
    ap = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    ap.add_argument("--elf", required=True)
    ap.add_argument("--trace", required=True)
    ap.add_argument("--core", choices=["ctrl", "cmp"])
    ap.add_argument("--hartid", type=int)
    ap.add_argument("--machine", choices=["none", "spike"])
    ap.add_argument("--timeout", type=float, default=20.0)
    ap.add_argument("--verbose", action="store_true")
    args = ap.parse_args()
    top = re.match(r"^(top_.+)_ctrl\.elf$", os.path.basename(args.elf))
    if top and args.hartid is None:
        return compare_top(args, top.group(1))
    if args.hartid is None and is_multi(args.elf):
        return compare_multi(args)
    core = args.core or qemu_trace.core_of(args.elf)
    hartid = args.hartid if args.hartid is not None else qemu_trace.HARTID[core]
    qm, tohost = qemu_trace.trace(args.elf, core, args.machine, args.timeout)
    code = qemu_trace.exit_code(qm, tohost)
    tb = parse_trace(args.trace, hartid)
    ok, msg, notes = compare(tb, qm)
    if args.verbose:
        for n in notes:
            print(f"qemu_compare: note: {n}")
    print(f"qemu_compare: {len(notes)} values taken from the DUT")
    if not ok:
        print(f"qemu_compare: FAILED: {msg}")
        return 1
    if code != 1:
        print(f"qemu_compare: FAILED: the program fails in QEMU (tohost = {code})")
        return 1
    print(f"qemu_compare: PASSED: {msg}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
