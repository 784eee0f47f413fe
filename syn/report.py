#!/usr/bin/env python3
# ============================================================================
# report.py : area per sub-module and block timing
# ============================================================================

import re
import sys
from pathlib import Path

SEQUENTIAL = re.compile(r"^(DFF|SDF|DHL|DLL|ASYNC_DFF|ICG)")
MACRO = re.compile(r"^fakeregfile")
DEPTH = 3
PORTS = 4
UNIT_INSTANCES = {"trv_tlrx": PORTS, "trv_fc": PORTS, "trv_ctn": PORTS, "trv_ord": 1,
                  "trv_dmaw": 1, "trv_dmar": 1, "trv_obreq": 1, "trv_regs": 1}

failures = []


def fail(where, message):
    failures.append(f"report: {where}: {message}")


# ----------------------------------------------------------------------------
# Statistics of one run
# ----------------------------------------------------------------------------

def read_stat(path):
    """Cells of each module as (count, area, type), the last table of a module wins."""
    modules = {}
    name = None
    in_cells = False
    for line in path.read_text().splitlines():
        title = re.match(r"^=== (.+) ===$", line)
        if title:
            name = title.group(1)
            if name != "design hierarchy":
                modules[name] = []
            continue
        if re.match(r"^\s+\d+\s+\S+\s+cells$", line):
            in_cells = name in modules
            continue
        cell = re.match(r"^\s+(\d+)\s+(\S+)\s+(\S+)$", line)
        if in_cells and cell:
            modules[name].append((int(cell.group(1)), cell.group(2), cell.group(3)))
        else:
            in_cells = False
    return modules


class Area:
    def __init__(self):
        self.cells = [0, 0, 0]
        self.area = [0.0, 0.0, 0.0]

    def add(self, other, copies=1):
        for kind in range(3):
            self.cells[kind] += copies * other.cells[kind]
            self.area[kind] += copies * other.area[kind]


def local_area(cells, modules):
    area = Area()
    children = []
    for count, cell_area, cell_type in cells:
        if cell_type in modules:
            children.append((cell_type, count))
            continue
        if cell_type in UNIT_INSTANCES or cell_type == "submodules":
            continue
        kind = 2 if MACRO.match(cell_type) else 0 if SEQUENTIAL.match(cell_type) else 1
        area.cells[kind] += count
        area.area[kind] += float(cell_area) if cell_area != "-" else 0.0
    return area, children


def total_area(name, modules, memo):
    if name not in memo:
        area, children = local_area(modules[name], modules)
        for child, count in children:
            area.add(total_area(child, modules, memo), count)
        memo[name] = area
    return memo[name]


def instance_path(module):
    return module.split("$", 1)[1].split(".", 1)[1] if "$" in module else ""


def mean_area(areas):
    mean = Area()
    for area in areas:
        mean.add(area)
    mean.cells = [round(cells / len(areas)) for cells in mean.cells]
    mean.area = [area / len(areas) for area in mean.area]
    return mean


def area_rows(unit, modules):
    """Sub-module rows to DEPTH. Copies of one sub-module in a generate loop
    share a row, which gives the mean of the copies."""
    memo = {}
    rows = []

    def walk(members, depth, label, copies, weight):
        rows.append((depth, label, copies, members[0].split("$")[0],
                     mean_area([total_area(member, modules, memo) for member in members]),
                     weight))
        locals_ = [local_area(modules[member], modules) for member in members]
        if depth >= DEPTH or not locals_[0][1]:
            return
        rows.append((depth + 1, "(own logic)", 1, "",
                     mean_area([own for own, children in locals_]), weight))
        groups = {}
        for member, (own, children) in zip(members, locals_):
            base = instance_path(member)
            for child, count in children:
                relative = instance_path(child)[len(base) + 1 if base else 0:]
                key = (re.sub(r"\[[0-9]+\]", "[*]", relative), child.split("$")[0])
                groups.setdefault(key, []).append((child, relative))
        for key in sorted(groups):
            group = groups[key]
            count = len(group) // len(members)
            label = key[0] if count > 1 else group[0][1]
            walk([child for child, relative in group], depth + 1, label, count, weight * count)

    walk([unit], 0, unit, 1, 1)
    return rows


