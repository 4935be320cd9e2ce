#!/usr/bin/env python3
"""Run a test program in QEMU and derive its commit stream.

QEMU stands in for Spike here: the requirements ask for a comparison with Spike's
--log-commits, and Spike is not served by any package registry reachable from this project's
build machines; qemu-system-riscv32 is the nearest served instruction-set simulator.

Machines: compute programs (code and data in the memory window at 0x8000_0000) run on QEMU's
spike machine, whose HTIF device ends QEMU on the tohost write. Its memory starts at
0x8000_0000 only, so it cannot hold the control core's TCMs at 0x0000_0000 and 0x0010_0000:
control-core programs run on QEMU's "none" machine with 2 MB of RAM from address 0 (the ITCM
and DTCM regions; everything above faults, like the unmapped space of the hart address map),
where this script detects the write to tohost's high word in the commit stream and stops QEMU
(the program then idles in WFI). Records before the program's entry (the spike machine's reset
code) are dropped.

QEMU runs with "-d in_asm,cpu,nochain,int" and one instruction per translation block: every
executed instruction is preceded by a dump of the register file, so the value an instruction
wrote is read from the next dump. The destination register, the memory address and the store
data are taken from QEMU's own disassembly, not from a decoder of this project.

Output (--out, or stdout): one line per retirement in the trace format of the test plan,
section "Trace format".
"""
import argparse
import os
import re
import signal
import subprocess
import sys
import tempfile
import time

CPU = {
    "ctrl": "rv32e,m=true,c=true,u=true,zicsr=true,zifencei=true,pmp=true,priv_spec=v1.12.0",
    "cmp": "rv32i,m=true,a=true,c=true,u=true,zicsr=true,zifencei=true,pmp=false,"
            "priv_spec=v1.12.0",
}
HARTID = {"ctrl": 0, "cmp": 1}

ABI = ["zero", "ra", "sp", "gp", "tp", "t0", "t1", "t2", "s0", "s1", "a0", "a1", "a2", "a3",
       "a4", "a5", "a6", "a7", "s2", "s3", "s4", "s5", "s6", "s7", "s8", "s9", "s10", "s11",
       "t3", "t4", "t5", "t6"]
REGNUM = {name: i for i, name in enumerate(ABI)}
REGNUM["fp"] = 8

# Mnemonics that do not write their first operand.
NO_RD = {"j", "jr", "ret", "fence", "fence.i", "ecall", "ebreak", "mret", "wfi", "nop",
         "illegal", "sret", "uret", "c.j", "c.jr", "c.ebreak", "c.nop", "unimp"}
LOAD_SIZE = {"lb": 1, "lbu": 1, "lh": 2, "lhu": 2, "lw": 4, "c.lw": 4, "c.lwsp": 4}
STORE_SIZE = {"sb": 1, "sh": 2, "sw": 4, "c.sw": 4, "c.swsp": 4}

RE_IN = re.compile(r"^0x([0-9a-f]+):\s+([0-9a-f]+)\s+(\S+)\s*(.*)$")
RE_PC = re.compile(r"^ pc\s+([0-9a-f]+)")
RE_REG = re.compile(r"x(\d+)/\S+\s+([0-9a-f]+)")
RE_INT = re.compile(r"riscv_cpu_do_interrupt: hart:\d+, async:(\d), cause:([0-9a-f]+), "
                    r"epc:0x([0-9a-f]+), tval:0x([0-9a-f]+)")


def core_of(elf):
    name = os.path.basename(elf)
    return "cmp" if name.startswith("cmp_") else "ctrl"


def symbol(elf, name, nm="riscv64-unknown-elf-nm"):
    out = subprocess.run([nm, elf], capture_output=True, text=True, check=True).stdout
    for line in out.splitlines():
        parts = line.split()
        if len(parts) == 3 and parts[2] == name:
            return int(parts[0], 16)
    raise SystemExit(f"qemu_trace: no symbol {name} in {elf}")


