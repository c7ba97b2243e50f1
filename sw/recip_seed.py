#!/usr/bin/env python3
"""Writes rtl/common/afl_recip_seed.sv, the seed table of the reciprocal unit.

Entry k is round(2^23 / (1025 + 2 k)): the reciprocal, in units of 2^-13, of
the middle of the k-th of 512 equal steps of a mantissa in [1, 2).
"""

import os

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
ENTRIES = 512
WIDTH = 13


def seed(k):
    return (2 * 2**23 + (1025 + 2 * k)) // (2 * (1025 + 2 * k))


def main():
    lines = [
        "// Reciprocal seed table, written by sw/recip_seed.py",
        "module afl_recip_seed (",
        "    input  logic [ %d:0] index," % (ENTRIES.bit_length() - 2),
        "    output logic [%d:0] seed" % (WIDTH - 1),
        ");",
        "",
        "  always_comb begin",
        "    case (index)",
    ]
    for k in range(ENTRIES):
        label = "%d'd%d:" % (ENTRIES.bit_length() - 1, k)
        lines.append("      %-7s seed = %d'd%d;" % (label, WIDTH, seed(k)))
    lines += ["    endcase", "  end", "", "endmodule", ""]
    with open(os.path.join(ROOT, "rtl", "common", "afl_recip_seed.sv"), "w") as f:
        f.write("\n".join(lines))


if __name__ == "__main__":
    main()
