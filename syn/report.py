#!/usr/bin/env python3
"""Per-unit table of synthesis results, from the summary.txt of each run folder.

Usage: report.py build/synth/large/cache build/synth/small/top ...
A missing summary, a missing figure, a line that is not understood or a negative slack fails.
"""

import os
import sys

SINGLE = ("top", "clock_ps", "estimate_ps", "slack_ps", "area_um2", "macro_area_um2", "cells",
          "registers")


def fail(message):
    sys.exit("report: " + message)


def read_summary(folder):
    path = os.path.join(folder, "summary.txt")
    if not os.path.isfile(path):
        fail("%s is missing (did the run fail?)" % path)
    run = dict(macros=[], paths=[])
    with open(path) as f:
        for number, line in enumerate(f, 1):
            words = line.split()
            where = "%s:%d" % (path, number)
            if not words:
                fail("%s: empty line" % where)
            key = words[0]
            if key in SINGLE and len(words) == 2:
                if key in run:
                    fail("%s: %s given twice" % (where, key))
                run[key] = words[1]
            elif key == "macro" and len(words) == 3 and words[2].isdigit():
                run["macros"].append((words[1], int(words[2])))
            elif key == "estimate_path" and len(words) == 3:
                run["latest"] = "%s to %s" % (words[1], words[2])
            elif key == "path" and len(words) == 4:
                run["paths"].append((float(words[1]), "%s to %s" % (words[2], words[3])))
            elif key == "end" and len(words) == 3:
                run["paths"].append((float(words[1]), words[2]))
            else:
                fail("%s: not understood: %s" % (where, line.rstrip()))
    for key in SINGLE + ("latest",):
        if key not in run:
            fail("%s: no %s line" % (path, key))
    int(run["estimate_ps"])
    if run["slack_ps"] != "none":
        float(run["slack_ps"])
    return run


def table(header, rows):
    widths = [max(len(str(row[i])) for row in [header] + rows) for i in range(len(header))]
    rule = " ".join("=" * w for w in widths)
    lines = [rule, " ".join(h.ljust(w) for h, w in zip(header, widths)).rstrip(), rule]
    for row in rows:
        lines.append(" ".join(str(c).ljust(w) for c, w in zip(row, widths)).rstrip())
    lines.append(rule)
    return "\n".join(lines)


def main(folders):
    if not folders:
        fail("no run folders given")
    runs = []
    for folder in folders:
        build = os.path.basename(os.path.dirname(os.path.normpath(folder)))
        unit = os.path.basename(os.path.normpath(folder))
        runs.append((build, unit, read_summary(folder)))

    results = []
    for build, unit, run in runs:
        macros = ", ".join("%d x %s" % (count, name) for name, count in run["macros"]) or "none"
        results.append([build, unit, run["estimate_ps"], run["slack_ps"], run["area_um2"],
                        run["macro_area_um2"], run["registers"], macros])
    print(table(["build", "unit", "slack (ps)", "netlist (ps)", "area (um2)", "macros (um2)", "flops",
                 "RAM macros"], results))
    print()

    paths = []
    for build, unit, run in runs:
        paths.append([build, unit, "estimate", run["estimate_ps"], run["latest"]])
        for slack, name in run["paths"]:
            paths.append([build, unit, "netlist", "%.1f" % slack, name])
    print(table(["build", "unit", "timing", "slack (ps)", "path or end"], paths))

    negative = [(b, u) for b, u, r in runs if int(r["estimate_ps"]) < 0]
    if negative:
        print()
        print("negative slack: " + ", ".join("%s %s" % n for n in negative))
        sys.exit(1)


if __name__ == "__main__":
    main(sys.argv[1:])
