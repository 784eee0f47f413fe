#!/usr/bin/env python3
# ============================================================================
# coverage.py : merge test coverage and check it against the targets
# ============================================================================
import re
import subprocess
import sys
from pathlib import Path

LINE_TARGET = 90.0
BRANCH_TARGET = 90.0
RTL_PREFIX = "rtl/"
COVER_FILES = ("dv/checkers/trv_cov.sv",)
KNOWN_FILE = Path("dv/tests/known_failures.txt")
# verilator_coverage names its fields with one letter each
FIELD = re.compile(r"\x01([a-zA-Z]+)\x02([^\x01]*)")
RECORD = re.compile(r"^C '(.*)' (\d+)$")
SUMMARY = re.compile(r"^\s+(line|branch)\s*:\s*([\d.]+)%\s*\(\s*(\d+)/\s*(\d+)\)$")


def fail(message):
    print(f"coverage: {message}")
    sys.exit(1)


def run(args):
    result = subprocess.run(args, capture_output=True, text=True)
    if result.returncode != 0:
        fail(f"{' '.join(args[:2])} failed: {(result.stdout + result.stderr).strip()[:400]}")
    return result.stdout


def read_records(path):
    records = []
    for number, text in enumerate(path.read_text(errors="replace").splitlines(), 1):
        if number == 1 and text.startswith("# SystemC::Coverage"):
            continue
        match = RECORD.match(text)
        if not match:
            fail(f"{path} line {number} not understood: {text[:120]!r}")
        fields = dict(FIELD.findall("\x01" + match.group(1).lstrip("\x01")))
        if "f" not in fields or "l" not in fields or "page" not in fields:
            fail(f"{path} line {number} lacks a file, line or page field")
        records.append((fields, int(match.group(2))))
    if not records:
        fail(f"{path} holds no coverage point")
    return records


def key_text(fields):
    return "".join(f"\x01{name}\x02{value}" for name, value in fields.items())


# ----------------------------------------------------------------------------
# Exclusions, one a line: file, line number, text of the line, reason. A cover
# point is named in the text column, with - as its line number.
# ----------------------------------------------------------------------------
def read_exclusions(path):
    excluded = {}
    points = set()
    for number, text in enumerate(path.read_text().splitlines(), 1):
        if not text.strip() or text.startswith("#"):
            continue
        columns = text.split("\t")
        if len(columns) != 4 or not columns[3].strip():
            fail(f"{path} line {number} needs file, line, text and reason")
        source, line, wanted, _ = columns
        if source in COVER_FILES:
            points.add(wanted.strip())
            continue
        if not Path(source).is_file() or not line.isdigit():
            fail(f"{path} line {number}: no file {source} or no line number")
        lines = Path(source).read_text().splitlines()
        # The text is looked for nearest the recorded line, which moves with edits
        hits = [index + 1 for index, body in enumerate(lines) if body.strip() == wanted.strip()]
        if not hits:
            fail(f"{path} line {number}: text not found in {source}: {wanted.strip()}")
        found = min(hits, key=lambda hit: abs(hit - int(line)))
        excluded.setdefault(source, set()).add(found)
    return excluded, points


def summary(path):
    figures = {}
    for text in run(["verilator_coverage", str(path)]).splitlines():
        match = SUMMARY.match(text)
        if match:
            figures[match.group(1)] = (float(match.group(2)), int(match.group(3)), int(match.group(4)))
    if set(figures) != {"line", "branch"} or figures["line"][2] == 0 or figures["branch"][2] == 0:
        fail(f"verilator_coverage gave no line or branch figure for {path}")
    return figures


