#!/usr/bin/env python3
"""Write rtl/include/hw_ecc.vh, the Hsiao (72,64) SECDED table of the staging RAM."""

import itertools
import sys

DATA_W = 64
CHECK_W = 8


def columns():
    """Odd-weight columns of the data bits: all 56 of weight 3, then the 8 rotations of 0x1f."""
    cols = []
    for rows in itertools.combinations(range(CHECK_W), 3):
        cols.append(sum(1 << r for r in rows))
    for shift in range(CHECK_W):
        cols.append(((0x1F << shift) | (0x1F >> (CHECK_W - shift))) & 0xFF)
    assert len(cols) == DATA_W and len(set(cols)) == DATA_W
    return cols


def rows(cols):
    return [sum(1 << bit for bit, col in enumerate(cols) if (col >> r) & 1) for r in range(CHECK_W)]


def main():
    masks = rows(columns())
    lines = [
        "// hsiao (72,64) secded, written by scripts/ecc_table.py",
        "localparam HW_ECC_DATA_W = %d;" % DATA_W,
        "localparam HW_ECC_CHECK_W = %d;" % CHECK_W,
        "localparam HW_ECC_WORDS = 16;",
        "",
        "// data bits of each check bit, check bit r at [r*64 +: 64]",
        "localparam [HW_ECC_CHECK_W*HW_ECC_DATA_W-1:0] HW_ECC_ROWS = {",
    ]
    for r in reversed(range(CHECK_W)):
        lines.append("  64'h%016x%s" % (masks[r], "," if r else ""))
    lines.append("};")
    sys.stdout.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
