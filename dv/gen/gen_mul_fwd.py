#!/usr/bin/env python3
"""Expected values of the load/CSR-to-M-extension checks in dv/tests/cases/ctrl_mul.S.

Prints the FWD_RS1 / FWD_RS2 / FWD_BOTH lines of ctrl_mul.S (checks 100-243): every
multiply and divide instruction consuming, directly after it, the result of a load of every
size and sign or of a CSR read, as rs1 only, as rs2 only and as both. The results are computed
here from the RISC-V "M" extension definition (unprivileged ISA, chapter "M" Extension for
Integer Multiplication and Division), independently of the RTL and of the reference model.

The script also checks that every rs1-only and rs2-only result differs from the result the
instruction would give with the stale value of a1 (POISON, written just before the producer),
so that a consumer that does not wait for its operand gives a wrong, detected result (the
both forms that cannot tell, x / x and x % x, are listed on stderr).
Usage: gen_mul_fwd.py   (prints to stdout; paste the lines between the markers of ctrl_mul.S)
"""
import sys

MASK = 0xFFFFFFFF

# Scratch-area contents and register values, as set up in ctrl_mul.S.
WORD0 = 0x8A5BC3E7  # 0(s0)
MSCRATCH = 0x5E3779B1
BIG = 0x6B3E9D25  # a0: rs1 of the rs2-only forms
SMALL = 0x00003A5D  # a3: rs2 of the rs1-only forms
POISON = 0x2468ACE1  # a1 before each producer


def sext(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def byte_at(off):
    return (WORD0 >> (8 * off)) & 0xFF


def half_at(off):
    return (WORD0 >> (8 * off)) & 0xFFFF


# Producer: (assembly, value written to a1).
PRODUCERS = [
    ("lw", WORD0),
    ("lh", sext(half_at(2), 16) & MASK),
    ("lhu", half_at(0)),
    ("lb", sext(byte_at(1), 8) & MASK),
    ("lbu", byte_at(3)),
    ("csr", MSCRATCH),
]


def s32(x):
    return sext(x, 32)


def div_trunc(a, b):
    q = abs(a) // abs(b)
    return q if (a < 0) == (b < 0) else -q


def m_op(op, a, b):
    sa, sb = s32(a), s32(b)
    if op == "mul":
        r = a * b
    elif op == "mulh":
        r = (sa * sb) >> 32
    elif op == "mulhsu":
        r = (sa * b) >> 32
    elif op == "mulhu":
        r = (a * b) >> 32
    elif op == "div":
        if b == 0:
            r = -1
        elif sa == -(1 << 31) and sb == -1:
            r = sa
        else:
            r = div_trunc(sa, sb)
    elif op == "divu":
        r = MASK if b == 0 else a // b
    elif op == "rem":
        if b == 0:
            r = sa
        elif sa == -(1 << 31) and sb == -1:
            r = 0
        else:
            r = sa - div_trunc(sa, sb) * sb
    elif op == "remu":
        r = a if b == 0 else a % b
    else:
        raise ValueError(op)
    return r & MASK


OPS = ["mul", "mulh", "mulhsu", "mulhu", "div", "divu", "rem", "remu"]
BOTH_BLIND = []


def main():
    num = 100
    for op in OPS:
        for prod, val in PRODUCERS:
            r1 = m_op(op, val, SMALL)
            r2 = m_op(op, BIG, val)
            rb = m_op(op, val, val)
            assert r1 != m_op(op, POISON, SMALL), (op, prod, "rs1")
            assert r2 != m_op(op, BIG, POISON), (op, prod, "rs2")
            # x / x and x % x do not depend on x: those both forms cannot tell a stale a1.
            if rb == m_op(op, POISON, POISON):
                BOTH_BLIND.append(num + 2)
            for form, res in (("RS1", r1), ("RS2", r2), ("BOTH", rb)):
                print(f"  FWD_{form:<4} {op + ',':<7} {prod + ',':<4} {res:#010x}  /* {num} */")
                num += 1
    print("both forms that cannot tell a stale a1:", BOTH_BLIND, file=sys.stderr)


if __name__ == "__main__":
    main()
