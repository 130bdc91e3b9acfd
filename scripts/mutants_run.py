#!/usr/bin/env python3
# ============================================================================
# mutants_run.py : apply each mutant to a copy and run its test
# ============================================================================
# Only units listed in dv/mutants/units.txt run, or the rows named on the
# command line. A mutant is killed when its
# test reports a failure or an assertion stops the simulation. A mutant that
# does not build, or runs past the time limit, is not killed.
import concurrent.futures
import csv
import os
import re
import shutil
import signal
import subprocess
import sys

TABLE = os.path.join("dv", "mutants", "table.tsv")
UNITS = os.path.join("dv", "mutants", "units.txt")
WAIVED = os.path.join("dv", "mutants", "waived.txt")
DURATIONS = os.path.join("scripts", "test_durations.txt")
RESULT = re.compile(r"^RESULT: \S+\s+\d+ passed, (\d+) failed")
STOPPED = re.compile(r"Assertion failed|\$fatal|WATCHDOG|%Fatal|FATAL")
# Signs that the mutant never reached simulation
NOT_BUILT = re.compile(r"Exiting due to \d+ error|\.(cpp|h):\d+:\d+: error: |%Error: Cannot find")


# Cores that this process may run on, which taskset or a container can limit
def usable_cores():
    try:
        return len(os.sched_getaffinity(0))
    except (AttributeError, OSError):
        return os.cpu_count() or 2


# The limit only stops a run that hangs outside the cycle watchdogs. A gcm
# mutant builds five simulators, one at a time below four cores, and gcm and
# msix_err mutants ran past 1500 s beside the top-level builds, so the limit
# is 2400 s and grows as 8 / cores.
LIMIT_S = 2400 * max(1, 8 // usable_cores())


# Seconds of each test target, so that the mutants whose tests take longest
# start first and none of them is left to run alone at the end
def test_seconds():
    seconds = {}
    try:
        for line in open(DURATIONS):
            words = line.split("#")[0].split()
            if len(words) == 2:
                seconds[words[0]] = float(words[1])
    except (OSError, ValueError):
        pass
    return seconds


def read_lines(path):
    if not os.path.exists(path):
        return []
    return [line.split()[0] for line in open(path) if line.strip() and not line.startswith("#")]


# Each mutant's copy and simulator builds are removed once its verdict is
# known, and only its log is kept, so that the mutants never hold more disk
# than the runs in progress need. A copy or build that fails for want of disk
# or any other error of the machine is reported as such, never as a kill.
def run_one(row):
    work = os.path.join("build", "mutants", row["id"])
    try:
        return run_copy(row, work)
    except OSError as error:
        return row, "not run (%s)" % error.strerror
    finally:
        shutil.rmtree(os.path.join(work, "build"), ignore_errors=True)
        shutil.rmtree(os.path.join(work, "rtl"), ignore_errors=True)


def run_copy(row, work):
    shutil.rmtree(work, ignore_errors=True)
    shutil.copytree("rtl", os.path.join(work, "rtl"))
    path = os.path.join(work, row["file"])
    lines = open(path).read().split("\n")
    number = int(row["line"]) - 1
    if number >= len(lines) or lines[number].strip() != row["old"]:
        # Edits above the line move it. It is followed only while its text is
        # unique in the file.
        matches = [index for index, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) != 1:
            return row, "line gone"
        number = matches[0]
    indent = lines[number][: len(lines[number]) - len(lines[number].lstrip())]
    lines[number] = indent + row["new"]
    open(path, "w").write("\n".join(lines))
    log = os.path.join(work, "test.log")
    # The test runs in a session of its own, so that a time-out stops the
    # simulator under make too and the log is read after its last line.
    try:
        with open(log, "w") as out:
            proc = subprocess.Popen(["make", "--no-print-directory", row["test"],
                                     "RTL_DIR=" + os.path.join(work, "rtl"),
                                     "BUILD_DIR=" + os.path.join(work, "build")],
                                    stdout=out, stderr=subprocess.STDOUT, start_new_session=True)
            try:
                proc.wait(timeout=LIMIT_S)
            except subprocess.TimeoutExpired:
                os.killpg(proc.pid, signal.SIGKILL)
                proc.wait()
                raise
    except subprocess.TimeoutExpired:
        # The time limit itself kills nothing, but a failure that the test
        # reported before it ran out still counts.
        if reported_failure(open(log, errors="replace").read()):
            return row, "killed"
        return row, "survived (time limit)"
    text = open(log, errors="replace").read()
    if NOT_BUILT.search(text):
        return row, "not built"
    if reported_failure(text):
        return row, "killed"
    if "RESULT:" not in text:
        return row, "not built"
    return row, "survived"


def reported_failure(text):
    for line in text.splitlines():
        match = RESULT.match(line.strip())
        if match and int(match.group(1)) > 0:
            return True
    return bool(STOPPED.search(text))


def main():
    units = set(read_lines(UNITS))
    waived = set(read_lines(WAIVED))
    only = set(sys.argv[1:])
    rows = [row for row in csv.DictReader((l for l in open(TABLE) if not l.startswith("#")), delimiter="\t")
            if row["unit"] in units and (not only or row["id"] in only)]
    drawn = {row["id"] for row in rows}
    # A waived row has its reason in the waiver file and is run only when
    # named, because a row that hangs in zero simulated time holds a worker
    # until the time limit.
    for row in rows:
        if row["id"] in waived and row["id"] not in only:
            print("mutant %3s %-10s %-28s %s" % (row["id"], row["unit"], row["file"] + ":" + row["line"],
                                                 "waived, not run"))
    rows = [row for row in rows if row["id"] not in waived or row["id"] in only]
    jobs = int(os.environ.get("TEST_JOBS", max(1, usable_cores() // 2)))
    survivors = []
    killed = 0
    seconds = test_seconds()
    order = sorted(rows, key=lambda row: -seconds.get(row["test"], 0.0))
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        verdicts = dict(zip((row["id"] for row in order), pool.map(run_one, order)))
        for row, verdict in (verdicts[row["id"]] for row in rows):
            print("mutant %3s %-10s %-28s %s" % (row["id"], row["unit"], row["file"] + ":" + row["line"], verdict))
            if verdict == "killed":
                killed += 1
            elif row["id"] not in waived:
                survivors.append(row["id"])
    print("mutants: %d killed, %d not killed, %d waived" % (killed, len(survivors), len(waived & drawn)))
    return 1 if survivors else 0


if __name__ == "__main__":
    sys.exit(main())
