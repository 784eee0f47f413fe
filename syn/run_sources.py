#!/usr/bin/env python3
# ============================================================================
# run_sources.py : RTL files of a module and the modules below it
# ============================================================================

import re
import sys
from pathlib import Path

COMMENT = re.compile(r"//[^\n]*|/\*.*?\*/", re.S)
MODULE = re.compile(r"\bmodule\s+(\w+)")
INSTANCE = re.compile(r"^\s*(\w+)\s*(?:#\s*\(|\w+\s*\()", re.M)


def main():
    rtl = Path(sys.argv[1])
    files = {}
    texts = {}
    for path in sorted(rtl.glob("*.v")):
        text = COMMENT.sub("", path.read_text())
        for name in MODULE.findall(text):
            files[name] = path
            texts[name] = text

    # Walk the hierarchy from each named module
    wanted = []
    for top in sys.argv[2:]:
        if top not in files:
            sys.exit(f"run_sources: no module {top} in {rtl}")
        wanted.append(top)
    seen = set()
    while wanted:
        name = wanted.pop()
        if name in seen:
            continue
        seen.add(name)
        for child in INSTANCE.findall(texts[name]):
            if child in files and child != name:
                wanted.append(child)

    print(" ".join(sorted({str(files[name]) for name in seen})))


if __name__ == "__main__":
    main()
