#!/usr/bin/env python3
"""Write jnp_secded_pkg.sv, the check matrices of the SECDED codes."""

import itertools
import pathlib
import sys

CODES = [
    # name, data bits, Hamming check bits
    ("SECDED137", 128, 8),
    ("SECDED39", 32, 6),
]


def pick_columns(data_bits, check_bits):
    """Data columns of weight 2 and up, never all ones, with the check rows balanced.

    Lighter columns are taken first to keep the parity trees small. Within the last weight
    needed, each column is chosen greedily to keep the heaviest row as light as possible.
    """
    all_ones = (1 << check_bits) - 1
    columns = []
    row_weight = [0] * check_bits
    for weight in range(2, check_bits + 1):
        candidates = []
        for bits in itertools.combinations(range(check_bits), weight):
            value = sum(1 << b for b in bits)
            if value != all_ones:
                candidates.append(value)
        candidates.sort()
        while candidates and len(columns) < data_bits:
            def cost(value):
                rows = [row_weight[r] + ((value >> r) & 1) for r in range(check_bits)]
                return (max(rows), sum(w * w for w in rows), value)
            best = min(candidates, key=cost)
            candidates.remove(best)
            columns.append(best)
            for r in range(check_bits):
                row_weight[r] += (best >> r) & 1
        if len(columns) == data_bits:
            break
    assert len(columns) == data_bits
    assert len(set(columns)) == data_bits
    return columns, row_weight


def emit(name, data_bits, check_bits, columns, row_weight):
    digits = (check_bits + 3) // 4
    lines = []
    lines.append(f"  // {name}: {data_bits} data bits, {check_bits} Hamming bits, row weights "
                 + " ".join(str(w) for w in row_weight))
    lines.append(f"  localparam int {name}_DATA_W = {data_bits};")
    lines.append(f"  localparam int {name}_HAMMING_W = {check_bits};")
    lines.append(f"  localparam int {name}_CODE_W = {data_bits + check_bits + 1};")
    lines.append("")
    lines.append(f"  localparam logic [{check_bits - 1}:0] {name}_COLUMN[{data_bits}] = '{{")
    per_line = 8
    for start in range(0, data_bits, per_line):
        chunk = columns[start:start + per_line]
        text = ", ".join(f"{check_bits}'h{c:0{digits}x}" for c in chunk)
        last = start + per_line >= data_bits
        lines.append(f"      {text}{'' if last else ','}  // {start}-{start + len(chunk) - 1}")
    lines.append("  };")
    return lines


def main():
    out = pathlib.Path(__file__).with_suffix(".sv")
    body = []
    body.append("// SECDED check matrices, written by jnp_secded_pkg.py beside this file (edit the script).")
    body.append("package jnp_secded_pkg;")
    body.append("")
    body.append("  // A code word is {parity, hamming, data}. Column i is the Hamming syndrome of a flip of")
    body.append("  // data bit i, and Hamming bit j has the unit column 1 << j. The parity bit makes the")
    body.append("  // whole word even. A poisoned word stores every check bit inverted.")
    for name, data_bits, check_bits in CODES:
        columns, row_weight = pick_columns(data_bits, check_bits)
        body.append("")
        body.extend(emit(name, data_bits, check_bits, columns, row_weight))
    body.append("")
    body.append("endpackage")
    text = "\n".join(body) + "\n"
    if len(sys.argv) > 1 and sys.argv[1] == "--check":
        if out.read_text() != text:
            sys.exit(f"{out} differs from the generator output")
        return
    out.write_text(text)


if __name__ == "__main__":
    main()
