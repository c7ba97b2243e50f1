#!/usr/bin/env python3
"""Default scaler coefficient sets of the resampler.

Writes the constant table package rtl/resampler/afl_rsmp_coef_pkg.sv and the
specification's table doc/rsmp_coef_tables.rst.inc. Each set is a
Lanczos-windowed sinc stretched by the scale band (1, 2 or 4) over the taps,
rounded to S10 and corrected to sum 256 at the largest coefficient.
"""

import math
import pathlib
import shutil
import subprocess

ROOT = pathlib.Path(__file__).resolve().parent.parent
PHASES = 32
BANDS = (1, 2, 4)
LENGTHS = (5, 10)


def sinc(x):
    return 1.0 if x == 0 else math.sin(math.pi * x) / (math.pi * x)


def phase_row(taps, band, phase):
    back = (taps - 1) // 2
    radius = taps / 2.0
    weights = []
    for k in range(taps):
        x = (k - back) - phase / PHASES
        w = sinc(x / band) * sinc(x / radius) if abs(x) < radius else 0.0
        weights.append(w)
    total = sum(weights)
    coef = [int(math.floor(256 * w / total + 0.5)) for w in weights]
    peak = max(range(taps), key=lambda k: (weights[k], -k))
    coef[peak] += 256 - sum(coef)
    assert all(-512 <= c <= 511 for c in coef)
    return coef


def sets():
    return {(taps, band): [phase_row(taps, band, p) for p in range(PHASES)]
            for taps in LENGTHS for band in BANDS}


def write_package(table):
    lines = [
        "// Default scaler coefficients, written by sw/rsmp_coef.py",
        "package afl_rsmp_coef_pkg;",
        "",
        "  localparam int unsigned DEFAULT_BANDS = 3;",
        "  localparam int unsigned DEFAULT_PHASES = 32;",
        "",
    ]
    for taps in LENGTHS:
        name = f"DEFAULT_{taps}TAP"
        lines.append(f"  // [band][phase][tap], bands 1:1, 2:1 and 4:1")
        lines.append(f"  localparam logic signed [9:0] {name}[3][32][{taps}] = '{{")
        band_text = []
        for band in BANDS:
            rows = []
            for row in table[(taps, band)]:
                rows.append("      '{" + ", ".join(
                    (f"-10'sd{-c}" if c < 0 else f"10'sd{c}") for c in row) + "}")
            band_text.append("    '{\n" + ",\n".join(rows) + "\n    }")
        lines.append(",\n".join(band_text))
        lines.append("  };")
        lines.append("")
    lines.append("endpackage")
    path = ROOT / "rtl/resampler/afl_rsmp_coef_pkg.sv"
    path.write_text("\n".join(lines) + "\n")
    # The RTL is kept in Verible's layout
    if shutil.which("verible-verilog-format"):
        subprocess.run(["verible-verilog-format", "--inplace", str(path)], check=True)


def write_tables(table):
    out = []
    for taps in LENGTHS:
        for band in BANDS:
            out.append(f".. table:: Default {taps}-tap coefficients, band {band}:1")
            out.append("")
            head = ["phase"] + [f"c{k}" for k in range(taps)]
            width = 6
            rule = " ".join(["=" * width] * len(head))
            out.append("   " + rule)
            out.append("   " + " ".join(h.ljust(width) for h in head).rstrip())
            out.append("   " + rule)
            for phase, row in enumerate(table[(taps, band)]):
                cells = [str(phase)] + [str(c) for c in row]
                out.append("   " + " ".join(c.ljust(width) for c in cells).rstrip())
            out.append("   " + rule)
            out.append("")
    (ROOT / "doc/rsmp_coef_tables.rst.inc").write_text("\n".join(out))


if __name__ == "__main__":
    table = sets()
    write_package(table)
    write_tables(table)
