#!/usr/bin/env python3
"""Draws one-line RTL mutants and appends them to the mutant table.

Lines are drawn with shuf from the lines of each unit's RTL that hold one of
the fixed operators below; half are control lines (conditions, handshakes,
state) and half datapath lines. Rows already in the table are never redrawn.
"""
import argparse
import csv
import re
import subprocess
import sys
import tempfile

# Fixed operator list: (name, pattern, replacement)
OPERATORS = [
    ("eq-to-ne", r"==", "!="),
    ("ne-to-eq", r"!=", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("gt-to-ge", r" > ", " >= "),
    ("lt-to-le", r" < ", " <= "),
    ("plus-to-minus", r" \+ ", " - "),
    ("bitand-to-bitor", r" & ", " | "),
    ("bitor-to-bitand", r" \| ", " & "),
    ("drop-not", r"!(?!=)", ""),
]

CONTROL = re.compile(r"\bif\b|\bcase\b|valid|ready|state|grant|_en\b|drain|hold|full|empty|pending|busy|done")
SKIP = re.compile(r"^\s*(//|`|module|input|output|parameter|localparam|wire|reg|integer|genvar|\*)|\bfor \(|rst_n")


def candidates(path):
    rows = []
    with open(path) as handle:
        for number, text in enumerate(handle, start=1):
            if SKIP.search(text) or "assert" in text or "$" in text:
                continue
            code = text.split("//")[0]
            for name, pattern, _ in OPERATORS:
                if re.search(pattern, code):
                    kind = "control" if CONTROL.search(code) else "data"
                    rows.append((path, number, name, kind))
                    break
    return rows


def shuf(items, count, seed):
    if not items or count <= 0:
        return []
    text = "\n".join(str(i) for i in range(len(items))) + "\n"
    source = subprocess.run(["bash", "-c", f"yes {seed} | head -c 65536"],
                            capture_output=True, check=True).stdout
    with tempfile.NamedTemporaryFile() as handle:
        handle.write(source)
        handle.flush()
        picked = subprocess.run(["shuf", "-n", str(count), f"--random-source={handle.name}"],
                                input=text.encode(), capture_output=True, check=True).stdout.decode().split()
    return [items[int(i)] for i in picked]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", required=True)
    parser.add_argument("--seed", required=True)
    parser.add_argument("--unit", action="append", required=True,
                        help="UNIT:COUNT:TEST:FILE[,FILE...], COUNT either N (half data, "
                             "rounded down) or C+D (control and data lines)")
    args = parser.parse_args()

    with open(args.table) as handle:
        existing = list(csv.reader(handle, delimiter="\t"))
    header, rows = existing[0], existing[1:]
    taken = {(r[2], r[3]) for r in rows}
    next_id = max([int(r[0][1:]) for r in rows] + [0]) + 1

    added = []
    for spec in args.unit:
        unit, count, test, files = spec.split(":")
        pool = []
        for path in files.split(","):
            pool += [c for c in candidates(path) if (c[0], str(c[1])) not in taken]
        control = [c for c in pool if c[3] == "control"]
        data = [c for c in pool if c[3] == "data"]
        if "+" in count:
            control_count, data_count = (int(n) for n in count.split("+"))
        else:
            data_count = int(count) // 2
            control_count = int(count) - data_count
        picks = (shuf(control, control_count, args.seed + unit + "c") +
                 shuf(data, data_count, args.seed + unit + "d"))
        for path, number, name, kind in picks:
            with open(path) as handle:
                line = handle.readlines()[number - 1].rstrip("\n")
            pattern, replacement = next((p, r) for n, p, r in OPERATORS if n == name)
            mutated = re.sub(pattern, replacement, line, count=1)
            added.append([f"M{next_id:02d}", unit, path, str(number), kind, name, line.strip(), mutated.strip(), test])
            next_id += 1

    with open(args.table, "a") as handle:
        writer = csv.writer(handle, delimiter="\t", lineterminator="\n")
        writer.writerows(added)
    print(f"added {len(added)} rows")


if __name__ == "__main__":
    sys.exit(main())
