#!/usr/bin/env python3
# ============================================================================
# box_shims.py : RTL stand-ins for the black boxes of a netlist
# ============================================================================

import re
import sys

HEADER = re.compile(r"^// (\w+): (\w+) #\((.*)\)$")
MODULE = re.compile(r"^module (\w+)\((.*)\);$")
PARAMETER = re.compile(r"\.(\w+)\(32'sh([0-9a-fA-F]+)\)")


def read_boxes(path):
    sources = {}
    boxes = []
    current = None
    with open(path) as text:
        for line in text:
            line = line.rstrip("\n")
            match = HEADER.match(line)
            if match:
                parameters = [(name, int(value, 16)) for name, value in PARAMETER.findall(match.group(3))]
                sources[match.group(1)] = (match.group(2), parameters)
                continue
            match = MODULE.match(line)
            if match:
                ports = [port.strip() for port in match.group(2).split(",")]
                current = {"name": match.group(1), "ports": ports, "declarations": []}
                continue
            if current is not None and line.strip() == "endmodule":
                boxes.append(current)
                current = None
                continue
            if current is not None and line.strip():
                current["declarations"].append(line.strip())
    return sources, boxes


def shim(box, source):
    module, parameters = source
    lines = [f"module {box['name']} ("]
    lines.append(",\n".join(f"    {port}" for port in box["ports"]))
    lines.append(");")
    lines += [f"  {declaration}" for declaration in box["declarations"]]
    lines.append("")
    lines.append(f"  {module} #(")
    lines.append(",\n".join(f"      .{name}({value})" for name, value in parameters))
    lines.append("  ) u_box (")
    lines.append(",\n".join(f"      .{port}({port})" for port in box["ports"]))
    lines.append("  );")
    lines.append("")
    lines.append("endmodule")
    return "\n".join(lines)


def main(boxes_path, output_path, modules=None):
    sources, boxes = read_boxes(boxes_path)
    # Only the boxes of the named modules get a stand-in; the others keep
    # their netlists.
    if modules:
        boxes = [box for box in boxes if box["name"] in sources and sources[box["name"]][0] in modules]
    if not boxes:
        print(f"no black boxes in {boxes_path}", file=sys.stderr)
        return 1
    parts = []
    for box in boxes:
        if box["name"] not in sources:
            print(f"no parameters for {box['name']} in {boxes_path}", file=sys.stderr)
            return 1
        parts.append(shim(box, sources[box["name"]]))
    with open(output_path, "w") as output:
        output.write("// Written by syn/pnr/box_shims.py from " + boxes_path + "\n\n")
        output.write("\n\n".join(parts) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1], sys.argv[2], set(sys.argv[3:])))
