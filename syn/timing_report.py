#!/usr/bin/env python3
# ============================================================================
# timing_report.py : one line of synthesis results per unit
# ============================================================================
"""Usage: timing_report.py BUILD_DIR UNIT... [--detail [--margin PS]]

Exits with 1 when a run failed, a report is missing or a line can't be read.
"""

import argparse
import re
import sys
from pathlib import Path

class ReportError(Exception):
    pass


# ----------------------------------------------------------------------------
# Readers
# ----------------------------------------------------------------------------


def read_text(folder, name):
    path = folder / name
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    return path.read_text(errors="replace")


def read_int(folder, name):
    text = read_text(folder, name).strip()
    if not re.fullmatch(r"-?\d+", text):
        raise ReportError(f"{folder / name}: not a number: {text!r}")
    return int(text)


def read_results(folder):
    fields = {}
    for line in read_text(folder, "results.rpt").splitlines():
        if not line.strip() or line.startswith("#"):
            continue
        # The note on how slacks were taken, printed when a path fails
        if line.startswith("slacks are by "):
            continue
        match = re.fullmatch(r"([a-z ]+?)\s+(-?[\d.]+|none)(\s+\w+)?", line.strip())
        if not match:
            raise ReportError(f"{folder / 'results.rpt'}: unreadable line: {line!r}")
        fields[match.group(1)] = match.group(2)
    for key in ("cells", "registers", "area", "worst slack", "total negative slack"):
        if key not in fields:
            raise ReportError(f"{folder / 'results.rpt'}: no '{key}' line")
    if fields["worst slack"] == "none":
        raise ReportError(f"{folder / 'results.rpt'}: no timed path")
    return {
        "cells": int(fields["cells"]),
        "registers": int(fields["registers"]),
        "area": float(fields["area"]),
        "wns": float(fields["worst slack"]),
        "tns": float(fields["total negative slack"]),
    }


def register_name(pin):
    """Register or port name of a path end, without cell tag and pin."""
    return re.sub(r"\$_\w+(/\w+)?$|/\w+$", "", pin)


def read_worst_path(folder):
    text = read_text(folder, "paths.rpt")
    end = re.search(r"^Endpoint (\S+), slack (-?[\d.]+)", text, re.M)
    start = re.search(r"^Startpoint (\S+),", text, re.M)
    if not end or not start:
        raise ReportError(f"{folder / 'paths.rpt'}: no worst path")
    return register_name(start.group(1)), register_name(end.group(1))


def read_estimate(folder):
    """Slack by the estimate of the layout, and whether the aim was relaxed."""
    return read_int(folder, "estimate_slack"), read_int(folder, "aim_relaxed") > 0


def read_margin(folder):
    """Setup margin in ps that synthesis added to the clock uncertainty."""
    return read_int(folder, "margin")


def read_macros(folder):
    count = 0
    for line in read_text(folder, "cells.rpt").splitlines():
        match = re.match(r"\s*(\d+)\s+[\d.]+\s+(fakeram\w+|fakeregfile\w+)\s*$", line)
        if match:
            count += int(match.group(1))
    return count


def read_error(folder, status):
    if status == 124:
        return "time limit reached"
    log = read_text(folder, "synth.log")
    errors = [line.strip() for line in log.splitlines() if line.startswith("ERROR")]
    return errors[0] if errors else f"exit {status}, no ERROR line in synth.log"


def group_name(pin):
    """Register name with every index folded, so the bits of a word group."""
    name = re.sub(r"\[\d+\]", "[]", pin)
    return re.sub(r"(\[\])+$", "", register_name(re.sub(r"(\[\])+$", "", name)))


def read_ends(folder, margin):
    """Endpoints below the margin grouped by register name without bit indexes."""
    groups = {}
    for line in read_text(folder, "ends.rpt").splitlines():
        match = re.match(r"Endpoint (\S+), slack (-?[\d.]+)(?:, from (\S+))?", line)
        if not match:
            continue
        slack = float(match.group(2))
        if slack >= margin:
            continue
        name = group_name(match.group(1))
        start = group_name(match.group(3) or "?")
        worst, count, starts = groups.get(name, (slack, 0, set()))
        starts.add(start)
        groups[name] = (min(worst, slack), count + 1, starts)
    return groups


# ----------------------------------------------------------------------------
# Table
# ----------------------------------------------------------------------------


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("build")
    parser.add_argument("units", nargs="+")
    parser.add_argument("--detail", action="store_true",
                        help="list the endpoints below the margin of each unit")
    parser.add_argument("--margin", type=float, default=0.0,
                        help="slack in ps below which --detail lists an endpoint")
    args = parser.parse_args()

    head = (f"{'unit':<14} {'slack_ps':>8} {'margin':>6} {'wns_ps':>8} {'est_ps':>7} "
            f"{'tns_ps':>10} {'cells':>8} "
            f"{'regs':>6} {'macros':>6} {'area_um2':>10} {'time_s':>6}  worst path")
    print(head)
    failed = 0
    details = []
    for unit in args.units:
        folder = Path(args.build) / unit
        try:
            status = read_int(folder, "status")
            run_time = read_int(folder, "run_time")
            if status != 0:
                failed += 1
                print(f"{unit:<14} FAILED after {run_time} s: {read_error(folder, status)}")
                continue
            results = read_results(folder)
            start, end = read_worst_path(folder)
            estimate, relaxed = read_estimate(folder)
            margin = read_margin(folder)
            macros = read_macros(folder)
            if args.detail and results["wns"] < args.margin:
                details.append((unit, read_ends(folder, args.margin)))
        except ReportError as error:
            failed += 1
            print(f"{unit:<14} UNREADABLE: {error}")
            continue
        mark = " (aim relaxed)" if relaxed else ""
        print(f"{unit:<14} {estimate + margin:>+8d} {margin:>6d} {results['wns']:>8.0f} "
              f"{estimate:>7d} {results['tns']:>10.0f} "
              f"{results['cells']:>8d} {results['registers']:>6d} {macros:>6d} "
              f"{results['area']:>10.0f} {run_time:>6d}  {start} -> {end}{mark}")

    for unit, groups in details:
        print(f"\n{unit}: endpoints below {args.margin:.0f} ps by register")
        for name, (worst, count, starts) in sorted(groups.items(), key=lambda g: g[1][0]):
            print(f"  {worst:>8.0f} ps  {count:>3d} bits  {name}  from {', '.join(sorted(starts))}")

    print("\nslack: estimate of the layout at the plain constraint (est plus margin)")
    print("wns, tns and est: against the clock shortened by the margin")
    print("wns and tns: ideal clocks, before repair; est: estimate of the layout")
    if failed:
        print(f"{failed} unit(s) failed or could not be read", file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
