#!/usr/bin/env python3
"""Estimated wall clock of the README's test command, from the recorded times.

Usage: ci_budget.py [--rows] [JOBS ...]   (8 and 2 unless given)
"""

import importlib.util
import os
import re
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(HERE)
sys.path.insert(0, HERE)

import run_tests  # noqa: E402

# The recorded times come from runs on machines under various loads, so they
# give the order and packing of a target but not its seconds. Each target's
# schedule is therefore scaled to the last CI run that measured it. With 8 jobs
# that is the run of c2774a8 from a fresh clone on an 8-core machine, which ran
# one synthesis job beside its first seven minutes (lint 50 s, make test 958 s,
# elab 6 s, coverage 472 s, formal 54 s, mutants 326 s, with the proofs of
# dv/mutants/regress.txt still in make mutants and set by the longest of them).
# Mutant rows count at their own wall clock in that run (dv/mutants/row_times.txt),
# unscaled, because a killed mutant's test stops at its first error and its
# test's recorded time would overstate it. With JOBS=2 it is
# the run of a89c1b8 on two cores of its own (lint 43 s, make test 2,759 s,
# elab 3 s, coverage 896 s, formal 64 s, mutants 620 s), whose rows were those
# of 727721f but for three short ones
SCALE = {
    8: dict(lint=1.0, test=0.929, elab=1.0, coverage=0.94, formal=0.59, mutants=1.0),
    2: dict(lint=1.0, test=0.380, elab=1.0, coverage=1.0, formal=0.39, mutants=1.0),
}

# Lint and elab check whole builds and have no rows to schedule
FIXED = {8: dict(lint=50, elab=6), 2: dict(lint=43, elab=3)}

# The two top-level coverage models take this long before their rows can
# run: what the measured runs left after the rows' share
COVERAGE_BUILDS = {8: 412, 2: 538}


def load(name, path):
    """The coverage and mutant runners are both run.py, so each is loaded under a name of its own."""
    spec = importlib.util.spec_from_file_location(name, os.path.join(HERE, path))
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


def read_table(path):
    table = {}
    if os.path.isfile(path):
        for line in run_tests.read_lines(path):
            words = line.split()
            if len(words) == 2:
                table[words[0]] = float(words[1])
    return table


def simulate(tasks, jobs):
    """List schedule as the runners keep it: the first ready task in order starts while it fits.

    A task has id, seconds, tokens (the jobs it holds) and after (a task it
    waits for). Returns the wall clock and the end of each task."""
    pending = list(tasks)
    running = []
    ends = {}
    now = 0.0
    free = jobs
    while pending or running:
        for task in list(pending):
            if task.get("after") and task["after"] not in ends:
                continue
            if task.get("tokens", 1) > free and running:
                break
            pending.remove(task)
            free -= task.get("tokens", 1)
            running.append((now + task["seconds"], task))
        if not running:
            sys.exit("ci_budget: %s waits for a task that never runs" % pending[0]["id"])
        running.sort(key=lambda item: item[0])
        end, task = running.pop(0)
        now = end
        free += task.get("tokens", 1)
        ends[task["id"]] = end
    return now, ends


def test_tasks(missing):
    """make test as run_tests.py orders it: builds ahead of their rows, longest first."""
    times = run_tests.expected_times()
    tasks = []
    for task in run_tests.tasks_of(run_tests.collect("", False)):
        if task["id"] not in times:
            missing.append(task["id"])
        tasks.append(dict(id=task["id"], seconds=task["seconds"], after=task.get("after")))
    return tasks


def coverage_tasks(jobs, missing):
    """make coverage: the rows of both models by their processor seconds, once the models are built."""
    coverage_run = load("coverage_run", os.path.join("coverage", "run.py"))
    times = read_table(os.path.join(HERE, "coverage", "row_times.txt"))
    tasks = [dict(id="models", seconds=COVERAGE_BUILDS.get(jobs, COVERAGE_BUILDS[8]), tokens=jobs)]
    for row in sorted(coverage_run.read_rows(""), key=lambda r: -times.get(r["id"], r["timeout"])):
        if row["id"] not in times:
            missing.append("coverage " + row["id"])
        tasks.append(dict(id="coverage " + row["id"], seconds=times.get(row["id"], row["timeout"]), after="models"))
    return tasks


