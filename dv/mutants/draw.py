#!/usr/bin/env python3
# ============================================================================
# draw.py : draw one-line RTL faults into the mutant table
# ============================================================================
"""Draws candidate lines with shuf and writes rows to mutants.tsv.

Rows already in the table are kept, so a later draw only adds rows.
"""
import argparse
import os
import re
import subprocess
import tempfile

UNITS = ["trv_tlrx", "trv_ord", "trv_dmaw", "trv_dmar", "trv_obreq", "trv_fc", "trv_ctn", "trv_regs"]

# Fixed operator list, tried in this order on each drawn line
OPERATORS = [
    ("eq-ne", r"(?<![=!<>])==(?!=)", "!="),
    ("ne-eq", r"!=(?!=)", "=="),
    ("and-or", r"&&", "||"),
    ("or-and", r"\|\|", "&&"),
    ("lt-le", r"(?<![<])<(?![<=])", "<="),
    ("ge-gt", r">=", ">"),
    ("plus-minus", r"\+ 1'b1", "- 1'b1"),
    ("one-zero", r"1'b1", "1'b0"),
    ("zero-one", r"1'b0", "1'b1"),
    ("drop-not", r"!(?!=)", ""),
    ("band-bor", r"(?<![&])&(?![&])", "|"),
]

CONTROL = re.compile(r"\b(if|else|case)\b|valid|ready|state|grant|pending|stall|flush|_en\b|full|empty")
GENERATE_LOOP = re.compile(r"\bfor\b.*\bbegin\s*:")
SKIP = re.compile(r"^\s*(//|`|input|output|wire|reg|localparam|parameter|module|endmodule|assign\s+\w+\s*=\s*\d)")


def unit_of(path):
    base = os.path.basename(path)
    for unit in sorted(UNITS, key=len, reverse=True):
        if base == unit + ".v" or base.startswith(unit + "_"):
            return unit
    return None


def candidates(rtl):
    rows = []
    for name in sorted(os.listdir(rtl)):
        path = os.path.join(rtl, name)
        if not name.endswith(".v") or unit_of(path) is None:
            continue
        with open(path) as handle:
            for number, text in enumerate(handle, 1):
                text = text.rstrip("\n")
                # Generate loops past their bound never build, so they are not drawn
                if SKIP.match(text) or "$" in text or GENERATE_LOOP.search(text):
                    continue
                code = text.split("//")[0]
                for op_name, pattern, replacement in OPERATORS:
                    if re.search(pattern, code):
                        new = re.sub(pattern, replacement, code, count=1)
                        new = new + text[len(code):]
                        kind = "control" if CONTROL.search(code) else "data"
                        rows.append((path, number, kind, op_name, text, new))
                        break
    return rows


def shuf(items, seed):
    source = subprocess.run(["bash", "-c", f"yes {seed} | head -c 100000"], capture_output=True).stdout
    with tempfile.NamedTemporaryFile() as handle:
        handle.write(source)
        handle.flush()
        text = "\n".join(items) + "\n"
        out = subprocess.run(["shuf", f"--random-source={handle.name}"], input=text.encode(), capture_output=True, check=True)
    return out.stdout.decode().split("\n")[:-1]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--rtl", default="rtl")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", default="torrevieja")
    parser.add_argument("--test", default="main_mix:1")
    parser.add_argument("--kind", choices=["control", "data"], help="draw rows of one class only")
    args = parser.parse_args()

    existing = []
    if os.path.exists(args.table):
        with open(args.table) as handle:
            existing = [line.rstrip("\n") for line in handle if line.strip() and not line.startswith("#")]
    taken = {tuple(row.split("\t")[2:4]) for row in existing}

    rows = candidates(args.rtl)
    keys = [f"{i}" for i in range(len(rows))]
    order = [int(k) for k in shuf(keys, args.seed)]
    want = {"control": args.count // 2, "data": args.count - args.count // 2}
    # A row that leaves the table is replaced by one of its own class, to keep the halves
    if args.kind:
        want = {"control": 0, "data": 0}
        want[args.kind] = args.count
    picked = []
    for index in order:
        path, number, kind, op_name, old, new = rows[index]
        if want[kind] == 0 or (path, str(number)) in taken:
            continue
        want[kind] -= 1
        picked.append(rows[index])
        if want["control"] == 0 and want["data"] == 0:
            break

    with open(args.table, "a") as handle:
        if not existing:
            handle.write("# Deliberate test bugs: one-line faults applied to a copy of the RTL, never to the product.\n")
            handle.write("# id\tunit\tfile\tline\tclass\toperator\told\tnew\ttest\n")
        start = max([int(row.split("\t")[0][1:]) for row in existing] + [0]) + 1
        for offset, (path, number, kind, op_name, old, new) in enumerate(picked):
            unit = unit_of(path)
            handle.write(f"M{start + offset:02d}\t{unit}\t{path}\t{number}\t{kind}\t{op_name}\t{old.strip()}\t{new.strip()}\t{args.test}\n")


if __name__ == "__main__":
    main()
