#!/usr/bin/env python3
# =============================================================================
# run_tests.py : runs the transmit stream unit tests on both builds
# =============================================================================
"""Run every transmit stream scenario, check its log and print one result."""

import argparse
import concurrent.futures
import os
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))

# Wall-clock bound of one case, for a hang that stops simulated time
CASE_SECONDS = 300

# build, test, seed, TLP count, cycle limit, extra simulator options,
# checker options. Each cycle limit is about four times a passing run.
# +busy_exact is given to the cases that drop no TLP, in which the busy output
# of each function must follow its queued TLPs exactly.
TESTS = [
    ("large", "latency", 1, 0, 10000, ["+busy_exact"], ["--max-latency", "26"]),
    ("large", "random", 1, 1500, 22000, ["+busy_exact"], []),
    ("large", "random", 2, 1500, 22000, ["+busy_exact"], []),
    ("large", "keyswitch", 3, 600, 14000, ["+gcm_ctx=8", "+busy_exact"], ["--window-idle", "0"]),
    ("large", "exhaust", 4, 0, 2000, [], ["--expect-sfail", "3"]),
    ("large", "exhaust_b2b", 10, 0, 2000, [], ["--expect-sfail", "3", "--last-once", "4"]),
    ("large", "fence", 5, 600, 7000, [], ["--expect-discard"]),
    ("large", "fence", 25, 600, 7000, [], ["--expect-discard"]),
    ("large", "fence", 35, 600, 7000, [], ["--expect-discard"]),
    ("large", "mismatch", 6, 200, 12000, [], ["--expect-ca"]),
    ("large", "cfg_bind", 21, 0, 1000, [], ["--expect-release"]),
    ("large", "cfg_busy", 22, 0, 8000, ["+busy_exact"], ["--all-sent"]),
    ("large", "keyinvalid", 7, 0, 2000, [], ["--expect-sfail", "5"]),
    ("large", "perf", 8, 20000, 400000, ["+busy_exact"], ["--max-idle", "5"]),
    ("large", "reset", 9, 600, 8000, [], []),
    ("large", "keyset_hold", 26, 60, 8000, ["+gcm_ctx=16", "+busy_exact"],
     ["--all-sent", "--no-sfail"]),
    ("large", "key_reload", 27, 300, 12000, ["+busy_exact"], ["--all-sent", "--no-sfail"]),
    ("large", "key_zeroize", 28, 300, 12000, [], ["--expect-sfail", "5"]),
    ("small", "latency", 11, 0, 10000, ["+busy_exact"], ["--max-latency", "26"]),
    ("small", "random", 12, 1500, 32000, ["+busy_exact"], []),
    ("small", "keyswitch", 13, 600, 26000, ["+gcm_ctx=8", "+busy_exact"], ["--window-idle", "0"]),
    ("small", "exhaust", 14, 0, 2000, [], ["--expect-sfail", "3"]),
    ("small", "exhaust_b2b", 20, 0, 2000, [], ["--expect-sfail", "3", "--last-once", "4"]),
    ("small", "fence", 15, 600, 8000, [], ["--expect-discard"]),
    ("small", "fence", 45, 600, 8000, [], ["--expect-discard"]),
    ("small", "fence", 55, 600, 8000, [], ["--expect-discard"]),
    ("small", "mismatch", 16, 200, 13000, [], ["--expect-ca"]),
    ("small", "cfg_bind", 31, 0, 1000, [], ["--expect-release"]),
    ("small", "cfg_busy", 32, 0, 8000, ["+busy_exact"], ["--all-sent"]),
    ("small", "keyinvalid", 17, 0, 2000, [], ["--expect-sfail", "5"]),
    ("small", "perf", 18, 4000, 160000, ["+busy_exact"], ["--max-idle", "5"]),
    ("small", "reset", 19, 600, 11000, [], []),
    ("small", "keyset_hold", 36, 60, 12000, ["+gcm_ctx=16", "+busy_exact"],
     ["--all-sent", "--no-sfail"]),
    ("small", "key_reload", 37, 300, 20000, ["+busy_exact"], ["--all-sent", "--no-sfail"]),
    ("small", "key_zeroize", 38, 300, 20000, [], ["--expect-sfail", "5"]),
]


def run_case(case, build_dir, env):
    build, test, seed, count, cycles, sim_options, check_options = case
    name = f"{build}_{test}_{seed}"
    log = os.path.join(build_dir, f"{name}.log")
    command = [os.path.join(build_dir, build, "Vtb_tx_stream"), f"+test={test}",
               f"+seed={seed}", f"+ntlp={count}", f"+max_cycles={cycles}", f"+log={log}",
               "+verilator+rand+reset+2", f"+verilator+seed+{seed}"] + sim_options
    try:
        sim = subprocess.run(command, env=env, capture_output=True, text=True,
                             timeout=CASE_SECONDS)
        sim_code, sim_out = sim.returncode, sim.stdout
    except subprocess.TimeoutExpired:
        sim_code, sim_out = 1, f"timeout: no end after {CASE_SECONDS} s"
    check = subprocess.run([sys.executable, os.path.join(HERE, "check_tx.py"), log] +
                           check_options, env=env, capture_output=True, text=True)
    ok = sim_code == 0 and check.returncode == 0
    lines = [f"{'pass' if ok else 'FAIL'} {name}", check.stdout.rstrip()]
    if sim_code != 0:
        lines += sim_out.splitlines()[-8:]
    return ok, "\n".join(lines)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True)
    parser.add_argument("--only", default=None)
    parser.add_argument("--jobs", type=int, default=1, help="cases run at a time")
    args = parser.parse_args()
    env = dict(os.environ, TX_STREAM_DV_DIR=HERE)
    cases = [case for case in TESTS if not args.only or args.only in f"{case[0]}_{case[1]}_{case[2]}"]

    # Each case prints in table order, whatever order they finish in
    passed = failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        for ok, text in pool.map(lambda case: run_case(case, args.build, env), cases):
            print(text, flush=True)
            passed += ok
            failed += not ok
    print(f"RESULT: tx_stream {passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
