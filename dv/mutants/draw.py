#!/usr/bin/env python3
"""Draw one-line RTL faults across the units and append them to the mutant table.

Lines are drawn with shuf from a fixed random source, half from control logic and half from the data
path. Each drawn line gets the first operator of OPERATORS that applies to it. Rows already in the table
are kept, so a later draw only adds rows.
"""

import argparse
import csv
import hashlib
import os
import re
import subprocess

UNITS = ["port_rx", "fdb", "psfp", "ibuf", "sched", "xbar", "obuf", "tsel", "port_tx", "time", "csr"]

# fixed list of operators: name, pattern, replacement
OPERATORS = [
    ("eq-to-ne", r"==", "!="),
    ("ne-to-eq", r"!=", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("true-to-false", r"1'b1", "1'b0"),
    ("false-to-true", r"1'b0", "1'b1"),
    ("ge-to-gt", r" >= ", " > "),
    ("gt-to-ge", r" > ", " >= "),
    ("add-to-sub", r" \+ ", " - "),
    ("sub-to-add", r" - ", " + "),
    ("drop-not", r"!(?!=)", ""),
    ("bitand-to-bitor", r"(?<![&])&(?![&])", "|"),
    ("next-to-reg", r"<= (\w+)_next\b", r"<= \1_reg"),
]

CONTROL_WORDS = re.compile(r"\b(if|case)\b|valid|ready|state|grant|full|empty|_en\b|enable|lock|done|req\b")


def candidates(root):
    lines = []
    for unit in UNITS:
        folder = os.path.join(root, "rtl", unit)
        if not os.path.isdir(folder):
            continue
        for name in sorted(os.listdir(folder)):
            if not name.endswith(".v"):
                continue
            path = os.path.join("rtl", unit, name)
            with open(os.path.join(root, path)) as handle:
                for number, text in enumerate(handle, start=1):
                    body = text.split("//")[0]
                    if not body.strip() or body.strip().startswith(("`", "input", "output", "localparam", "parameter", "wire", "reg")):
                        continue
                    for op_name, pattern, replacement in OPERATORS:
                        if re.search(pattern, body):
                            kind = "control" if CONTROL_WORDS.search(body) else "data"
                            lines.append((unit, path, number, kind))
                            break
    return lines


def apply_operator(text):
    code, sep, comment = text.partition("//")
    for op_name, pattern, replacement in OPERATORS:
        if re.search(pattern, code):
            return op_name, re.sub(pattern, replacement, code, count=1) + sep + comment
    return None, text


def random_source(seed, path):
    block = b""
    counter = 0
    while len(block) < 65536:
        block += hashlib.sha256(("%s %d" % (seed, counter)).encode()).digest()
        counter += 1
    os.makedirs(os.path.dirname(path), exist_ok=True)
    with open(path, "wb") as handle:
        handle.write(block)


def shuf(items, seed_file):
    data = "\n".join(items) + "\n"
    out = subprocess.run(["shuf", "--random-source=" + seed_file], input=data, capture_output=True, text=True, check=True)
    return [line for line in out.stdout.splitlines() if line]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--root", default=".")
    parser.add_argument("--table", default="dv/mutants/table.csv")
    parser.add_argument("--seed", default="alkanet-tsn mutants")
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--units", default=",".join(UNITS))
    parser.add_argument("--kind", choices=["control", "data"], help="draw only lines of this kind")
    opts = parser.parse_args()

    rows = []
    if os.path.exists(opts.table):
        with open(opts.table) as handle:
            rows = list(csv.DictReader(handle))
    taken = {(row["file"], row["line"]) for row in rows}
    wanted_units = set(opts.units.split(","))

    pool = [c for c in candidates(opts.root) if c[0] in wanted_units and (c[1], str(c[2])) not in taken]
    keys = ["%s:%d:%s" % (path, number, kind) for unit, path, number, kind in pool]
    seed_file = os.path.join("build", "mutants", "random_source")
    random_source(opts.seed, seed_file)
    drawn = shuf(keys, seed_file)
    per_kind = {"control": opts.count // 2, "data": opts.count - opts.count // 2}
    if opts.kind:
        per_kind = {"control": 0, "data": 0}
        per_kind[opts.kind] = opts.count
    next_id = max([int(row["id"][1:]) for row in rows] + [0]) + 1
    for key in drawn:
        path, number, kind = key.rsplit(":", 2)
        if per_kind[kind] == 0:
            continue
        with open(os.path.join(opts.root, path)) as handle:
            text = handle.read().splitlines()[int(number) - 1]
        op_name, new_text = apply_operator(text)
        if op_name is None or new_text == text:
            continue
        per_kind[kind] -= 1
        rows.append({
            "id": "M%02d" % next_id,
            "file": path,
            "line": number,
            "kind": kind,
            "operator": op_name,
            "old": text.strip(),
            "new": new_text.strip(),
            "test": "",
            "status": "not run",
        })
        next_id += 1
        if not any(per_kind.values()):
            break

    with open(opts.table, "w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=["id", "file", "line", "kind", "operator", "old", "new", "test", "status", "reason"], restval="", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)
    print("%d rows in %s" % (len(rows), opts.table))


if __name__ == "__main__":
    main()
