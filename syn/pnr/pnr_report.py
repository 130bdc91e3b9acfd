#!/usr/bin/env python3
# ============================================================================
# pnr_report.py : summary and pass check of the layouts
# ============================================================================

import json
import re
import sys
from pathlib import Path

PLATFORM = "asap7"
CORNERS = ("WC", "BC")


class Miss(Exception):
    pass


def read_text(path):
    if not path.is_file():
        raise Miss(f"missing {path}")
    return path.read_text(errors="replace")


def read_status(path):
    return read_text(path).strip()


def read_metrics(path):
    try:
        return json.loads(read_text(path))
    except json.JSONDecodeError as error:
        raise Miss(f"unreadable {path}: {error}") from error


def metric(metrics, key, path):
    if key not in metrics:
        raise Miss(f"no {key} in {path}")
    return metrics[key]


def read_corners(path):
    slack = {}
    routed = None
    for line in read_text(path).splitlines():
        match = re.fullmatch(r"corner (\S+)\s+setup\s+(\S+)\s+hold\s+(\S+)", line.strip())
        if match:
            slack[match.group(1)] = (float(match.group(2)), float(match.group(3)))
            continue
        match = re.fullmatch(r"routed (\d)", line.strip())
        if match:
            routed = match.group(1) == "1"
            continue
        raise Miss(f"unparsed line in {path}: {line!r}")
    for corner in CORNERS:
        if corner not in slack:
            raise Miss(f"no corner {corner} in {path}")
    if routed is None:
        raise Miss(f"no routing state in {path}")
    return slack, routed


def summarize(folder):
    layout = folder.name
    misses = []
    lines = [f"layout {layout}"]

    synth = read_status(folder / "synth" / "status")
    if synth != "0":
        raise Miss(f"synthesis exit {synth}")

    flow = read_status(folder / "flow" / "status")
    run_time = read_status(folder / "flow" / "run_time")
    lines.append(f"  layout run        exit {flow}, {run_time} s")
    if flow != "0":
        misses.append(f"layout run exit {flow}")

    base = f"{PLATFORM}/{layout}/base"
    final_path = folder / "flow" / "logs" / base / "6_report.json"
    route_path = folder / "flow" / "logs" / base / "5_2_route.json"
    corner_path = folder / "flow" / "reports" / base / "spk_corners.rpt"

    final = read_metrics(final_path)
    route = read_metrics(route_path)
    count = metric(final, "finish__design__instance__count", final_path)
    fill = metric(final, "finish__design__instance__count__class:fill_cell", final_path)
    tap = metric(final, "finish__design__instance__count__class:tap_cell", final_path)
    macros = metric(final, "finish__design__instance__count__macros", final_path)
    repair = metric(final, "finish__design__instance__count__class:timing_repair_buffer", final_path)
    area = metric(final, "finish__design__instance__area", final_path)
    utilization = metric(final, "finish__design__instance__utilization", final_path)
    core = metric(final, "finish__design__core__area", final_path)
    drc = metric(route, "detailedroute__route__drc_errors", route_path)
    slack, routed = read_corners(corner_path)

    # Fill and tap cells are left out of the cell count
    cells = count - fill - tap - macros
    lines.append(f"  cells             {cells} and {macros} macros ({repair} repair buffers)")
    lines.append(f"  area              {area:.0f} um2 in a core of {core:.0f} um2")
    lines.append(f"  utilisation       {100 * utilization:.1f} %")
    lines.append(f"  routed            {'yes' if routed else 'no'}")
    lines.append(f"  DRC violations    {drc}")
    for corner in CORNERS:
        setup, hold = slack[corner]
        lines.append(f"  {corner} slack (ps)     setup {setup:9.1f}   hold {hold:9.1f}")
        if setup < 0:
            misses.append(f"negative setup slack at {corner}")
        if hold < 0:
            misses.append(f"negative hold slack at {corner}")
    if not routed:
        misses.append("unrouted nets")
    if drc != 0:
        misses.append(f"{drc} DRC violations")

    # RTL to synthesis, then synthesis to layout
    for step in ("synth", "route"):
        status = read_status(folder / "eq" / step / "status")
        time_path = folder / "eq" / step / "run_time"
        run_time = f", {read_status(time_path)} s" if time_path.is_file() else ""
        lines.append(f"  equivalence {step:<6}exit {status}{run_time}")
    equivalence = read_status(folder / "eq" / "status")
    lines.append(f"  equivalence       exit {equivalence}")
    if equivalence != "0":
        misses.append(f"equivalence check exit {equivalence}")

    return lines, misses


def synth_summary(folder):
    lines = [f"synthesis {folder.name}"]
    misses = []
    synth = read_status(folder / "synth" / "status")
    lines.append(f"  synthesis         exit {synth}")
    if synth != "0":
        misses.append(f"synthesis exit {synth}")
        return lines, misses
    cells = None
    for line in read_text(folder / "synth" / "results.rpt").splitlines():
        if line.startswith("cells "):
            cells = line.split()[1]
    if cells is None:
        raise Miss(f"no cell count in {folder / 'synth' / 'results.rpt'}")
    lines.append(f"  cells             {cells}")
    status = read_status(folder / "eq" / "synth" / "status")
    lines.append(f"  equivalence synth exit {status}")
    if status != "0":
        misses.append(f"equivalence check exit {status}")
    return lines, misses


def gate_summary(path):
    name = path.name.removesuffix(".status")
    try:
        status = read_status(path)
    except Miss as error:
        return f"gate {name:<22} FAIL: {error}", True
    if status != "0":
        return f"gate {name:<22} FAIL: exit {status}", True
    return f"gate {name:<22} pass", False


def main(arguments):
    gates = []
    folders = []
    synths = []
    while arguments:
        word = arguments.pop(0)
        if word == "--gate":
            gates.append(Path(arguments.pop(0)))
        elif word == "--synth":
            synths.append(Path(arguments.pop(0)))
        else:
            folders.append(word)

    failed = False
    for name in folders:
        folder = Path(name)
        try:
            lines, misses = summarize(folder)
        except Miss as error:
            lines, misses = [f"layout {folder.name}"], [str(error)]
        print("\n".join(lines))
        print("  result            " + ("pass" if not misses else "FAIL: " + "; ".join(misses)))
        failed = failed or bool(misses)
    for folder in synths:
        try:
            lines, misses = synth_summary(folder)
        except Miss as error:
            lines, misses = [f"synthesis {folder.name}"], [str(error)]
        print("\n".join(lines))
        print("  result            " + ("pass" if not misses else "FAIL: " + "; ".join(misses)))
        failed = failed or bool(misses)
    for path in gates:
        line, miss = gate_summary(path)
        print(line)
        failed = failed or miss
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