def run_time(log):
    """Wall time in minutes and peak memory in GB from the flow's time line."""
    match = None
    if log.exists():
        match = re.search(r"Elapsed time: (?:(\d+):)?(\d+):([\d.]+)\[h:\]min:sec\..*"
                          r"Peak memory: (\d+)KB", log.read_text())
    if not match:
        return None
    hours, minutes, seconds, peak = match.groups()
    wall = int(hours or 0) * 60 + int(minutes) + float(seconds) / 60
    return wall, int(peak) / 1024 / 1024


# ----------------------------------------------------------------------------
# Area tables
# ----------------------------------------------------------------------------

def print_area(build, runs):
    print("Unit runs (cells and area in um2, WC library, macros included)")
    print(f"{'Run':<16} {'Cells':>8} {'Area':>10} {'FF cells':>9} {'FF area':>9} "
          f"{'Logic':>8} {'Logic area':>10} {'Macros':>6} {'Macro area':>10} "
          f"{'Minutes':>7} {'Peak GB':>7}")
    unit_stats = {}
    for run in runs:
        stat = build / "reports/asap7" / run / "base/synth_stat.txt"
        netlist = build / "results/asap7" / run / "base/1_2_yosys.v"
        if not stat.exists() or not netlist.exists():
            fail(run, "run did not finish (no statistics or netlist)")
            continue
        modules = read_stat(stat)
        top = "trv_tlrx" if run.startswith("trv_tlrx_port") else run
        if top not in modules:
            fail(run, f"no statistics of {top}")
            continue
        area = total_area(top, modules, {})
        timing = run_time(build / "logs/asap7" / run / "base/1_2_yosys.log")
        if timing is None:
            fail(run, "no run time in the synthesis log")
            continue
        unit_stats[run] = (top, modules, area)
        print(f"{run:<16} {sum(area.cells):>8} {sum(area.area):>10.1f} {area.cells[0]:>9} "
              f"{area.area[0]:>9.1f} {area.cells[1]:>8} {area.area[1]:>10.1f} "
              f"{area.cells[2]:>6} {area.area[2]:>10.1f} {timing[0]:>7.1f} {timing[1]:>7.1f}")

    shown = set()
    for run, (top, modules, area) in unit_stats.items():
        if top in shown or not local_area(modules[top], modules)[1]:
            continue
        shown.add(top)
        print()
        print(f"{top} by sub-module, from {run} (one copy per row, the mean where Copies is above 1, "
              "and the Share of all copies in the unit's area)")
        print(f"{'Instance':<40} {'Copies':>6} {'Module':<20} {'Cells':>8} {'FF area':>9} "
              f"{'Logic area':>10} {'Macros':>6} {'Area':>10} {'Share':>6}")
        unit_area = sum(area.area)
        for depth, label, copies, module, row, weight in area_rows(top, modules):
            print(f"{'  ' * depth + label:<40} {copies:>6} {module:<20} {sum(row.cells):>8} "
                  f"{row.area[0]:>9.1f} {row.area[1]:>10.1f} {row.cells[2]:>6} "
                  f"{sum(row.area):>10.1f} {100 * weight * sum(row.area) / unit_area:>5.1f}%")
    return unit_stats


# ----------------------------------------------------------------------------
# Block timing
# ----------------------------------------------------------------------------

