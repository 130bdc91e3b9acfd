#!/usr/bin/env python3
# ============================================================================
# run_tests.py : run test targets and sum their results
# ============================================================================
import argparse
import concurrent.futures
import json
import os
import re
import shutil
import subprocess
import sys
import time

RESULT = re.compile(r"^RESULT: (\S+)\s+(\d+) passed, (\d+) failed\s*$")


def load_known(path):
    known = {}
    if os.path.exists(path):
        for line in open(path):
            line = line.strip()
            if line and not line.startswith("#"):
                name, _, reason = line.partition(" ")
                known[name] = reason.strip()
    return known


def run_target(target, log_dir):
    log = os.path.join(log_dir, target.replace("/", "_") + ".log")
    start = time.monotonic()
    with open(log, "w") as out:
        proc = subprocess.run(["make", "--no-print-directory", target],
                              stdout=out, stderr=subprocess.STDOUT)
    seconds = time.monotonic() - start
    results = []
    for line in open(log, errors="replace"):
        match = RESULT.match(line.strip())
        if match:
            results.append((match.group(1), int(match.group(2)), int(match.group(3))))
        elif line.startswith("RESULT:"):
            # a result line that cannot be read counts as a failure
            results.append((target + "-unparsed", 0, 1))
    return target, proc.returncode, results, log, seconds


# Durations of the last run, so that the longest targets start first
def load_durations(path):
    try:
        with open(path) as source:
            return json.load(source)
    except (OSError, ValueError):
        return {}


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

    passed = failed = 0
    unexpected = []
    # The simulators that many tests share are built first, side by side when
    # the machine has the memory for it. The test coroutine of one top-level
    # build takes over 4 GB to compile, so a small machine builds them one
    # after the other. Tests that need none of them start at once and take
    # the other workers meanwhile.
    side_by_side = memory_gib() >= BUILD_MEMORY_GIB * max(1, len(args.build)) + 8
    build_pool = concurrent.futures.ThreadPoolExecutor(
        max_workers=len(args.build) if side_by_side and args.build else 1)
    build_futures = [build_pool.submit(run_target, b, log_dir) for b in args.build]
    shared = [t for t in order if t.startswith(SHARED_PREFIX) and t not in OWN_BUILD]
    order = [t for t in order if t not in shared] + shared
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        futures = {}
        for target in order:
            if target == (shared or [None])[0]:
                concurrent.futures.wait(build_futures)
            futures[target] = pool.submit(run_target, target, log_dir)
        for future in build_futures:
            target, code, results, log, seconds = future.result()
            print("%-4s %-28s %6.0f s  [%s]" % ("PASS" if code == 0 else "FAIL", target, seconds, log))
            if code != 0:
                failed += 1
                unexpected.append(target)
        build_pool.shutdown()
        for target in targets:
            target, code, results, log, seconds = futures[target].result()
            durations[target] = round(seconds, 1)
            # A target that exits non-zero or reports nothing has failed
            if not results:
                results = [(target, 0, 1)]
            elif code != 0 and all(f == 0 for _, _, f in results):
                results.append((target, 0, 1))
            for name, npass, nfail in results:
                passed += npass
                failed += nfail
                state = "PASS" if nfail == 0 else "FAIL"
                note = ""
                if nfail and (name in known or target in known):
                    note = " (known issue: %s)" % known.get(name, known.get(target))
                elif nfail:
                    unexpected.append(name)
                print("%-4s %-28s %5d passed, %3d failed%s  [%s]" % (state, name, npass, nfail, note, log))

    with open(durations_path, "w") as sink:
        json.dump(durations, sink, indent=1, sort_keys=True)
    print("%d passed, %d failed" % (passed, failed))
    if unexpected:
        print("unexpected failures: " + " ".join(unexpected), file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
