#!/usr/bin/env python3
"""Generate the Hsiao SECDED parity-check tables of Idaho-SCP.

Writes rtl/common/idscp_secded_pkg.sv with, for the (39,32) and (72,64) codes, the data mask
of each check bit (the rows of the data part of the parity-check matrix H) and the column of H
for each data bit (the syndrome that a single error in that bit produces).

Construction (Hsiao, "A Class of Optimal Minimum Odd-weight-column SEC-DED Codes"): the check
bits have unit columns; the data bits take distinct odd-weight columns of the lowest weights
available (3, then 5, ...), chosen greedily so that the rows have nearly equal weight, which
balances the depth of the XOR trees. The selection is deterministic.

Usage: util/gen_secded.py [-o rtl/common/idscp_secded_pkg.sv]
"""

import argparse
import itertools
import os

CODES = [(32, 7), (64, 8)]  # (data bits, check bits)


def hsiao_columns(data_bits, check_bits):
    """Return data_bits column values (ints over check_bits bits) of a Hsiao code."""
    columns = []
    row_weight = [0] * check_bits
    weight = 3
    while len(columns) < data_bits:
        candidates = [sum(1 << b for b in combo)
                      for combo in itertools.combinations(range(check_bits), weight)]
        remaining = data_bits - len(columns)
        if len(candidates) <= remaining:
            chosen = candidates
        else:
            chosen = []
            pool = list(candidates)
            while len(chosen) < remaining:
                def cost(col):
                    weights = [row_weight[r] + ((col >> r) & 1) for r in range(check_bits)]
                    return (max(weights), sum(w * w for w in weights))
                best = min(pool, key=cost)
                pool.remove(best)
                chosen.append(best)
                for r in range(check_bits):
                    row_weight[r] += (best >> r) & 1
        if len(candidates) <= remaining:
            for col in chosen:
                for r in range(check_bits):
                    row_weight[r] += (col >> r) & 1
        columns.extend(chosen)
        weight += 2
    return columns


def check_code(columns, check_bits):
    """Distance-4 check: columns distinct, odd weight, none a unit vector."""
    units = {1 << r for r in range(check_bits)}
    assert len(set(columns)) == len(columns)
    for col in columns:
        assert bin(col).count("1") % 2 == 1
        assert col not in units


def emit(out_path):
    lines = []
    lines.append("// Idaho-SCP SECDED parity-check tables.")
    lines.append("//")
    lines.append("// GENERATED FILE, do not edit: written by util/gen_secded.py.")
    lines.append("// Hsiao (39,32) and (72,64) codes. Code word layout: {check, data}, check bits")
    lines.append("// on top. <Code>DataMask[i] selects the data bits whose XOR is check bit i;")
    lines.append("// <Code>Column[j] is the syndrome of a single error in data bit j. A single")
    lines.append("// error in check bit i gives the unit syndrome (1 << i).")
    lines.append("package idscp_secded_pkg;")
    lines.append("")
    for data_bits, check_bits in CODES:
        name = "Secded%d%d" % (data_bits + check_bits, data_bits)
        columns = hsiao_columns(data_bits, check_bits)
        check_code(columns, check_bits)
        masks = []
        for r in range(check_bits):
            mask = 0
            for j, col in enumerate(columns):
                if (col >> r) & 1:
                    mask |= 1 << j
            masks.append(mask)
        hex_digits = data_bits // 4
        weights = [bin(m).count("1") for m in masks]
        lines.append("  // (%d,%d): %d data bits, %d check bits; row weights %s."
                     % (data_bits + check_bits, data_bits, data_bits, check_bits,
                        ", ".join(str(w) for w in weights)))
        lines.append("  localparam int unsigned %sDataW = %d;" % (name, data_bits))
        lines.append("  localparam int unsigned %sCheckW = %d;" % (name, check_bits))
        lines.append("")
        lines.append("  localparam logic [%d:0][%d:0] %sDataMask = {" % (check_bits - 1,
                                                                     data_bits - 1, name))
        for r in reversed(range(check_bits)):
            sep = "," if r != 0 else ""
            lines.append("    %d'h%0*x%s  // check bit %d" % (data_bits, hex_digits, masks[r],
                                                             sep, r))
        lines.append("  };")
        lines.append("")
        lines.append("  localparam logic [%d:0][%d:0] %sColumn = {" % (data_bits - 1,
                                                                   check_bits - 1, name))
        for j in reversed(range(data_bits)):
            sep = "," if j != 0 else ""
            lines.append("    %d'h%02x%s  // data bit %d" % (check_bits, columns[j], sep, j))
        lines.append("  };")
        lines.append("")
    lines.append("endpackage")
    with open(out_path, "w", encoding="ascii") as handle:
        handle.write("\n".join(lines) + "\n")


def main():
    root = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("-o", "--output",
                        default=os.path.join(root, "rtl", "common", "idscp_secded_pkg.sv"))
    args = parser.parse_args()
    emit(args.output)


if __name__ == "__main__":
    main()
