#!/usr/bin/env python3
# ============================================================================
# hier_deps.py : make rule on the RTL files of a hierarchy
# ============================================================================
"""Write a make rule that makes a target depend on the RTL file of every
module in the elaborated hierarchy of a top, as Verilator elaborates it
with the given defines and parameters."""

import argparse
import json
import os
import subprocess
import sys
import tempfile


def hierarchy_files(top, defines, params, sources, include):
    with tempfile.TemporaryDirectory(prefix="hier_") as work:
        command = ["verilator", "--json-only", "--Mdir", work, "--top-module", top,
                   "-Wno-fatal", "-Wno-lint", "-Wno-style", "-I" + include]
        command += ["+define+" + name for name in defines]
        command += ["-G" + param for param in params]
        command += sources
        run = subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
        if run.returncode != 0:
            sys.stderr.write(run.stdout)
            raise SystemExit("hier_deps: elaboration of %s failed" % top)
        prefix = os.path.join(work, "V" + top)
        with open(prefix + ".tree.json") as tree_file:
            tree = json.load(tree_file)
        with open(prefix + ".tree.meta.json") as meta_file:
            files = json.load(meta_file)["files"]

    # Each module's location starts with the key of its file
    names = set()
    for module in tree.get("modulesp", []):
        key = module["loc"].split(",", 1)[0]
        names.add(files[key]["filename"])
    wanted = {os.path.abspath(path): path for path in sources}
    found = sorted(wanted[os.path.abspath(name)] for name in names if os.path.abspath(name) in wanted)
    if not found:
        raise SystemExit("hier_deps: no RTL file in the hierarchy of %s" % top)
    return found


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--top", required=True)
    parser.add_argument("--target", required=True, help="make target that depends on the files")
    parser.add_argument("--out", required=True)
    parser.add_argument("--include", default="rtl")
    parser.add_argument("--define", action="append", default=[])
    parser.add_argument("--param", action="append", default=[])
    parser.add_argument("sources", nargs="+")
    args = parser.parse_args()

    found = hierarchy_files(args.top, args.define, args.param, args.sources, args.include)

    # An empty rule for each file keeps make going when a file is removed
    lines = ["%s: \\" % args.target]
    lines += ["  %s \\" % path for path in found[:-1]]
    lines += ["  %s" % found[-1], ""]
    lines += ["%s:" % path for path in found]
    with open(args.out, "w") as sink:
        sink.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
