#!/usr/bin/env python3
# Reduced copy of the shared package for a proof
"""Write a copy of lnd_pkg.sv with some block figures and widths set smaller.

Usage: reduce_pkg.py IN OUT NAME=VALUE ...

Every NAME must be a `localparam int` of the package and appear exactly once,
so that a renamed figure stops the proof instead of leaving it full size.
"""

import re
import sys


def main():
    if len(sys.argv) < 4:
        sys.exit(__doc__)
    src, dst = sys.argv[1], sys.argv[2]
    with open(src, encoding="utf-8") as handle:
        text = handle.read()
    for item in sys.argv[3:]:
        name, value = item.split("=", 1)
        pattern = re.compile(r"(localparam int " + re.escape(name) + r" = )[^;]+;")
        text, count = pattern.subn(lambda m, v=value: m.group(1) + v + ";", text)
        if count != 1:
            sys.exit(f"reduce_pkg: {name} found {count} times in {src}")
        print(f"reduce_pkg: {name} = {value}")
    with open(dst, "w", encoding="utf-8") as handle:
        handle.write(text)


if __name__ == "__main__":
    main()
