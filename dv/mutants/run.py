#!/usr/bin/env python3
"""Applies each drawn fault (a deliberate test bug) to a copy of the project and runs its test.

A fault is killed when its test fails in the simulator (assertion, scoreboard or the
testbench's cycle watchdog). A copy that does not build, a wall-clock time-out or a
run stopped at the log limit is not a kill, and a row whose recorded line no longer
holds its old text fails until the table is mended. A row with dv/mutants/equiv/ID.eqy is instead proved equivalent by eqy,
and a row listed in dv/mutants/waived.txt may survive. Rows of units not listed in
dv/mutants/units.txt are skipped and said so, and the proofs of rows listed in
dv/mutants/regress.txt run only with --regress (make regress). Usage: run.py [--regress]
[ROW_REGEX], or run.py --lines to check only that every row's recorded line still holds its
old text (part of make lint).
"""

import concurrent.futures as cf
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
OUT = os.path.join(ROOT, "build", "mutants")
# doc/ goes along because the testbenches read the default filter tables from the specification
COPY = ["rtl", "dv", "sw", "tools", "doc", "Makefile"]
# A proof without a time in proof_times.txt is taken to need this many seconds
PROOF_SECONDS = 600
# A proof still running after this many seconds fails
PROOF_TIMEOUT = int(os.environ.get("PROOF_TIMEOUT") or 3600)
# Partitions each proof may solve at once, set from the job count in main()
PROOF_JOBS = 1


def rows():
    with open(os.path.join(ROOT, "dv", "mutants", "table.txt")) as f:
        for line in f:
            if line.strip() and not line.startswith("#"):
                ident, path, number, kind, op, old, new, test = line.rstrip("\n").split("\t")
                yield dict(id=ident, path=path, line=int(number), kind=kind, op=op, old=old, new=new, test=test)


def waived_rows():
    path = os.path.join(ROOT, "dv", "mutants", "waived.txt")
    if not os.path.isfile(path):
        return set()
    with open(path) as f:
        return {l.split()[0] for l in f if l.split("#")[0].strip()}


def prove(row, config):
    """eqy against the product's RTL, run from the root so that the config's paths hold.

    The proof runs in a session of its own, as the test runs do, so that a time-out
    stops every solver it started."""
    folder = os.path.join(OUT, row["id"], "eqy")
    cmd = [os.environ.get("EQY", "eqy"), "-f", "-j", str(PROOF_JOBS), "-d", folder, config]
    with open(os.path.join(OUT, row["id"], "eqy.log"), "w") as log:
        proc = subprocess.Popen(cmd, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT,
                                env=dict(os.environ, TMPDIR="/tmp", TERM="xterm"), start_new_session=True)
        try:
            proc.wait(timeout=PROOF_TIMEOUT)
        except subprocess.TimeoutExpired:
            os.killpg(proc.pid, signal.SIGKILL)
            proc.wait()
            return "NOT PROVED (time-out)"
    passed = proc.returncode == 0 and os.path.isfile(os.path.join(folder, "PASS"))
    return "EQUIVALENT" if passed else "NOT PROVED"


def proof_times():
    """Processor seconds of each proof, from dv/mutants/proof_times.txt."""
    times = {}
    path = os.path.join(ROOT, "dv", "mutants", "proof_times.txt")
    if os.path.isfile(path):
        with open(path) as f:
            for line in f:
                words = line.split("#", 1)[0].split()
                if len(words) == 2:
                    times[words[0]] = float(words[1])
    return times


def enabled_units():
    path = os.path.join(ROOT, "dv", "mutants", "units.txt")
    with open(path) as f:
        return {l.split("#")[0].strip() for l in f if l.split("#")[0].strip()}


def run_row(row):
    start = time.time()
    row, verdict = apply_and_run(row)
    return row, verdict, time.time() - start


def apply_and_run(row):
    work = os.path.join(OUT, row["id"])
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    for item in COPY:
        src = os.path.join(ROOT, item)
        (shutil.copytree if os.path.isdir(src) else shutil.copy)(src, os.path.join(work, item))
    target = os.path.join(work, row["path"])
    with open(target) as f:
        lines = f.readlines()
    # The fault goes on the recorded line only. Where edits have moved it, the
    # row fails until its number is set again, because another line with the
    # same text (a second reset block, say) would be a different fault
    index = row["line"] - 1
    if not 0 <= index < len(lines) or lines[index].strip() != row["old"]:
        found = [str(i + 1) for i, text in enumerate(lines) if text.strip() == row["old"]]
        return row, "LINE MOVED (text on %s)" % ",".join(found) if found else "LINE GONE"
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    with open(target, "w") as f:
        f.writelines(lines)
    config = os.path.join(ROOT, "dv", "mutants", "equiv", row["id"] + ".eqy")
    if os.path.isfile(config):
        return row, prove(row, config)
    env = dict(os.environ, JOBS="1")
    proc = subprocess.run([sys.executable, "dv/run_tests.py", "--regress", row["test"]], cwd=work, env=env,
                          capture_output=True, text=True)
    return row, verdict(proc.returncode, proc.stdout + proc.stderr, work)


