#!/usr/bin/env python3
"""Random instruction-stream generator for the Idaho-SCP cores.

Writes self-contained test programs (assembly for sw/Makefile) for the control core
(ctrl_rand_<seed>.S: RV32EMC, x0-x15 only) or a compute hart (cmp_rand_<seed>.S: RV32IMAC).
Every program is legal for its core and stays within the memory map: data accesses go to the
hart's 256-byte scratch area (s0) or to one unmapped address (an access fault); control flow
is forward branches and jumps plus counted loops, so every program ends. The stream mixes
ALU, shift, LUI/AUIPC, M, compressed forms (the assembler compresses what it can), loads and
stores of every size, AMOs (compute), CSR accesses to mscratch, and traps (ECALL, EBREAK,
illegal instructions, access faults) handled by dv/tests/cases/trap_skip.inc. Counter and
mip reads (mcycle, minstret and their high halves), counter writes and, on the control core,
mcountinhibit changes exercise the model's counter prediction; a counter value is overwritten
at once, so that no branch depends on it (QEMU cannot know it). Source
registers are drawn preferably from the last destinations, which makes back-to-back
dependent instructions (hazards) frequent.

Before the random stream, each program copies 64 non-zero pseudo-random words (drawn from the
program's own seed, listed in its read-only data) into its scratch area, so that loads return
data with every bit pattern. Some loads directly follow a store. Most loads and CSR reads are
followed, after 0 to 2 unrelated ALU instructions, by a consumer of their result: a multiply
or divide using it as rs1, as rs2 or as both (operands are captured when the operation
starts), or a branch comparing it.

Control-core programs lock three PMP entries of three modes over the top of the scratch area,
each with random permissions that are never both R and W, so that machine-mode loads and
stores there fault by the lock alone: entry 1 TOR over bytes 224-255 (the bottom in pmpaddr0),
entry 2 NAPOT over bytes 208-223, entry 3 NA4 over bytes 204-207 (entry 0 stays OFF). The
stream accesses the three areas and tries to rewrite the locked configuration bytes and all
four addresses (pmpaddr0 is locked as the bottom of the locked TOR entry); the writes must be
ignored.

Multi-hart compute programs (cmp_mh_<seed>.S) give every hart its own stream: main jumps
through a table by the hart index to mh_hart<k>, a block with its own seed, its own weights
of the instruction kinds, its own scratch area and data; each block saves ra in s11 and
returns to crt0, which reports the result. For the QEMU comparison, cmp_mh_<seed>_q<k>.S is
the same program with the table index fixed to k (an instruction of the same size), so QEMU
(one hart) runs hart k's block at the same addresses.

Compute programs with register pairs (cmp_zilsd_rand_<seed>.S) add the Zilsd LD and SD
(written with .insn: the toolchain and QEMU here predate Zilsd, so these are compared with
the reference model only): aligned pairs of the scratch area, often consumed at once (rd or
rd + 1), stores of recently written pairs, rd = x0 and rs2 = x0, and outside loops odd
registers (illegal) and 4-byte-aligned addresses (misaligned). The other programs are the
same as without the option.

The programs do not check their own results: the testbench's reference model and the QEMU
comparison (dv/scripts/qemu_compare.py) do. Seeds are fixed; the output goes to build/gen.
Usage: gen_rand.py --out build/gen [--seeds 1 2 3] [--mh-seeds 1 2] [--zilsd-seeds 1 2]
                   [--length 400]
"""
import argparse
import os
import random

SPECIAL = [0, 1, -1, 0x7FFFFFFF, -0x80000000, 0x80, 0xFF, 0xFFFF, 2, 3, -2]
ALU_R = ["add", "sub", "and", "or", "xor", "sll", "srl", "sra", "slt", "sltu"]
ALU_I = ["addi", "andi", "ori", "xori", "slti", "sltiu"]
SHIFT_I = ["slli", "srli", "srai"]
MUL = ["mul", "mulh", "mulhsu", "mulhu", "div", "divu", "rem", "remu"]
LOADS = [("lb", 1), ("lbu", 1), ("lh", 2), ("lhu", 2), ("lw", 4)]
STORES = [("sb", 1), ("sh", 2), ("sw", 4)]
BRANCHES = ["beq", "bne", "blt", "bge", "bltu", "bgeu"]
AMOS = ["amoswap.w", "amoadd.w", "amoxor.w", "amoand.w", "amoor.w", "amomin.w",
        "amomax.w", "amominu.w", "amomaxu.w"]