def formal_tasks(missing):
    """make formal in the order that dv/formal/order.py gives prove.sh."""
    order = load("formal_order", os.path.join("formal", "order.py"))
    times = order.recorded_times()
    with open(os.path.join(ROOT, "Makefile")) as f:
        text = f.read().replace("\\\n", " ")
    runs = re.search(r"^FORMAL_RUNS \?=(.*)$", text, re.M).group(1).split()
    tasks = []
    for run in order.longest_first(runs, times):
        if run not in times:
            missing.append("formal " + run)
        tasks.append(dict(id="formal " + run, seconds=times.get(run, order.UNKNOWN_SECONDS)))
    return tasks


def mutant_tasks(jobs, missing):
    """make mutants as dv/mutants/run.py orders it: the longest proof or test first."""
    mutant_run = load("mutant_run", os.path.join("mutants", "run.py"))
    proofs = mutant_run.proof_times()
    times = run_tests.expected_times()
    units = mutant_run.enabled_units()
    later = mutant_run.regress_rows()
    rows = [row for row in mutant_run.rows() if row["path"].split("/")[1] in units and row["id"] not in later]
    configs = [r["id"] for r in rows if os.path.isfile(os.path.join(HERE, "mutants", "equiv", r["id"] + ".eqy"))]
    # The proofs share the jobs, each solving that many partitions or solver runs at once
    share = max(1, jobs // max(1, min(jobs, len(configs))))
    measured = {}
    with open(os.path.join(HERE, "mutants", "row_times.txt")) as table:
        for line in table:
            if line.strip() and not line.startswith("#"):
                ident, seconds = line.split()[:2]
                measured[ident] = float(seconds)
    tasks = []
    for row in rows:
        # A row timed in a CI run counts at that time, proof or test
        if row["id"] in measured:
            seconds = measured[row["id"]]
            tasks.append(dict(id=row["id"], order=proofs.get(row["id"], seconds), seconds=seconds))
            continue
        if row["id"] in configs:
            if row["id"] not in proofs:
                missing.append("proof " + row["id"])
            seconds = proofs.get(row["id"], mutant_run.PROOF_SECONDS)
            tasks.append(dict(id=row["id"], order=seconds, seconds=seconds / share))
            continue
        seconds = 0.0
        for run in run_tests.collect(row["test"], True):
            if run["id"] not in times:
                missing.append("mutant %s %s" % (row["id"], run["id"]))
            seconds += times.get(run["id"], run["timeout"])
        tasks.append(dict(id=row["id"], order=seconds, seconds=seconds))
    return sorted(tasks, key=lambda t: -t["order"])


def scale_of(jobs):
    if jobs in SCALE:
        return SCALE[jobs]
    # Between the measured points the slowdown per job is taken as linear
    low, high = SCALE[2], SCALE[8]
    weight = (min(max(jobs, 2), 8) - 2) / 6.0
    return {name: low[name] + (high[name] - low[name]) * weight for name in low}


def estimate(jobs):
    scale = scale_of(jobs)
    fixed = FIXED.get(jobs, FIXED[8])
    missing = []
    spans = [
        ("lint", fixed["lint"]),
        ("test", simulate(test_tasks(missing), jobs)[0]),
        ("elab", fixed["elab"]),
        ("coverage", simulate(coverage_tasks(jobs, missing), jobs)[0]),
        ("formal", simulate(formal_tasks(missing), jobs)[0]),
        ("mutants", simulate(mutant_tasks(jobs, missing), jobs)[0]),
    ]
    return [(name, seconds * scale[name]) for name, seconds in spans], missing


def list_rows(jobs):
    scale = scale_of(jobs)["test"]
    tasks = test_tasks([])
    _, ends = simulate(tasks, jobs)
    print("make test with %d jobs" % jobs)
    for task in sorted(tasks, key=lambda t: -t["seconds"]):
        print("  %-60s %6.0f s, ends at %5.0f s" % (task["id"], task["seconds"] * scale, ends[task["id"]] * scale))


def main():
    args = sys.argv[1:]
    counts = [int(a) for a in args if a != "--rows"] or [8, 2]
    if "--rows" in args:
        for jobs in counts:
            list_rows(jobs)
        return
    results = [estimate(jobs) for jobs in counts]
    print("%-10s%s" % ("target", "".join("%12s" % ("%d jobs" % jobs) for jobs in counts)))
    for index, (name, _) in enumerate(results[0][0]):
        print("%-10s%s" % (name, "".join("%10.0f s" % spans[index][1] for spans, _ in results)))
    print("%-10s%s" % ("whole", "".join("%10.0f s" % sum(s for _, s in spans) for spans, _ in results)))
    for ident in sorted(set(m for _, missing in results for m in missing)):
        print("no recorded time, counted at its limit: %s" % ident)


if __name__ == "__main__":
    main()
