#!/usr/bin/env python3
"""Adds gatesyn's layout estimate (FLOW-040) and its latest path (FLOW-046) to summary.txt.

Usage: synth_estimate.py RUN_FOLDER   (reads synth.log, appends to summary.txt)
"""

import os
import re
import sys

RESULT = re.compile(r"\[FLOW-040\] .* the clock of \d+ ps is (met with (\d+) ps to spare|missed by (\d+) ps)")
# The end is followed by a semicolon, a comma, or "over borders" when the path
# crosses modules that are built once for all their places
LATEST = re.compile(r"\[FLOW-046\] the latest path runs from (\S+) to (\S+?)(?:[;,]| over )")


def plain(name):
    name = re.sub(r"\$_.*$", "", name)
    return re.sub(r"^u_unit\.", "", name)


def main(folder):
    with open(os.path.join(folder, "synth.log")) as f:
        log = f.read()
    result = RESULT.search(log)
    latest = LATEST.search(log)
    if not result or not latest:
        sys.exit("synth_estimate: no FLOW-040 result or FLOW-046 path in %s/synth.log" % folder)
    slack = int(result.group(2)) if result.group(2) else -int(result.group(3))
    with open(os.path.join(folder, "summary.txt"), "a") as f:
        f.write("estimate_ps %d\n" % slack)
        f.write("estimate_path %s %s\n" % (plain(latest.group(1)), plain(latest.group(2))))


if __name__ == "__main__":
    if len(sys.argv) != 2:
        sys.exit(__doc__)
    main(sys.argv[1])