UNMAPPED = 0x00200000
SCRATCH_WORDS = 64
LOCK_OFF = 224  # the locked TOR area of entry 1: scratch bytes 224-255
LOCK_NAPOT_OFF = 208  # entry 2, NAPOT: scratch bytes 208-223 (the area is 16-byte aligned)
LOCK_NA4_OFF = 204  # entry 3, NA4: scratch bytes 204-207
# Locked areas as (first byte, bytes).
LOCK_AREAS = [(LOCK_OFF, 256 - LOCK_OFF), (LOCK_NAPOT_OFF, 16), (LOCK_NA4_OFF, 4)]
# Permissions of the locked entry (R 1, W 2, X 4); never R and W together, so that some
# machine-mode access there always faults.
LOCK_PERMS = [0, 1, 4, 5]
COUNTERS = ["mcycle", "mcycleh", "minstret", "minstreth", "mip"]


KINDS = ["alu_r", "alu_i", "shift", "lui", "li", "mul", "load", "store", "branch", "jal", "csr",
         "trap", "amo", "fault", "counter", "lock", "pair"]
# Zilsd register pairs {odd, even} of the compute streams (the even register names the pair);
# a2/a3 and t1/t2 are left out (a3 is written by the trap handler, t2 is the loop counter).
PAIRS = ["a0", "a6", "s2", "s4", "s6", "s8", "s10", "t3", "t5"]
PAIR_HI = {"a0": "a1", "a6": "a7", "s2": "s3", "s4": "s5", "s6": "s7", "s8": "s9",
           "s10": "s11", "t3": "t4", "t5": "t6"}
MH_HARTS = 4


