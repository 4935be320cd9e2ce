#!/usr/bin/env python3
"""Runs every SymbiYosys proof under dv/formal/<block>/<block>.sby and prints one line per task.

Each task runs in prove mode (abc pdr or k-induction); the run fails unless every task ends in
PASS: a failed, undecided or crashed proof, a missing tool or a model without assertions is a
failure. Work directories go to build/formal/<block>_<task>/.
"""

import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TIMEOUT_S = 600


def tasks_of(sby):
    """Task names of an .sby file ([tasks] section), or [None] for a file without tasks."""
    names = []
    section = None
    with open(sby) as f:
        for line in f:
            line = line.split("#", 1)[0].strip()
            if re.fullmatch(r"\[\w+\]", line):
                section = line[1:-1]
            elif section == "tasks" and line:
                names.append(line.split()[0])
    return names or [None]


def prove(block, sby, task, out_root):
    name = f"{block}_{task}" if task else block
    workdir = os.path.join(out_root, name)
    cmd = ["sby", "-f", "-d", workdir, os.path.basename(sby)] + ([task] if task else [])
    start = time.time()
    try:
        proc = subprocess.run(cmd, cwd=os.path.dirname(sby), stdout=subprocess.PIPE,
                              stderr=subprocess.STDOUT, text=True, timeout=TIMEOUT_S)
        out = proc.stdout
    except subprocess.TimeoutExpired:
        return name, "TIMEOUT", time.time() - start, ""
    elapsed = time.time() - start
    status_file = os.path.join(workdir, "status")
    status = "ERROR"
    if os.path.isfile(status_file):
        with open(status_file) as f:
            words = f.read().split()
        status = words[0] if words else "ERROR"
    # A model without assertions proves nothing.
    asserts = 0
    prep = os.path.join(workdir, "model", "design_prep.il")
    if os.path.isfile(prep):
        with open(prep) as f:
            asserts = sum(1 for l in f if re.match(r"\s*cell \$assert ", l))
    if status == "PASS" and asserts == 0:
        status = "NO-ASSERTIONS"
    detail = ""
    if status != "PASS":
        fails = [l.strip() for l in out.splitlines() if "Assert failed" in l]
        # A front-end error names its cause in the model log, not in the sby output.
        design_log = os.path.join(workdir, "model", "design.log")
        if not fails and os.path.isfile(design_log):
            with open(design_log) as f:
                fails = [l.strip() for l in f if re.search(r": error: ", l)]
        fails += [l.strip() for l in out.splitlines() if "ERROR" in l]
        detail = fails[0] if fails else out.strip().splitlines()[-1:] and out.strip().splitlines()[-1]
    return name, status, elapsed, f"{asserts} assertions" + (f"; {detail}" if detail else "")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--out", default=os.path.join(ROOT, "build", "formal"))
    args = parser.parse_args()
    if shutil.which("sby") is None:
        print("FAIL  sby not found")
        return 1
    formal = os.path.join(ROOT, "dv", "formal")
    jobs = []
    for block in sorted(os.listdir(formal)):
        sby = os.path.join(formal, block, f"{block}.sby")
        if os.path.isfile(sby):
            jobs += [(block, sby, t) for t in tasks_of(sby)]
    if not jobs:
        print("FAIL  no proofs found")
        return 1
    os.makedirs(args.out, exist_ok=True)
    failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        for name, status, elapsed, detail in pool.map(lambda j: prove(*j, args.out), jobs):
            ok = status == "PASS"
            failed += 0 if ok else 1
            print(f"{'PASS' if ok else 'FAIL'}  {name}: {status} ({elapsed:.1f} s; {detail})",
                  flush=True)
    print(f"{len(jobs) - failed} proved, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