def main():
    if len(sys.argv) < 4:
        fail("usage: coverage.py BUILD EXCLUSIONS NAME:SEED...")
    build = Path(sys.argv[1])
    exclusions = Path(sys.argv[2])
    out = build / "coverage"
    out.mkdir(parents=True, exist_ok=True)

    # Every listed run must have left its data, except a run of the known
    # failures, which stops before its data is written. Each such run is named
    # in the report and its lines are not counted. Any other missing data
    # fails the check, and the figures are still given for the runs that
    # left theirs.
    known = set()
    if KNOWN_FILE.is_file():
        for line in KNOWN_FILE.read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                known.add(line.split()[0])
    data_files = []
    missing = []
    skipped = []
    for entry in sys.argv[3:]:
        name, seed = entry.split(":")[-2:]
        data = build / "tests" / f"{name}_{seed}.dat"
        if data.is_file() and data.stat().st_size > 0:
            data_files.append(str(data))
        elif f"{name}:{seed}" in known:
            skipped.append(f"{name} seed {seed}")
        else:
            missing.append(f"{name} seed {seed}")
    if not data_files:
        fail("no run left coverage data")

    merged = out / "merged.dat"
    run(["verilator_coverage", "--write", str(merged)] + data_files)
    records = read_records(merged)
    excluded, excluded_points = read_exclusions(exclusions)

    # Instances of one module are counted as one, as Verilator does for
    # modules without parameters, so a line is run when any instance runs it
    rtl = {}
    instances = []
    covers = {}
    dropped = 0
    for fields, count in records:
        source = fields["f"]
        if source.startswith(RTL_PREFIX):
            if int(fields["l"]) in excluded.get(source, ()):
                dropped += 1
                continue
            instances.append(f"C '{key_text(fields)}' {count}\n")
            fields["page"] = re.sub(r"__P\d+$", "", fields["page"])
            fields["h"] = "*"
            key = key_text(fields)
            rtl[key] = rtl.get(key, 0) + count
        elif source in COVER_FILES and fields.get("t") in ("user", "covergroup"):
            name = fields.get("h", "") if fields["page"].startswith("v_covergroup") else fields.get("o", "")
            covers[name] = covers.get(name, 0) + count
    if not rtl:
        fail(f"no point of {RTL_PREFIX} in the data")

    rtl_data = out / "rtl.dat"
    rtl_data.write_text("# SystemC::Coverage-3\n" +
                        "".join(f"C '{key}' {count}\n" for key, count in sorted(rtl.items())))

    instance_data = out / "rtl_instances.dat"
    instance_data.write_text("# SystemC::Coverage-3\n" + "".join(instances))

    # Figures from verilator_coverage itself
    figures = summary(rtl_data)
    by_instance = summary(instance_data)
    run(["verilator_coverage", "--annotate", str(out / "annotated"), "--annotate-points", str(rtl_data)])

    # Report
    failed = bool(missing)
    for run_name in missing:
        print(f"FAIL   {run_name} left no coverage data (crashed, failed or not run)")
    for run_name in skipped:
        print(f"SKIP   {run_name} left no coverage data, listed as a known failure")
    print(f"coverage: {len(data_files)} of {len(data_files) + len(missing) + len(skipped)} runs merged, "
          f"{len(skipped)} known failures skipped, {dropped} "
          f"points on {sum(len(lines) for lines in excluded.values())} excluded lines of rtl/")
    for kind, target in (("line", LINE_TARGET), ("branch", BRANCH_TARGET)):
        _, hit, total = figures[kind]
        percent = 100.0 * hit / total
        verdict = "PASS" if percent >= target else "FAIL"
        failed |= percent < target
        print(f"{verdict}   rtl/ {kind:6} coverage {percent:5.1f} % ({hit} of {total}), target {target:.0f} %")
    print("       per instance, for information: line {0[0]:.1f} % ({0[1]} of {0[2]}), "
          "branch {1[0]:.1f} % ({1[1]} of {1[2]})".format(by_instance["line"], by_instance["branch"]))
    if not covers:
        print("FAIL   no test plan cover point in the data")
        failed = True
    for name in sorted(covers):
        if name in excluded_points:
            verdict = "EXCL"
        elif covers[name] > 0:
            verdict = "HIT "
        else:
            verdict = "MISS"
            failed = True
        print(f"{verdict}   {name} ({covers[name]})")
    for name in sorted(excluded_points - set(covers)):
        print(f"FAIL   excluded cover point {name} is not in the data")
        failed = True
    print(f"coverage: annotated sources in {out / 'annotated'}")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
