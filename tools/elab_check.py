#!/usr/bin/env python3
# ============================================================================
# elab_check.py : refuse warnings of the structural lint log
# ============================================================================
"""Usage: elab_check.py LOG WAIVERS CODE...

Exits with 1 when the log is missing, unreadable or incomplete, when it holds
a warning with one of the codes that no waiver covers, or when a waiver
covers nothing in the log.
"""

import re
import sys
from pathlib import Path

WARNING = re.compile(r"^Warning: \[([A-Z]+-\d+)\] (.*)$")
PLACE = re.compile(r"^(\S+?):(\d+): ")
DONE = re.compile(r"^generated-by: gatesyn ")


def read_waivers(path):
    waivers = []
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        fields = line.split(None, 2)
        if len(fields) < 3:
            raise ValueError(f"{path}:{number}: waiver needs a code, a file and a reason")
        waivers.append((fields[0], fields[1], fields[2]))
    return waivers


def main():
    if len(sys.argv) < 4:
        print(__doc__.strip())
        return 1
    log_path, waiver_path, codes = sys.argv[1], sys.argv[2], set(sys.argv[3:])

    try:
        text = Path(log_path).read_text(errors="replace")
        waivers = read_waivers(waiver_path)
    except (OSError, ValueError) as error:
        print(f"elab check: {error}")
        return 1
    if not any(DONE.match(line) for line in text.splitlines()):
        print(f"elab check: {log_path}: no tool banner, the log is incomplete")
        return 1

    refused = []
    used = set()
    for line in text.splitlines():
        match = WARNING.match(line)
        if not match or match.group(1) not in codes:
            continue
        code, message = match.groups()
        place = PLACE.match(message)
        source = place.group(1) if place else None
        waiver = next((w for w in waivers if w[0] == code and w[1] == source), None)
        if waiver:
            used.add(waiver)
            print(f"waived ({waiver[2]}): {line}")
        else:
            refused.append(line)

    stale = [w for w in waivers if w not in used]
    for line in refused:
        print(f"refused: {line}")
    for code, source, _ in stale:
        print(f"elab check: waiver {code} {source} covers nothing, remove it")
    if refused or stale:
        return 1
    waived = sum(1 for line in text.splitlines() if line.startswith("Warning: [")
                 and WARNING.match(line).group(1) in codes)
    print(f"elab check: {log_path}: no refused warning, {waived} waived")
    return 0


if __name__ == "__main__":
    sys.exit(main())