def verdict(returncode, text, work):
    """KILLED if any run of the row's tests failed in the simulator on its own account."""
    if returncode == 0:
        return "SURVIVED"
    summary = re.search(r"^(\d+) runs, \d+ passed, \d+ known failures, \d+ new failures$", text, re.M)
    if re.search(r"^run_tests:", text, re.M) or summary is None or int(summary.group(1)) == 0:
        return "TEST NOT RUN"
    reasons = []
    for ident, status, log in re.findall(r"^FAILED: (\S+) (.*), log (\S+)$", text, re.M):
        if "time-out" in status:
            reasons.append("TIME-OUT (no kill)")
        elif "log over limit" in status:
            reasons.append("LOG LIMIT (no kill)")
        else:
            body = log_ends(os.path.join(work, log))
            if re.search(r"syntax error|error: (there is no|unknown|cannot)|%Error-|Error: .*compil", body):
                reasons.append("NO BUILD")
            elif re.search(r"cannot open ", body):
                reasons.append("TEST NOT RUN")
            else:
                return "KILLED"
    return reasons[0] if reasons else "TEST NOT RUN"


def log_ends(path, size=1 << 21):
    """The first and last 2 MiB of a log: a fault that fires every clock can write gigabytes."""
    with open(path, "rb") as f:
        head = f.read(size)
        f.seek(0, os.SEEK_END)
        end = f.tell()
        tail = b""
        if end > len(head):
            f.seek(max(len(head), end - size))
            tail = f.read()
    return (head + tail).decode(errors="replace")


def check_lines():
    """Every row's old text on its recorded line; a moved or gone line fails with where the text is now."""
    bad = 0
    for row in rows():
        with open(os.path.join(ROOT, row["path"])) as f:
            lines = f.readlines()
        index = row["line"] - 1
        if not 0 <= index < len(lines) or lines[index].strip() != row["old"]:
            found = [str(i + 1) for i, text in enumerate(lines) if text.strip() == row["old"]]
            print("%s %s:%d: %s" % (row["id"], row["path"], row["line"],
                                    "text on " + ",".join(found) if found else "text gone"))
            bad += 1
    print("mutant table lines: %d moved or gone" % bad)
    sys.exit(1 if bad else 0)


def regress_rows():
    """Ids of dv/mutants/regress.txt, whose proofs run only with --regress."""
    path = os.path.join(ROOT, "dv", "mutants", "regress.txt")
    ids = set()
    with open(path) as table:
        for line in table:
            if line.strip() and not line.startswith("#"):
                ids.add(line.split()[0])
    return ids


def main():
    if sys.argv[1:] == ["--lines"]:
        check_lines()
    for name in ("SIM_CMD", "VERILATOR_CMD"):
        if not os.environ.get(name):
            sys.exit("mutants: %s is not set (run through make)" % name)
    args = sys.argv[1:]
    regress = "--regress" in args
    args = [arg for arg in args if arg != "--regress"]
    pattern = re.compile(args[0]) if args and args[0] else None
    units = enabled_units()
    later = regress_rows()
    todo, skipped, deferred = [], [], []
    for row in rows():
        unit = row["path"].split("/")[1]
        if pattern and not pattern.search(row["id"]):
            continue
        if row["id"] in later and not regress:
            deferred.append(row)
            continue
        (todo if unit in units else skipped).append(row)
    os.makedirs(OUT, exist_ok=True)
    results = []
    # Rows whose tests take longest start first, one per core as far as the memory holds them
    sys.path.insert(0, os.path.join(ROOT, "dv"))
    import run_tests
    times = run_tests.expected_times()
    proofs_recorded = proof_times()

    def expected(row):
        # A proof takes minutes, so it starts ahead of nearly every test
        if os.path.isfile(os.path.join(ROOT, "dv", "mutants", "equiv", row["id"] + ".eqy")):
            return proofs_recorded.get(row["id"], PROOF_SECONDS)
        return sum(times.get(run["id"], run["timeout"]) for run in run_tests.collect(row["test"], True))

    todo.sort(key=expected, reverse=True)
    jobs = int(os.environ.get("JOBS") or run_tests.default_jobs())
    # The proofs start together and share the jobs between them
    global PROOF_JOBS
    proofs = sum(1 for row in todo if os.path.isfile(os.path.join(ROOT, "dv", "mutants", "equiv", row["id"] + ".eqy")))
    PROOF_JOBS = max(1, jobs // max(1, min(jobs, proofs)))
    with cf.ThreadPoolExecutor(max_workers=jobs) as pool:
        for future in cf.as_completed([pool.submit(run_row, row) for row in todo]):
            row, verdict, seconds = future.result()
            results.append((row, verdict))
            print("%s %-8s %-40s %-18s %6.1f s" % (row["id"], row["kind"], row["path"] + ":" + str(row["line"]),
                                                  verdict, seconds), flush=True)
    for row in skipped:
        print("%s skipped: unit not yet in the mutant runs" % row["id"])
    for row in deferred:
        print("%s not run here: its proof runs in make regress (dv/mutants/regress.txt)" % row["id"])
    waived = waived_rows()
    killed = [r for r, v in results if v == "KILLED"]
    proved = [r for r, v in results if v == "EQUIVALENT"]
    kept = [r for r, v in results if v == "SURVIVED" and r["id"] in waived]
    failed = [r for r, v in results if v not in ("KILLED", "EQUIVALENT") and r not in kept]
    for row in kept:
        print("%s survived as waived in waived.txt" % row["id"])
    print("%d run, %d killed, %d proved equivalent, %d waived, %d failed, %d skipped, %d left to make regress" % (
        len(results), len(killed), len(proved), len(kept), len(failed), len(skipped), len(deferred)))
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