class Gen:
    def __init__(self, core, seed, length, prefix="r", mix=None, zilsd=False):
        self.core = core
        self.zilsd = zilsd and core == "cmp"
        self.rng = random.Random(seed)
        self.length = length
        self.lines = []
        self.label = 0
        self.prefix = prefix
        # Per-kind factors on the weights (a hart's own instruction mix).
        self.mix = mix or {}
        # Reserved: sp, gp, tp (crt0), t2 (loop counter), s0 (scratch base), s1 (trap count),
        # a3-a5 (written by the trap handler), t0/t1 (clobbered by the handler) stay usable.
        base = ["ra", "t0", "t1", "a0", "a1", "a2"]
        if core == "cmp":
            base += ["a6", "a7", "s2", "s3", "s4", "s5", "s6", "s7", "s8", "s9", "s10", "s11",
                     "t3", "t4", "t5", "t6"]
        self.regs = base
        self.recent = []

    def reserve(self, reg):
        self.regs = [r for r in self.regs if r != reg]

    def emit(self, text):
        self.lines.append("  " + text)

    def new_label(self):
        self.label += 1
        return f"{self.prefix}{self.label}"

    def dst(self, avoid=None):
        r = self.rng.choice([x for x in self.regs if x != avoid])
        self.recent = ([r] + self.recent)[:3]
        return r

    def src(self):
        if self.recent and self.rng.random() < 0.6:
            return self.rng.choice(self.recent)
        return self.rng.choice(self.regs + ["zero"])

    def imm12(self):
        return self.rng.choice([self.rng.randint(-2048, 2047), self.rng.choice([0, 1, -1,
                                                                                 2047, -2048])])

    def const(self):
        if self.rng.random() < 0.4:
            return self.rng.choice(SPECIAL)
        return self.rng.randint(-0x80000000, 0x7FFFFFFF)

    def branch_over(self, s1, s2, in_loop):
        """A forward branch comparing s1 with s2 over 1 to 4 straight-line instructions."""
        lab = self.new_label()
        self.emit(f"{self.rng.choice(BRANCHES)} {s1}, {s2}, {lab}")
        for _ in range(self.rng.randint(1, 4)):
            self.one(allow_branch=False, in_loop=in_loop)
        self.lines.append(f"{lab}:")

    def consume(self, reg, allow_branch, in_loop):
        """Most of the time, use reg (a load or CSR result) within 0 to 2 instructions: as rs1,
        rs2 or both of a multiply or divide, or as an operand of a branch."""
        if self.rng.random() < 0.3:
            return
        for _ in range(self.rng.choice([0, 0, 1, 2])):
            s1 = self.src()
            if s1 == reg:
                s1 = "zero"
            self.emit(f"{self.rng.choice(ALU_I)} {self.dst(avoid=reg)}, {s1}, {self.imm12()}")
        other = self.rng.choice([r for r in self.regs if r != reg] + ["zero"])
        s1, s2 = self.rng.choice([(reg, other), (other, reg), (reg, reg)])
        if allow_branch and self.rng.random() < 0.3:
            self.branch_over(s1, s2, in_loop)
        else:
            self.emit(f"{self.rng.choice(MUL)} {self.dst()}, {s1}, {s2}")

    def one(self, allow_branch=True, in_loop=False):
        weights = [14, 12, 6, 3, 6, 8, 10, 9, 8 if allow_branch else 0,
                   2 if allow_branch else 0, 2, 3 if not in_loop else 0,
                   3 if self.core == "cmp" else 0, 1 if not in_loop else 0, 2,
                   3 if self.core == "ctrl" else 0, 6 if self.zilsd else 0]
        weights = [w * self.mix.get(k, 1) for k, w in zip(KINDS, weights)]
        kind = self.rng.choices(KINDS, weights=weights)[0]
        if kind == "alu_r":
            s1, s2 = self.src(), self.src()
            self.emit(f"{self.rng.choice(ALU_R)} {self.dst()}, {s1}, {s2}")
        elif kind == "alu_i":
            s1 = self.src()
            self.emit(f"{self.rng.choice(ALU_I)} {self.dst()}, {s1}, {self.imm12()}")
        elif kind == "shift":
            s1 = self.src()
            self.emit(f"{self.rng.choice(SHIFT_I)} {self.dst()}, {s1}, {self.rng.randint(0, 31)}")
        elif kind == "lui":
            op = self.rng.choice(["lui", "auipc"])
            self.emit(f"{op} {self.dst()}, {self.rng.randint(0, 0xFFFFF)}")
        elif kind == "li":
            self.emit(f"li {self.dst()}, {self.const()}")
        elif kind == "mul":
            s1, s2 = self.src(), self.src()
            self.emit(f"{self.rng.choice(MUL)} {self.dst()}, {s1}, {s2}")
        elif kind == "load":
            op, n = self.rng.choice(LOADS)
            off = self.rng.randrange(0, 256, n)
            if self.rng.random() < 0.3:
                # A store just ahead can delay the load's result (the consumer must wait).
                sop, sn = self.rng.choice(STORES)
                self.emit(f"{sop} {self.src()}, {self.rng.randrange(0, 256, sn)}(s0)")
            rd = self.dst()
            self.emit(f"{op} {rd}, {off}(s0)")
            self.consume(rd, allow_branch, in_loop)
        elif kind == "store":
            op, n = self.rng.choice(STORES)
            off = self.rng.randrange(0, 256, n)
            self.emit(f"{op} {self.src()}, {off}(s0)")
        elif kind == "branch":
            s1, s2 = self.src(), self.src()
            self.branch_over(s1, s2, in_loop)
        elif kind == "jal":
            lab = self.new_label()
            self.emit(f"jal {self.dst()}, {lab}")
            for _ in range(self.rng.randint(1, 3)):
                self.one(allow_branch=False, in_loop=in_loop)
            self.lines.append(f"{lab}:")
        elif kind == "csr":
            s1 = self.src()
            op = self.rng.choice(["csrrw", "csrrs", "csrrc"])
            rd = self.dst()
            self.emit(f"{op} {rd}, mscratch, {s1}")
            self.consume(rd, allow_branch, in_loop)
        elif kind == "trap":
            self.emit(self.rng.choice(["ecall", "ebreak", ".word 0xffffffff", ".half 0x0000"]))
        elif kind == "amo":
            op = self.rng.choice(AMOS)
            off = self.rng.randrange(0, 256, 4)
            self.emit(f"addi t1, s0, {off}")
            self.emit(f"{op} {self.dst()}, {self.src()}, (t1)")
        elif kind == "counter":
            r = self.rng.random()
            if r < 0.7:
                rd = self.rng.choice(self.regs)
                self.emit(f"csrr {rd}, {self.rng.choice(COUNTERS)}")
                self.emit(f"li {rd}, {self.const()}")
            elif r < 0.85 or self.core == "cmp":
                self.emit(f"csrw {self.rng.choice(COUNTERS[:4])}, {self.src()}")
            else:
                self.emit(f"csrwi mcountinhibit, {self.rng.choice([0, 1, 4, 5])}")
        elif kind == "lock":
            r = self.rng.random()
            if r < 0.7:
                base, size = self.rng.choice(LOCK_AREAS)
                if self.rng.random() < 0.5:
                    op, n = self.rng.choice(LOADS)
                    off = base + self.rng.randrange(0, size, n)
                    rd = self.dst()
                    self.emit(f"{op} {rd}, {off}(s0)")
                    self.consume(rd, allow_branch, in_loop)
                else:
                    op, n = self.rng.choice(STORES)
                    self.emit(f"{op} {self.src()}, {base + self.rng.randrange(0, size, n)}(s0)")
            elif r < 0.85:
                # Entry 0 stays OFF; the bytes of entries 1-3 must keep their locked values.
                self.emit(f"li t1, {self.rng.randint(0, 0xFFFFFF) << 8:#x}")
                self.emit("csrw pmpcfg0, t1")
                self.emit(f"csrr {self.dst()}, pmpcfg0")
            else:
                a = self.rng.choice(["pmpaddr0", "pmpaddr1", "pmpaddr2", "pmpaddr3"])
                self.emit(f"li t1, {self.const()}")
                self.emit(f"csrw {a}, t1")
                self.emit(f"csrr {self.dst()}, {a}")
        elif kind == "pair":
            self.pair(allow_branch, in_loop)
        elif kind == "fault":
            self.emit(f"li t1, {UNMAPPED:#x}")
            op = self.rng.choice(["lw", "sw", "lbu"])
            if op == "sw":
                self.emit(f"sw {self.src()}, 0(t1)")
            else:
                self.emit(f"{op} {self.dst()}, 0(t1)")

    def pairs(self):
        """The register pairs this stream may write (both registers usable)."""
        return [p for p in PAIRS if p in self.regs and PAIR_HI[p] in self.regs]

    def pair(self, allow_branch, in_loop):
        """A Zilsd LD or SD on the scratch area, written with .insn (LOAD or STORE, funct3 3)."""
        pairs = self.pairs()
        r = self.rng.random()
        if not in_loop and r < 0.08:
            # Reserved: an odd rd of LD or an odd rs2 of SD (illegal instruction).
            odd = PAIR_HI[self.rng.choice(pairs)]
            if self.rng.random() < 0.5:
                self.emit(f".insn i 0x03, 3, {odd}, {self.rng.randrange(0, 256, 8)}(s0)")
            else:
                self.emit(f".insn s 0x23, 3, {odd}, {self.rng.randrange(0, 256, 8)}(s0)")
            return
        if not in_loop and r < 0.16:
            off = self.rng.randrange(4, 256, 8)  # 4-byte aligned only: misaligned
        else:
            off = self.rng.randrange(0, 256, 8)
        if self.rng.random() < 0.55:
            if self.rng.random() < 0.3:
                # A word store just ahead, into the pair or next to it.
                self.emit(f"sw {self.src()}, {self.rng.choice([off & ~7, (off & ~7) + 4])}(s0)")
            rd = "zero" if self.rng.random() < 0.05 else self.rng.choice(pairs)
            self.emit(f".insn i 0x03, 3, {rd}, {off}(s0)")
            if rd != "zero":
                self.recent = ([rd, PAIR_HI[rd]] + self.recent)[:3]
                self.consume(self.rng.choice([rd, PAIR_HI[rd]]), allow_branch, in_loop)
        else:
            # A pair written just before (forwarded store data), or x0 (eight zero bytes).
            rs2 = "zero" if self.rng.random() < 0.1 else self.rng.choice(pairs)
            if rs2 != "zero" and self.rng.random() < 0.5:
                s1 = self.src()
                self.emit(f"{self.rng.choice(ALU_I)} {PAIR_HI[rs2]}, {s1}, {self.imm12()}")
            self.emit(f".insn s 0x23, 3, {rs2}, {off}(s0)")
            if self.rng.random() < 0.4:
                op, n = self.rng.choice(LOADS)
                self.emit(f"{op} {self.dst()}, {(off & ~7) + self.rng.randrange(0, 8, n)}(s0)")

    def loop(self):
        lab = self.new_label()
        self.emit(f"li t2, {self.rng.randint(2, 6)}")
        self.lines.append(f"{lab}:")
        for _ in range(self.rng.randint(3, 8)):
            self.one(allow_branch=self.rng.random() < 0.5, in_loop=True)
        self.emit("addi t2, t2, -1")
        self.emit(f"bnez t2, {lab}")

    def program(self, seed):
        hdr = [
            f"/* Generated by dv/gen/gen_rand.py (seed {seed}, core {self.core}); do not edit. */",
            '#include "idscp_test.h"',
            "  .text",
            "  .globl main",
            "main:",
            "  addi sp, sp, -16",
            "  sw ra, 12(sp)",
            "  la t0, trap_skip",
            "  csrw mtvec, t0",
            "  li s1, 0",
            "  SCRATCH(s0)",
            "  /* Fill the scratch area with scratch_init (non-zero pseudo-random words). */",
            "  la t0, scratch_init",
            "  mv t1, s0",
            f"  addi a0, s0, {4 * SCRATCH_WORDS}",
            "scratch_fill:",
            "  lw a1, 0(t0)",
            "  sw a1, 0(t1)",
            "  addi t0, t0, 4",
            "  addi t1, t1, 4",
            "  bne t1, a0, scratch_fill",
        ]
        if self.core == "ctrl":
            perm = [self.rng.choice(LOCK_PERMS) for _ in range(3)]
            # pmpcfg0 bytes: entry 0 OFF; L (0x80) with A = TOR (0x08), NAPOT (0x18), NA4 (0x10).
            cfg = ((0x80 | 0x08 | perm[0]) << 8) | ((0x80 | 0x18 | perm[1]) << 16) | \
                  ((0x80 | 0x10 | perm[2]) << 24)
            hdr += [
                f"  /* PMP entries locked: 1 TOR over s0 + {LOCK_OFF} .. s0 + 255 "
                f"(permissions {perm[0]}), 2 NAPOT over s0 + {LOCK_NAPOT_OFF} .. "
                f"s0 + {LOCK_OFF - 1} ({perm[1]}), 3 NA4 over s0 + {LOCK_NA4_OFF} .. "
                f"s0 + {LOCK_NAPOT_OFF - 1} ({perm[2]}). */",
                f"  addi t0, s0, {LOCK_OFF}",
                "  srli t0, t0, 2",
                "  csrw pmpaddr0, t0",
                f"  addi t0, t0, {(256 - LOCK_OFF) // 4}",
                "  csrw pmpaddr1, t0",
                f"  addi t0, s0, {LOCK_NAPOT_OFF}",
                "  srli t0, t0, 2",
                "  ori t0, t0, 1",
                "  csrw pmpaddr2, t0",
                f"  addi t0, s0, {LOCK_NA4_OFF}",
                "  srli t0, t0, 2",
                "  csrw pmpaddr3, t0",
                f"  li t0, {cfg:#x}",
                "  csrw pmpcfg0, t0",
            ]
        for r in self.regs:
            if r != "ra":
                hdr.append(f"  li {r}, {self.const()}")
        n = 0
        while n < self.length:
            if self.rng.random() < 0.05:
                self.loop()
                n += 8
            else:
                self.one()
                n += 1
        tail = [
            "  lw ra, 12(sp)",
            "  addi sp, sp, 16",
            "  li a0, 0",
            "  ret",
            '#include "trap_skip.inc"',
            "  .section .rodata",
            "  .align 2",
            "scratch_init:",
        ]
        fill = random.Random(seed * 7919 + (0 if self.core == "ctrl" else 1))
        for _ in range(SCRATCH_WORDS):
            tail.append(f"  .word {fill.randint(1, 0xFFFFFFFF):#010x}")
        return "\n".join(hdr + self.lines + tail) + "\n"