def print_timing(build, unit_stats):
    timing = build / "timing.txt"
    sta_log = build / "sta.log"
    if not timing.exists() or not sta_log.exists():
        fail("block", "timing report missing (link or timing run did not finish)")
        return
    if "Creating black box" in sta_log.read_text():
        fail("block", "a unit netlist is missing from the block (black box in sta.log)")

    lines = [line.split() for line in timing.read_text().splitlines() if line.strip()]
    keyed = {}
    for words in lines:
        keyed.setdefault(words[0], []).append(words[1:])
    if ["end"] != [words[0] for words in lines[-1:]]:
        fail("block", "timing report cut short")
    for section in ("cells", "units", "setup_wc", "hold_bc", "unit", "unit_hold", "cross",
                    "cross_failing",
                    "cross_hold", "chain", "chain_any", "port_in", "port_reset", "port_out", "port_hold"):
        if section not in keyed:
            fail("block", f"no {section} section in the timing report")
    if failures:
        return

    expected = sum(sum(area.cells) * (1 if top == "trv_top" else
                                      1 if top == "trv_tlrx" else UNIT_INSTANCES[top])
                   for top, modules, area in unit_stats.values())
    cells = int(keyed["cells"][0][0])
    if cells != expected:
        fail("block", f"{cells} cells linked, the unit runs hold {expected}")
    if int(keyed["units"][0][0]) != sum(UNIT_INSTANCES.values()):
        fail("block", f"{keyed['units'][0][0]} unit instances linked")

    if float(keyed["setup_wc"][0][0]) < 0:
        fail("block", f"misses 425 MHz at WC, worst setup slack {keyed['setup_wc'][0][0]} ps")
    print()
    print(f"Block trv_top at 425 MHz: {cells} cells, worst setup at WC "
          f"{keyed['setup_wc'][0][0]} ps, worst hold at BC {keyed['hold_bc'][0][0]} ps")
    print()
    print("Worst path into each unit (setup at WC, hold at BC, ps)")
    print(f"{'Instance':<18} {'Unit':<16} {'Setup':>8} {'Hold':>7} {'Depth':>5}  Worst setup path")
    holds = {words[0]: words[2] for words in keyed["unit_hold"] if len(words) == 3}
    for words in keyed["unit"]:
        if len(words) != 7 or words[0] not in holds:
            fail("block", f"unit {words[0]} has no timed path")
            continue
        instance, unit, setup, depth, start, end, units = words
        print(f"{instance:<18} {unit:<16} {setup:>8} {holds[instance]:>7} {depth:>5}  "
              f"{start} -> {end}  [{units}]")

    def paths(title, section):
        print()
        print(title)
        for words in keyed[section]:
            if len(words) < 5:
                fail("block", f"{section}: {' '.join(words)}")
                continue
            slack, depth, start, end, units = words[-5:]
            label = " ".join(words[:-5])
            print(f"  {label:<12} {slack:>8} {depth:>5}  {start} -> {end}  [{units}]")

    paths("Between units, setup at WC (slack ps, depth, start -> end, units on the way)", "cross")
    print(f"  Paths between units failing at WC: {' '.join(keyed['cross_failing'][0])}")
    paths("Between units, hold at BC", "cross_hold")

    print()
    print("Trigger to transmit stop per port (trig_malformed and tx_stop; any trigger)")
    for section in ("chain", "chain_any"):
        ports = {words[0] for words in keyed[section]}
        if len(ports) != PORTS:
            fail("block", f"{section} covers {len(ports)} ports")
        for words in keyed[section]:
            if words[1] == "none":
                fail("block", f"{section} port {words[0]}: no path through tx_stop")
                continue
            slack, depth, start, end, units = words[1:6]
            print(f"  {section:<10} {words[0]} {slack:>8} {depth:>5}  {start} -> {end}  [{units}]")

    paths("Block inputs, setup at WC", "port_in")
    paths("Reset input, setup at WC", "port_reset")
    paths("Block outputs, setup at WC", "port_out")
    paths("Block ports, hold at BC", "port_hold")


def main():
    if len(sys.argv) < 3:
        print("usage: report.py BUILD RUN...", file=sys.stderr)
        return 2
    build = Path(sys.argv[1])
    unit_stats = print_area(build, sys.argv[2:])
    print_timing(build, unit_stats)
    for message in failures:
        print(message, file=sys.stderr)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
