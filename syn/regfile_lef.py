#!/usr/bin/env python3
"""Memory abstract for layout.

The platform's register-file abstracts start their M4 supply rails as little
as 0.024 um, and their M4 obstruction 0.076 um, from the column of signal
pins. Its one-port RAM abstracts start the rails at 0.048 um and the
obstruction over the pins themselves. Where the router lands a via on a pin,
it extends the M4 there to the layer's minimum area, up to 0.084 um from the
macro's edge, and that patch then lies closer than the 0.072 um that wide M4
needs, so the router leaves spacing faults beside the rails. The macros are
placeholders with no layout of their own, so this copy pulls the rails and
the obstruction back to CLEAR_X from the macro's left edge and keeps
everything else. CLEAR_X is the patch and that spacing, 0.156 um, rounded up
to the 0.024 um grid of the pins.
"""

import re
import sys
from pathlib import Path

CLEAR_X = 0.168
PIN_EDGE_X = 0.024


def main():
    if len(sys.argv) != 3:
        print("usage: regfile_lef.py PLATFORM_LEF OUT_LEF", file=sys.stderr)
        return 2
    source, target = Path(sys.argv[1]), Path(sys.argv[2])
    lines = source.read_text().splitlines(keepends=True)

    section = None
    layer = None
    rails = 0
    obstructions = 0
    rect = re.compile(r"^(\s*RECT\s+)([\d.]+)(\s+[\d.]+\s+[\d.]+\s+[\d.]+\s*;\s*)$")
    out = []
    for line in lines:
        words = line.split()
        if words[:1] == ["PIN"]:
            section = words[1]
        elif words[:1] == ["OBS"]:
            section = "OBS"
        elif words[:1] == ["END"] and len(words) == 2 and words[1] == section:
            section = None
        elif words[:1] == ["LAYER"]:
            layer = words[1]

        # Check that the signal pins stay in their column
        match = rect.match(line)
        if match and layer == "M4" and section not in (None, "VDD", "VSS", "OBS"):
            x_low = float(match.group(2))
            x_high = float(match.group(3).split()[1])
            if x_low != 0.0 or x_high > PIN_EDGE_X:
                print(f"regfile_lef: pin {section} is not in the left column: {line.strip()}",
                      file=sys.stderr)
                return 1

        # Move rails and the obstruction back from the pin column
        if match and layer == "M4" and section in ("VDD", "VSS"):
            if not PIN_EDGE_X < float(match.group(2)) <= CLEAR_X:
                print(f"regfile_lef: unexpected rail {line.strip()}", file=sys.stderr)
                return 1
            line = f"{match.group(1)}{CLEAR_X:.3f}{match.group(3)}"
            rails += 1
        elif match and layer == "M4" and section == "OBS":
            if not 0.0 <= float(match.group(2)) <= CLEAR_X:
                print(f"regfile_lef: unexpected obstruction {line.strip()}", file=sys.stderr)
                return 1
            line = f"{match.group(1)}{CLEAR_X:.3f}{match.group(3)}"
            obstructions += 1
        out.append(line)

    if rails == 0 or obstructions != 1:
        print(f"regfile_lef: found {rails} rails and {obstructions} obstructions on M4",
              file=sys.stderr)
        return 1
    target.parent.mkdir(parents=True, exist_ok=True)
    target.write_text("".join(out))
    print(f"regfile_lef: {target} with {rails} rails and the M4 obstruction from "
          f"{CLEAR_X} um")
    return 0


if __name__ == "__main__":
    sys.exit(main())