def mh_block(seed, k, length):
    """Hart k's block of a multi-hart program: (code lines, data lines)."""
    rng = random.Random(seed * 7 + k)
    mix = {kind: rng.choice([0.3, 1, 1, 3]) for kind in KINDS}
    g = Gen("cmp", seed * 1000 + 100 * k + 7, length, prefix=f"h{k}_", mix=mix)
    g.reserve("s11")
    code = [
        f"mh_hart{k}:",
        "  mv s11, ra",
        "  la t0, trap_skip",
        "  csrw mtvec, t0",
        "  li s1, 0",
        f"  la s0, mh_scratch{k}",
        f"  la t0, mh_init{k}",
        "  mv t1, s0",
        f"  addi a0, s0, {4 * SCRATCH_WORDS}",
        f"mh_fill{k}:",
        "  lw a1, 0(t0)",
        "  sw a1, 0(t1)",
        "  addi t0, t0, 4",
        "  addi t1, t1, 4",
        f"  bne t1, a0, mh_fill{k}",
    ]
    for r in g.regs:
        if r != "ra":
            code.append(f"  li {r}, {g.const()}")
    n = 0
    while n < length:
        if g.rng.random() < 0.05:
            g.loop()
            n += 8
        else:
            g.one()
            n += 1
    code += g.lines + ["  mv ra, s11", "  li a0, 0", "  ret"]
    fill = random.Random(seed * 104729 + k)
    data = ["  .align 2", f"mh_init{k}:"]
    data += [f"  .word {fill.randint(1, 0xFFFFFFFF):#010x}" for _ in range(SCRATCH_WORDS)]
    return code, data


