#!/usr/bin/env python3
"""Block netlist with units taken from their own synthesis runs.

The block's netlist keeps its units apart as modules with the ports of their
source. Each module defined in a unit netlist replaces the module of the same
name in the block's netlist, which must declare exactly the same ports.
"""

import re
import sys
from pathlib import Path

MODULE = re.compile(r"^module\s+([\w$\\.]+)\s*\(.*?^endmodule\s*$", re.M | re.S)
PORT = re.compile(r"^\s*(input|output|inout)\b\s*(\[[^\]]*\])?\s*([^;]+);", re.M)


def modules(text, path):
    found = {}
    for match in MODULE.finditer(text):
        name = match.group(1)
        if name in found:
            raise SystemExit(f"netlist_join: {path} defines {name} twice")
        found[name] = match
    if not found:
        raise SystemExit(f"netlist_join: {path} defines no module")
    return found


def ports(body):
    declared = set()
    for direction, width, names in PORT.findall(body):
        for name in names.split(","):
            declared.add((direction, width or "", name.strip()))
    return declared


def main():
    if len(sys.argv) < 4:
        print("usage: netlist_join.py BLOCK_NETLIST OUT_NETLIST UNIT_NETLIST...", file=sys.stderr)
        return 2
    block_path = Path(sys.argv[1])
    out_path = Path(sys.argv[2])
    text = block_path.read_text()
    block_modules = modules(text, block_path)

    # Collect the replacements, checking that each keeps the block's ports
    replacements = {}
    for unit_path in map(Path, sys.argv[3:]):
        unit_text = unit_path.read_text()
        for name, match in modules(unit_text, unit_path).items():
            if name not in block_modules:
                raise SystemExit(f"netlist_join: {block_path} has no module {name}")
            if name in replacements:
                raise SystemExit(f"netlist_join: {name} is given twice")
            old_ports = ports(block_modules[name].group(0))
            new_ports = ports(match.group(0))
            if old_ports != new_ports:
                differ = sorted(old_ports ^ new_ports)[:5]
                raise SystemExit(f"netlist_join: the ports of {name} in {unit_path} differ: {differ}")
            replacements[name] = match.group(0)
            print(f"netlist_join: {name} from {unit_path}, {len(new_ports)} ports")

    # Write the block with the replaced modules in place
    pieces = []
    last = 0
    for name, match in block_modules.items():
        if name in replacements:
            pieces.append(text[last:match.start()])
            pieces.append(replacements[name])
            last = match.end()
    pieces.append(text[last:])
    out_path.parent.mkdir(parents=True, exist_ok=True)
    out_path.write_text("".join(pieces))
    print(f"netlist_join: {out_path} with {len(replacements)} of {len(block_modules)} modules replaced")
    return 0


if __name__ == "__main__":
    sys.exit(main())