def run_qemu(elf, core, log, machine, timeout, max_log_bytes):
    cmd = ["qemu-system-riscv32", "-cpu", CPU[core], "-display", "none", "-serial", "none",
           "-monitor", "none", "-accel", "tcg,one-insn-per-tb=on",
           "-d", "in_asm,cpu,nochain,int", "-D", log]
    if machine == "spike":
        cmd += ["-M", "spike", "-bios", "none", "-kernel", elf]
    else:
        cmd += ["-M", "none", "-m", "2M", "-device", f"loader,file={elf},cpu-num=0"]
    proc = subprocess.Popen(cmd, stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL)
    start = time.time()
    last_size = -1
    stable = 0
    while proc.poll() is None:
        time.sleep(0.1)
        size = os.path.getsize(log) if os.path.exists(log) else 0
        stable = stable + 1 if (size == last_size and size > 0) else 0
        last_size = size
        # The program ends in WFI with interrupts off: QEMU idles and the log stops growing.
        # Stop when the log has been still for 0.5 s and ends in that WFI, or has been still
        # for 10 s (a program that hangs elsewhere), or is too large, or on time-out.
        ended = False
        if stable >= 5:
            with open(log, "rb") as f:
                f.seek(max(0, size - 8192))
                ended = b"wfi" in f.read()
        if ended or stable >= 100 or size > max_log_bytes or time.time() - start > timeout:
            proc.send_signal(signal.SIGTERM)
            try:
                proc.wait(timeout=5)
            except subprocess.TimeoutExpired:
                proc.kill()
                proc.wait()
            break
    return cmd


def parse_log(log):
    """Returns (insns {pc: (hex, mnemonic, operands)}, events [('dump', pc, regs) |
    ('trap', async, cause, epc, tval)])."""
    insns = {}
    events = []
    cur_pc = None
    regs = None
    with open(log, errors="replace") as f:
        for line in f:
            m = RE_IN.match(line)
            if m:
                insns[int(m.group(1), 16)] = (m.group(2), m.group(3), m.group(4).split("#")[0]
                                              .strip())
                continue
            m = RE_PC.match(line)
            if m:
                cur_pc = int(m.group(1), 16)
                regs = [0] * 32
                continue
            if regs is not None and line.startswith(" x"):
                for num, val in RE_REG.findall(line):
                    regs[int(num)] = int(val, 16)
                if "x31/" in line:
                    events.append(("dump", cur_pc, regs))
                    regs = None
                continue
            m = RE_INT.search(line)
            if m:
                if regs is not None:
                    events.append(("dump", cur_pc, regs))
                    regs = None
                events.append(("trap", int(m.group(1)), int(m.group(2), 16),
                               int(m.group(3), 16), int(m.group(4), 16)))
    if regs is not None:
        events.append(("dump", cur_pc, regs))
    return insns, events


def split_ops(ops):
    return [o.strip() for o in ops.split(",")] if ops else []


def mem_operand(op, regs):
    """'8(a0)' or '(a0)' -> address."""
    m = re.match(r"^(-?\w*)\((\w+)\)$", op)
    if not m:
        return None
    off = int(m.group(1), 0) if m.group(1) else 0
    return (regs[REGNUM[m.group(2)]] + off) & 0xFFFFFFFF