def mh_program(seed, length, fixed_hart=None):
    """A multi-hart program; fixed_hart selects the QEMU variant that runs that block."""
    index = "addi t0, tp, 0" if fixed_hart is None else f"addi t0, zero, {fixed_hart}"
    what = "every hart its own block" if fixed_hart is None else f"hart {fixed_hart}'s block"
    lines = [
        f"/* Generated by dv/gen/gen_rand.py (multi-hart seed {seed}, {what}); do not edit. */",
        '#include "idscp_test.h"',
        "  .text",
        "  .globl main",
        "main:",
        "  .option push",
        "  .option norvc",
        f"  {index}",
        "  .option pop",
        "  slli t0, t0, 2",
        "  la t1, mh_table",
        "  add t1, t1, t0",
        "  lw t1, 0(t1)",
        "  jr t1",
    ]
    data = ["  .section .rodata", "  .align 2", "mh_table:"]
    data += [f"  .word mh_hart{k}" for k in range(MH_HARTS)]
    for k in range(MH_HARTS):
        code, kdata = mh_block(seed, k, length)
        lines += code
        data += kdata
    bss = ["  .section .bss", "  .align 5"]
    for k in range(MH_HARTS):
        bss += [f"mh_scratch{k}:", f"  .space {4 * SCRATCH_WORDS}"]
    lines += ['#include "trap_skip.inc"'] + data + bss
    return "\n".join(lines) + "\n"


