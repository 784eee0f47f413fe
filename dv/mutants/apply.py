#!/usr/bin/env python3
# ============================================================================
# apply.py : apply one mutant row to a copied RTL file
# ============================================================================
"""The old text is found nearest its recorded line; exit 1 when it is gone."""
import sys

path, line, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
with open(path) as handle:
    lines = handle.read().split("\n")
hits = [index for index, text in enumerate(lines) if text.strip() == old]
if not hits:
    sys.exit(1)
index = min(hits, key=lambda hit: abs(hit + 1 - line))
indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
lines[index] = indent + new
with open(path, "w") as handle:
    handle.write("\n".join(lines))