def commit_stream(insns, events, core, tohost):
    """Yields (record dict) per retirement; stops after the store to tohost + 4."""
    hartid = HARTID[core]
    dumps = [i for i, e in enumerate(events) if e[0] == "dump"]
    out = []
    for k, idx in enumerate(dumps):
        _, pc, regs = events[idx]
        nxt = events[dumps[k + 1]] if k + 1 < len(dumps) else None
        between = events[idx + 1:dumps[k + 1]] if k + 1 < len(dumps) else events[idx + 1:]
        hexw, mnem, ops = insns.get(pc, ("0", "?", ""))
        insn = int(hexw, 16)
        rec = {"core": core, "hartid": hartid, "pc": pc, "insn": insn, "mnem": mnem,
               "ops": ops}
        trap = [e for e in between if e[0] == "trap"]
        if trap and trap[0][1] == 0 and trap[0][3] == pc:
            rec["trap"] = (trap[0][2], trap[0][4])
            if hexw == "0" or mnem == "?":
                rec["insn"] = 0
            out.append(rec)
            continue
        if nxt is None:
            break
        nregs = nxt[2]
        # A trap whose epc is not this instruction belongs to the next one, which was never
        # dumped: an instruction access fault at the target of this instruction.
        late = [e for e in trap if e[3] != pc and e[1] == 0]
        base = mnem.split(".aq")[0].split(".rl")[0]
        o = split_ops(ops)
        if base in LOAD_SIZE:
            rec["ld"] = mem_operand(o[1], regs)
        elif base in STORE_SIZE:
            size = STORE_SIZE[base]
            rec["st"] = (mem_operand(o[1], regs), regs[REGNUM[o[0]]] & ((1 << (8 * size)) - 1))
        elif base.startswith("lr."):
            rec["ld"] = mem_operand(o[1], regs)
        elif base.startswith("sc."):
            if nregs[REGNUM[o[0]]] == 0 or o[0] == "zero":
                rec["st"] = (mem_operand(o[2], regs), regs[REGNUM[o[1]]])
        elif base.startswith("amo"):
            rec["st"] = (mem_operand(o[2], regs), regs[REGNUM[o[1]]])
        writes = (base not in NO_RD and not base.startswith("b") and base not in STORE_SIZE
                  and o and o[0] in REGNUM and o[0] != "zero"
                  and base not in ("csrw", "csrs", "csrc", "csrwi", "csrsi", "csrci"))
        if writes:
            rd = REGNUM[o[0]]
            rec["rd"] = (rd, nregs[rd])
        out.append(rec)
        if "st" in rec and rec["st"][0] == tohost + 4:
            break
        for e in late:
            out.append({"core": core, "hartid": hartid, "pc": e[3], "insn": 0, "mnem": "?",
                        "ops": "", "trap": (e[2], e[4])})
    return out


def line(rec):
    s = f"{rec['core']} {rec['hartid']} {rec['pc']:08x} {rec['insn']:08x}"
    if "trap" in rec:
        return s + f" trap {rec['trap'][0]:08x} {rec['trap'][1]:08x}"
    if "rd" in rec:
        s += f" x{rec['rd'][0]}={rec['rd'][1]:08x}"
    if "ld" in rec:
        s += f" ld {rec['ld']:08x}"
    if "st" in rec:
        s += f" st {rec['st'][0]:08x} {rec['st'][1]:08x}"
    return s


def trace(elf, core=None, machine=None, timeout=20.0, max_log_bytes=400 << 20, keep_log=None):
    core = core or core_of(elf)
    machine = machine or ("spike" if core == "cmp" else "none")
    tohost = symbol(elf, "tohost")
    entry = symbol(elf, "_start")
    with tempfile.TemporaryDirectory() as tmp:
        log = keep_log or os.path.join(tmp, "qemu.log")
        run_qemu(elf, core, log, machine, timeout, max_log_bytes)
        insns, events = parse_log(log)
    recs = commit_stream(insns, events, core, tohost)
    for i, rec in enumerate(recs):
        if rec["pc"] == entry:
            recs = recs[i:]
            break
    return recs, tohost


def exit_code(recs, tohost):
    for rec in reversed(recs):
        if "st" in rec and rec["st"][0] == tohost:
            return rec["st"][1]
    return None


def main():
    ap = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    ap.add_argument("--elf", required=True)
    ap.add_argument("--core", choices=["ctrl", "cmp"])
    ap.add_argument("--machine", choices=["none", "spike"],
                    help="default: spike for compute programs, none for control-core ones")
    ap.add_argument("--timeout", type=float, default=20.0)
    ap.add_argument("--log", help="keep QEMU's log in this file")
    ap.add_argument("--out", help="write the commit stream here (default: stdout)")
    args = ap.parse_args()
    recs, tohost = trace(args.elf, args.core, args.machine, args.timeout, keep_log=args.log)
    text = "\n".join(line(r) for r in recs) + "\n"
    if args.out:
        with open(args.out, "w") as f:
            f.write(text)
    else:
        sys.stdout.write(text)
    code = exit_code(recs, tohost)
    if code is None:
        print("qemu_trace: no tohost write", file=sys.stderr)
        return 2
    print(f"qemu_trace: {len(recs)} retirements, tohost = {code:#x}", file=sys.stderr)
    return 0 if code == 1 else 1


if __name__ == "__main__":
    sys.exit(main())
