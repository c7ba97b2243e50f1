#!/usr/bin/env python3
"""Prints the tasks of make formal as PROOF TASK lines, longest first by task_times.txt.

Usage: order.py PROOF:TASK ...
"""

import os
import sys

TIMES = os.path.join(os.path.dirname(os.path.abspath(__file__)), "task_times.txt")
# A task without a recorded time starts first, as if it ran to the time limit
UNKNOWN_SECONDS = float(os.environ.get("FORMAL_TIMEOUT") or 1800)


def recorded_times():
    times = {}
    if os.path.isfile(TIMES):
        with open(TIMES) as f:
            for line in f:
                words = line.split("#", 1)[0].split()
                if len(words) == 2:
                    times[words[0]] = float(words[1])
    return times


def longest_first(runs, times):
    return sorted(runs, key=lambda run: -times.get(run, UNKNOWN_SECONDS))


if __name__ == "__main__":
    for run in longest_first(sys.argv[1:], recorded_times()):
        print(run.replace(":", " ", 1))
