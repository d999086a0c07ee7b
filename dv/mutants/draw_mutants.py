#!/usr/bin/env python3
"""Draw one-line RTL faults for the mutant table

Candidate lines of each unit's RTL are shuffled with shuf under a fixed random
source, and each drawn line gets the first operator of the fixed list that
applies to it. Rows are appended to the table; existing rows are never changed.
"""

import argparse
import csv
import hashlib
import os
import re
import subprocess
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))
import run_tests  # noqa: E402
from run_mutants import TEST_LISTS  # noqa: E402

# Fixed operator list: name, pattern, replacement
OPERATORS = [
    ("eq-to-ne", r"==", "!="),
    ("ne-to-eq", r"!=", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("lt-to-le", r"(?<![<=])<(?![<=])", "<="),
    ("ge-to-gt", r">=", ">"),
    ("plus-to-minus", r"(?<=\S) \+ (?=\S)", " - "),
    ("minus-to-plus", r"(?<=\S) - (?=\S)", " + "),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("drop-not", r"!(?!=)", ""),
    ("drop-invert", r"~(?=[\w(])", ""),
    ("bitand-to-bitor", r"(?<![&|])&(?![&|])", "|"),
    ("bitor-to-bitand", r"(?<![&|])\|(?![&|])", "&"),
]

CONTROL_WORDS = re.compile(r"\b(if|case|state|valid|ready|busy|full|empty|grant|stop|clear|done|pop|push|last|_en)\b|valid|ready|state")
WIRE_ASSIGN = re.compile(r"^(\s*wire\b[^=;]*=)(?!=)(.*)$")
SKIP = re.compile(r"^\s*(//|`|module|endmodule|input|output|wire|reg|localparam|parameter|integer|genvar|\)|\(|begin|end\b|else\b|default|assign\s+\w+\s*=\s*\w+;$)")


def candidates(path, wire_assigns=False):
    rows = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            text = line.rstrip("\n")
            if not text.strip():
                continue
            # A wire declared with its value is mutated on the right-hand side only
            head, body = "", text
            if SKIP.match(text):
                declared = WIRE_ASSIGN.match(text) if wire_assigns else None
                if not declared:
                    continue
                head, body = declared.groups()
            for name, pattern, replacement in OPERATORS:
                if re.search(pattern, body):
                    new = head + re.sub(pattern, replacement, body, count=1)
                    if new != text:
                        kind = "control" if CONTROL_WORDS.search(text) else "data"
                        rows.append((number, text, new, name, kind))
                        break
    return rows


def shuffled(items, seed):
    source = "/tmp/rnv_mutant_seed_%s" % seed
    with open(source, "wb") as handle:
        handle.write(hashlib.sha256(str(seed).encode()).digest() * 4096)
    text = "\n".join(str(index) for index in range(len(items))) + "\n"
    done = subprocess.run(["shuf", "--random-source=" + source], input=text,
                          stdout=subprocess.PIPE, text=True, check=True)
    return [items[int(word)] for word in done.stdout.split()]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.csv")
    parser.add_argument("--units", default="dv/mutants/units.txt")
    parser.add_argument("--seed", default="1")
    parser.add_argument("--only", default="", help="draw for these units only, comma separated")
    parser.add_argument("--again", type=int, default=0,
                        help="draw this many more rows for units already drawn, with --seed other than 1")
    parser.add_argument("--files", default="",
                        help="draw from these files of the units only, comma separated")
    parser.add_argument("--match", default="",
                        help="draw only lines whose text matches this regular expression")
    parser.add_argument("--wire-assigns", action="store_true",
                        help="also draw wires declared with their value (draws from seed 3 on)")
    parser.add_argument("--balance", action="store_true",
                        help="alternate control and data lines over the whole draw rather than within "
                             "each unit, so that units of three rows still give half of each (draws from seed 5 on)")
    args = parser.parse_args()

    units = []
    with open(args.units) as handle:
        for line in handle:
            words = line.split("#", 1)[0].split()
            if words:
                units.append((words[0], int(words[1]), words[2], words[3:]))

    # Check that every unit's test is a row of a test list
    tests = {row["name"] for row in run_tests.read_rows(TEST_LISTS)}
    unknown = sorted({unit[2] for unit in units if unit[2] not in tests})
    if unknown:
        sys.exit(f"draw_mutants: no test list has {', '.join(unknown)}")

    existing = []
    if os.path.exists(args.table):
        with open(args.table) as handle:
            existing = list(csv.DictReader(handle))
    taken = {(row["file"], row["line"]) for row in existing}
    drawn_units = {row["unit"] for row in existing}
    wanted = set(args.only.split(",")) if args.only else None
    if args.again:
        units = [(unit[0], args.again) + unit[2:] for unit in units]
    else:
        units = [unit for unit in units if unit[0] not in drawn_units]
    units = [unit for unit in units if wanted is None or unit[0] in wanted]
    if args.files:
        chosen = set(args.files.split(","))
        units = [unit[:3] + ([path for path in unit[3] if path in chosen],) for unit in units]
    next_id = max([int(row["id"][1:]) for row in existing] + [0]) + 1

    new_rows = []
    for unit, count, test, files in units:
        pool = []
        for path in files:
            pool += [(path,) + row for row in candidates(path, args.wire_assigns)]
        pool = [row for row in pool if (row[0], str(row[1])) not in taken]
        if args.match:
            pool = [row for row in pool if re.search(args.match, row[2])]
        if not pool:
            continue
        order = shuffled(pool, f"{args.seed}-{unit}")
        controls = [row for row in order if row[5] == "control"]
        datas = [row for row in order if row[5] == "data"]
        picks = []
        start = len(new_rows) if args.balance else 0
        while len(picks) < count and (controls or datas):
            source = controls if ((start + len(picks)) % 2 == 0 and controls) or not datas else datas
            picks.append(source.pop(0))
        for path, number, old, new, operator, kind in picks:
            new_rows.append({
                "id": f"M{next_id:02d}",
                "unit": unit,
                "file": path,
                "line": str(number),
                "kind": kind,
                "operator": operator,
                "old": old.strip(),
                "new": new.strip(),
                "test": test,
            })
            next_id += 1

    fields = ["id", "unit", "file", "line", "kind", "operator", "old", "new", "test"]
    with open(args.table, "w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=fields)
        writer.writeheader()
        writer.writerows(existing + new_rows)
    print(f"draw_mutants: {len(new_rows)} rows added, {len(existing) + len(new_rows)} in the table")
    return 0


if __name__ == "__main__":
    sys.exit(main())
