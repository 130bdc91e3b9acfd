#!/usr/bin/env python3
# ============================================================================
# run_tests.py : run test targets and sum their results
# ============================================================================
import argparse
import json
import os
import re
import shutil
import subprocess
import sys
import threading
import time

RESULT = re.compile(r"^RESULT: (\S+)\s+(\d+) passed, (\d+) failed\s*$")


# Each entry names one RESULT that may fail, never a whole target
def load_known(path):
    known = {}
    if os.path.exists(path):
        for line in open(path):
            line = line.strip()
            if line and not line.startswith("#"):
                name, _, reason = line.partition(" ")
                known[name] = reason.strip()
    return known


def run_target(target, log_dir, niceness=0):
    log = os.path.join(log_dir, target.replace("/", "_") + ".log")
    start = time.monotonic()
    with open(log, "w") as out:
        proc = subprocess.run(["make", "--no-print-directory", target],
                              stdout=out, stderr=subprocess.STDOUT,
                              preexec_fn=(lambda: os.nice(niceness)) if niceness else None)
    seconds = time.monotonic() - start
    results = []
    for line in open(log, errors="replace"):
        match = RESULT.match(line.strip())
        if match:
            results.append((None, match.group(1), int(match.group(2)), int(match.group(3))))
        elif line.startswith("RESULT:"):
            # a result line that cannot be read counts as a failure
            results.append((UNEXCUSED, target + " unparsed result", 0, 1))
    return target, proc.returncode, results, log, seconds


# Marks a failure of the run itself (exit status, missing or unreadable
# results), which no entry of the known-failure list can excuse
UNEXCUSED = object()


# Durations of the last run, so that the longest targets start first. A
# clean clone has none, so the committed durations of the long targets stand
# in for them.
COMMITTED_DURATIONS = os.path.join(os.path.dirname(os.path.abspath(__file__)), "test_durations.txt")


def load_durations(path):
    durations = {}
    try:
        for line in open(COMMITTED_DURATIONS):
            words = line.split("#")[0].split()
            if len(words) == 2:
                durations[words[0]] = float(words[1])
    except (OSError, ValueError):
        pass
    try:
        with open(path) as source:
            durations.update(json.load(source))
    except (OSError, ValueError):
        pass
    return durations


# Cores that this process may run on, which taskset or a container can limit
def usable_cores():
    try:
        return len(os.sched_getaffinity(0))
    except (AttributeError, OSError):
        return os.cpu_count() or 2


# Targets that need the shared simulators, and those that build their own
SHARED_PREFIX = "test-top-"
OWN_BUILD = ("test-top-model",)
BUILD_MEMORY_GIB = 5

# Targets that need no shared simulator run at a lower priority, so that the
# simulator builds, which every top-level test waits for, keep their cores
OWN_NICENESS = 10


def memory_gib():
    try:
        with open("/proc/meminfo") as source:
            for line in source:
                if line.startswith("MemTotal:"):
                    return int(line.split()[1]) / (1024 * 1024)
    except (OSError, ValueError, IndexError):
        pass
    return 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", action="append", default=[],
                        help="make target to start before any test")
    parser.add_argument("--uses", action="append", default=[],
                        help="test=build, a test that waits only for that build, or for none")
    parser.add_argument("targets", nargs="*")
    args = parser.parse_args()
    targets = args.targets
    log_dir = os.path.join(os.environ.get("TEST_BUILD_DIR", "build"), "logs")
    os.makedirs(log_dir, exist_ok=True)

    # Coverage of an earlier run must not add to this one
    coverage_dir = os.environ.get("SPK_COVERAGE_DIR")
    if coverage_dir:
        shutil.rmtree(coverage_dir, ignore_errors=True)
        os.makedirs(coverage_dir)
    known = load_known(os.path.join("dv", "known_failures.txt"))
    jobs = int(os.environ.get("TEST_JOBS", max(1, usable_cores() // 2)))

    durations_path = os.path.join(log_dir, "durations.json")
    durations = load_durations(durations_path)
    order = sorted(targets, key=lambda t: -durations.get(t, 0.0))

    # The simulators that many tests share are built first, side by side when
    # the machine has the memory for it. One top-level build with its two
    # compile jobs takes up to 5 GB with coverage, so a small machine builds
    # them one after the other. Tests that need none of them start at once
    # and take the other workers meanwhile, and a test that needs one starts
    # as soon as that one is built.
    uses = dict(item.split("=", 1) for item in args.uses)

    def needs(target):
        if target in uses:
            return [uses[target]] if uses[target] else []
        if target.startswith(SHARED_PREFIX) and target not in OWN_BUILD:
            return args.build
        return []

    side_by_side = memory_gib() >= BUILD_MEMORY_GIB * max(1, len(args.build)) + 8
    build_groups = [[b] for b in args.build] if side_by_side else [args.build]
    built = {}
    finished = {}
    pending = list(order)
    turn = threading.Condition()

    # A build that raises still counts as done, so that no test waits on it
    def build(group):
        for target in group:
            outcome = (target, 1, [], os.path.join(log_dir, target.replace("/", "_") + ".log"), 0.0)
            try:
                outcome = run_target(target, log_dir)
            finally:
                with turn:
                    built[target] = outcome
                    turn.notify_all()

    def work():
        while True:
            with turn:
                while True:
                    if not pending:
                        return
                    pick = next((t for t in pending if all(b in built for b in needs(t))), None)
                    if pick is not None:
                        pending.remove(pick)
                        break
                    turn.wait()
            finished[pick] = (pick, 1, [], "", 0.0)
            finished[pick] = run_target(pick, log_dir, 0 if needs(pick) else OWN_NICENESS)

    threads = [threading.Thread(target=build, args=(group,)) for group in build_groups if group]
    threads += [threading.Thread(target=work) for _ in range(jobs)]
    for thread in threads:
        thread.start()
    for thread in threads:
        thread.join()

    passed = failed = 0
    unexpected = []
    for target in args.build:
        target, code, results, log, seconds = built[target]
        print("%-4s %-28s %6.0f s  [%s]" % ("PASS" if code == 0 else "FAIL", target, seconds, log))
        if code != 0:
            failed += 1
            unexpected.append(target)
    excused = set()
    seen = set()
    for target in targets:
        target, code, results, log, seconds = finished[target]
        durations[target] = round(seconds, 1)
        # A target that exits non-zero or reports nothing has failed. A non-zero
        # exit is explained only by a failing result of its own log.
        if not results:
            results = [(UNEXCUSED, target + " no result", 0, 1)]
        elif code != 0 and all(f == 0 for _, _, _, f in results):
            results.append((UNEXCUSED, "%s exit %d" % (target, code), 0, 1))
        for mark, name, npass, nfail in results:
            passed += npass
            failed += nfail
            seen.add(name)
            state = "PASS" if nfail == 0 else "FAIL"
            note = ""
            if nfail and mark is not UNEXCUSED and name in known:
                note = " (known issue: %s)" % known[name]
                excused.add(name)
            elif nfail:
                unexpected.append(name)
            print("%-4s %-28s %5d passed, %3d failed%s  [%s]" % (state, name, npass, nfail, note, log))

    # An entry that excused nothing is shown, so that a stale one cannot hide
    for name in sorted(set(known) - excused):
        how = "passed" if name in seen else "was not reported"
        print("NOTE known issue %s %s in this run; its entry excuses nothing" % (name, how))

    with open(durations_path, "w") as sink:
        json.dump(durations, sink, indent=1, sort_keys=True)
    print("%d passed, %d failed" % (passed, failed))
    if unexpected:
        print("unexpected failures: " + " ".join(unexpected), file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