def main():
    ap = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    ap.add_argument("--out", required=True)
    ap.add_argument("--seeds", type=int, nargs="*", default=[1, 2, 3])
    ap.add_argument("--length", type=int, default=400)
    ap.add_argument("--mh-seeds", type=int, nargs="*", default=[1, 2])
    ap.add_argument("--zilsd-seeds", type=int, nargs="*", default=[1, 2])
    args = ap.parse_args()
    os.makedirs(args.out, exist_ok=True)
    for core in ("ctrl", "cmp"):
        for seed in args.seeds:
            text = Gen(core, seed * 1000 + (0 if core == "ctrl" else 1), args.length).program(seed)
            path = os.path.join(args.out, f"{core}_rand_{seed}.S")
            with open(path, "w") as f:
                f.write(text)
    for seed in args.zilsd_seeds:
        gen = Gen("cmp", seed * 1000 + 5, args.length, zilsd=True)
        text = gen.program(seed).replace("do not edit. */", "register pairs; do not edit. */", 1)
        with open(os.path.join(args.out, f"cmp_zilsd_rand_{seed}.S"), "w") as f:
            f.write(text)
    for seed in args.mh_seeds:
        variants = [(f"cmp_mh_{seed}.S", None)]
        variants += [(f"cmp_mh_{seed}_q{k}.S", k) for k in range(MH_HARTS)]
        for name, fixed in variants:
            with open(os.path.join(args.out, name), "w") as f:
                f.write(mh_program(seed, args.length, fixed))


if __name__ == "__main__":
    main()
