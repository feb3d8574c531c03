#!/usr/bin/env python3
"""Draw mutant lines for the Lindy-LLC RTL.

Lines are drawn with shuf from each unit's candidate lines, half from control
logic and half from the rest, and each line's fault comes from a fixed list of
operators. New rows are appended to the table (dv/mutants/mutants.tsv for the
cache, dv/mutants/dmc_mutants.tsv for the DRAM controller); rows already there
are never changed by a later draw.
"""

import argparse
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
HEADER = "id\tunit\tfile\tline\tclass\told\tnew\ttest\n"

# Fixed operator list, tried in this order on a drawn line
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    ("<=", "<"),
    (">=", ">"),
    (" < ", " <= "),
    (" > ", " >= "),
    ("+ 1'b1", "- 1'b1"),
    ("- 1'b1", "+ 1'b1"),
    ("1'b1;", "1'b0;"),
    ("1'b0;", "1'b1;"),
    (" & ", " | "),
    (" | ", " & "),
    (" ^ ", " & "),
    ("(!", "("),
    ("~", ""),
]

CONTROL_WORDS = re.compile(
    r"\b(if|else|case)\b|valid|ready|state|enable|_en\b|issue|commit|rewind|reject|"
    r"credit|count|ptr|full|empty|grant|gnt|req\b|alloc|retire|pin|busy|done"
)
SKIP = re.compile(r"^\s*(//|module|endmodule|import|input|output|parameter|localparam|typedef|`)")


def candidates(path):
    """Lines of a file that one operator of the list can change."""
    out = []
    for number, text in enumerate(path.read_text().splitlines(), 1):
        if SKIP.match(text) or "rst_n" in text:
            continue
        if mutate(text) is None:
            continue
        code = text.split("//", 1)[0]
        kind = "control" if CONTROL_WORDS.search(code) else "data"
        out.append((number, kind, text))
    return out


def mutate(text):
    code, sep, comment = text.partition("//")
    for old, new in OPERATORS:
        if old == "<=" and not re.search(r"\(.*<=.*\)", code):
            continue
        if old in code:
            return code.replace(old, new, 1) + sep + comment
    return None


def shuf(lines, count, seed):
    proc = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source=/dev/zero"] if seed is None else
        ["bash", "-c", f"shuf -n {count} --random-source=<(yes {seed})"],
        input="\n".join(lines) + "\n",
        capture_output=True,
        text=True,
        check=True,
    )
    return [l for l in proc.stdout.splitlines() if l]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--unit", action="append", required=True,
                        help="NAME:COUNT:TEST:FILE[,FILE...]")
    parser.add_argument("--seed", default="lindy")
    parser.add_argument("--table", default=str(TABLE))
    parser.add_argument("--prefix", default="m", help="letter that starts each row's id")
    args = parser.parse_args()

    table = Path(args.table)
    rows = table.read_text().splitlines(keepends=True) if table.exists() else [HEADER]
    next_id = 1 + max((int(r.split("\t")[0][1:]) for r in rows[1:]), default=0)
    taken = {(r.split("\t")[2], r.split("\t")[5]) for r in rows[1:]}
    for spec in args.unit:
        name, count, test, files = spec.split(":")
        count = int(count)
        pool = {"control": [], "data": []}
        for file in files.split(","):
            for number, kind, text in candidates(ROOT / file):
                if (file, text) not in taken:
                    pool[kind].append(f"{file}\t{number}\t{kind}\t{text}")
        want_control = (count + 1) // 2
        drawn = shuf(pool["control"], want_control, args.seed + name)
        drawn += shuf(pool["data"], count - len(drawn), args.seed + name)
        for entry in drawn:
            file, number, kind, text = entry.split("\t", 3)
            new = mutate(text)
            if new is None or new == text:
                continue
            rows.append(f"{args.prefix}{next_id:02d}\t{name}\t{file}\t{number}\t{kind}\t{text.strip()}\t"
                        f"{new.strip()}\t{test}\n")
            next_id += 1
    table.write_text("".join(rows))
    print(f"{len(rows) - 1} rows in {table.resolve().relative_to(ROOT)}")


if __name__ == "__main__":
    sys.exit(main())
