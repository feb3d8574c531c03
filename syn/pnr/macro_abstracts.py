#!/usr/bin/env python3
"""Copies of the ASAP7 RAM abstracts with the supply rails kept clear of the signal pins.

Usage: macro_abstracts.py PLATFORM_LEF_DIR OUT_DIR

Prints the path of each abstract it writes, one a line, for ADDITIONAL_LEFS.
"""

import re
import sys
from pathlib import Path

# Gap between a rail end and the macro edge: a 24 nm pin at the edge and the 72 nm that M4
# needs beside metal wider than 25 nm, as the 32x46 and 64x64 register files already have
RAIL_INSET = 0.096

PATTERNS = ("fakeram7_*.lef", "fakeregfile_*.lef")


def trim(text, name):
    size = re.search(r"^\s*SIZE\s+([\d.]+)\s+BY\s+([\d.]+)\s*;", text, re.M)
    if not size:
        raise SystemExit(f"macro_abstracts: no SIZE in {name}")
    width = float(size.group(1))
    moved = 0

    # Pull each supply rail's ends in from both side edges
    def supply_pin(match):
        nonlocal moved
        body = match.group(0)
        if not re.search(r"USE\s+(POWER|GROUND)\s*;", body):
            return body

        def rect(rect_match):
            nonlocal moved
            x1, y1, x2, y2 = (float(v) for v in rect_match.group(1).split())
            left = max(x1, RAIL_INSET) if x1 < RAIL_INSET else x1
            right = min(x2, width - RAIL_INSET) if x2 > width - RAIL_INSET else x2
            if (left, right) == (x1, x2):
                return rect_match.group(0)
            if right <= left:
                raise SystemExit(f"macro_abstracts: rail too short to trim in {name}")
            moved += 1
            return f"RECT {left:.3f} {y1:.3f} {right:.3f} {y2:.3f} ;"

        return re.sub(r"RECT\s+([-\d.\s]+?)\s*;", rect, body)

    text = re.sub(r"^\s*PIN\s+(\S+)\s*$.*?^\s*END\s+\1\s*$", supply_pin, text, flags=re.M | re.S)
    return text, moved


def main():
    if len(sys.argv) != 3:
        raise SystemExit("usage: macro_abstracts.py PLATFORM_LEF_DIR OUT_DIR")
    source = Path(sys.argv[1])
    out = Path(sys.argv[2])
    out.mkdir(parents=True, exist_ok=True)

    # Write every abstract, trimmed where its rails come nearer
    paths = sorted(p for pattern in PATTERNS for p in source.glob(pattern))
    if not paths:
        raise SystemExit(f"macro_abstracts: no RAM abstracts in {source}")
    for path in paths:
        text, _ = trim(path.read_text(), path.name)
        target = out / path.name
        if not target.is_file() or target.read_text() != text:
            target.write_text(text)
        print(target)


if __name__ == "__main__":
    main()
