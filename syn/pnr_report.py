#!/usr/bin/env python3
# ============================================================================
# pnr_report.py : routing and timing table of the layout runs
# ============================================================================

import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")

failures = []


def fail(run, message):
    failures.append(f"pnr_report: {run}: {message}")


def read_table(path):
    rows = {}
    for line in path.read_text().splitlines():
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split()
        if len(fields) != 6:
            raise SystemExit(f"pnr_report: {path}: bad row: {line}")
        run, module, parameters, defines, cells, macros = fields
        rows[run] = {"module": module, "parameters": parameters, "defines": defines, "cells": cells,
                     "macros": [] if macros == "-" else macros.split(",")}
    return rows


def read_text(run, path):
    if not path.is_file():
        fail(run, f"missing {path}")
        return None
    return path.read_text(errors="replace")


def read_metrics(run, path):
    text = read_text(run, path)
    if text is None:
        return {}
    try:
        return json.loads(text)
    except json.JSONDecodeError:
        fail(run, f"unreadable metrics in {path}")
        return {}


def metric(run, metrics, name, source):
    if name not in metrics:
        fail(run, f"no {name} in {source}")
        return None
    return float(metrics[name])


# ----------------------------------------------------------------------------
# Figures of one run
# ----------------------------------------------------------------------------

def synth_cells(run, reports):
    text = read_text(run, reports / "synth_stat.txt")
    if text is None:
        return None
    hierarchy = text.split("=== design hierarchy ===")
    match = re.search(r"^\s+(\d+)\s+\S+\s+cells$", hierarchy[-1], re.M)
    if not match:
        fail(run, "no cell count in synth_stat.txt")
        return None
    return int(match.group(1))


def report_section(run, text, title):
    """Body of one section of the final report, between its ruled title and the next."""
    pattern = r"^finish " + re.escape(title) + r"\n-+\n(.*?)(?=^=====|\Z)"
    match = re.search(pattern, text, re.M | re.S)
    if not match:
        fail(run, f"no section '{title}' in 6_finish.rpt")
        return None
    return match.group(1)


def worst_path(run, text, title):
    """Slack, corner, start and end of the worst path of a report_checks section.

    The section holds the worst path of each path group, one a clock, so the
    paths captured by the port clock are listed apart from those of clk.
    """
    body = report_section(run, text, title)
    if body is None:
        return None
    worst = None
    paths = re.split(r"^(?=Startpoint: )", body, flags=re.M)[1:]
    for path in paths:
        corner = re.search(r"^Corner: (\S+)", path, re.M)
        slack = re.search(r"^\s+(-?\d+\.\d+)\s+slack \((MET|VIOLATED)\)", path, re.M)
        start = re.search(r"^Startpoint: (\S+)", path, re.M)
        end = re.search(r"^Endpoint: (\S+)", path, re.M)
        if not (corner and slack and start and end):
            fail(run, f"unparsed path in section '{title}' of 6_finish.rpt")
            return None
        figures = (float(slack.group(1)), corner.group(1), start.group(1), end.group(1))
        if worst is None or figures[0] < worst[0]:
            worst = figures
    if worst is None:
        fail(run, f"no path in section '{title}' of 6_finish.rpt")
    return worst


def limit_violations(run, text, kind, label):
    """Count of one kind of design rule violation from the final report."""
    body = report_section(run, text, f"{kind}_violation_count")
    if body is None:
        return None
    match = re.search(rf"^{label} violation count (\d+)$", body, re.M)
    if not match:
        fail(run, f"unparsed section '{kind}_violation_count' of 6_finish.rpt")
        return None
    return int(match.group(1))


def route_figures(run, logs, reports):
    """Unrouted nets and router DRC violations after detailed routing."""
    log = read_text(run, logs / "5_2_route.log")
    drc_report = read_text(run, reports / "5_route_drc.rpt")
    metrics = read_metrics(run, logs / "5_2_route.json")
    if log is None or drc_report is None:
        return None, None

    # The flow stops the step with an error when a net is left unrouted, and
    # reports the design area only after that check.
    unrouted = None
    if "Design has unrouted nets" in log:
        unrouted = 1
    elif re.search(r"Number of violations = \d+\.(.|\n)*^Design area ", log, re.M):
        unrouted = 0
    else:
        fail(run, "routing check not found in 5_2_route.log")

    counts = re.findall(r"Number of violations = (\d+)\.", log)
    drc_metric = metric(run, metrics, "detailedroute__route__drc_errors", "5_2_route.json")
    markers = len(re.findall(r"^\s*violation type:", drc_report, re.M))
    if not counts or drc_metric is None:
        fail(run, "no violation count in 5_2_route.log")
        return unrouted, None
    drc = int(counts[-1])
    if drc != int(drc_metric) or drc != markers:
        fail(run, f"violation counts disagree: log {drc}, metric {int(drc_metric)}, "
                  f"5_route_drc.rpt {markers}")
    return unrouted, drc


def run_time(run, logs):
    """Wall time in minutes and peak memory in GB over the steps of a run."""
    minutes = 0.0
    peak = 0.0
    steps = 0
    for log in sorted(logs.glob("*.log")):
        match = re.search(r"^Elapsed time: ([\d:.]+)\[h:\]min:sec\..*Peak memory: (\d+)KB",
                          log.read_text(errors="replace"), re.M)
        if not match:
            continue
        parts = [float(part) for part in match.group(1).split(":")]
        seconds = 0.0
        for part in parts:
            seconds = seconds * 60 + part
        minutes += seconds / 60
        peak = max(peak, int(match.group(2)) / 1048576)
        steps += 1
    if steps == 0:
        fail(run, "no step times in the logs")
    return minutes, peak


def hold_buffers(run, results):
    """Hold buffers in the final netlist, which the repair names hold<n>.

    The repair's own count (RSZ-0032) falls short of the buffers that it
    leaves in the netlist, so the netlist is counted.
    """
    netlist = read_text(run, results / "6_final.v")
    if netlist is None:
        return None
    return len(re.findall(r"^\s*\S+\s+\\?(?:\S*/)?hold\d+\s*\(", netlist, re.M))


def stopped_step(run, logs):
    """Step, error and last timing figures of a run that did not reach the final report."""
    if (logs / "6_report.json").is_file():
        return
    steps = sorted(logs.glob("[0-9]_*.log"))
    if not steps:
        return
    step = steps[-1]
    error = re.findall(r"^\[ERROR (\S+)\]", step.read_text(errors="replace"), re.M)
    line = f"stopped in {step.stem}" + (f" ({error[-1]})" if error else "")
    for source in sorted(logs.glob("[0-9]_*.json"), reverse=True):
        try:
            metrics = json.loads(source.read_text())
        except json.JSONDecodeError:
            continue
        setup = [value for name, value in metrics.items() if name.endswith("__timing__setup__ws")]
        hold = [value for name, value in metrics.items() if name.endswith("__timing__hold__ws")]
        cells = [value for name, value in metrics.items() if name.endswith("__design__instance__count")]
        if setup and hold and cells:
            line += (f", after {source.stem}: setup {float(setup[0]):.2f} ps, "
                     f"hold {float(hold[0]):.2f} ps, {int(cells[0])} cells")
            break
    fail(run, line)


def macro_views(run, results):
    """Abstract and timing models of a macro run, renamed after the run."""
    macro = f"{run}_macro"
    lef = read_text(run, results / "macro.lef")
    if lef is not None and not re.search(rf"^MACRO {macro}$", lef, re.M):
        fail(run, f"macro.lef does not name the macro {macro}")
    for corner in CORNERS:
        lib = read_text(run, results / f"macro_{corner}.lib")
        if lib is not None and not re.search(rf"^\s*cell\s*\(\"?{macro}\"?\)", lib, re.M):
            fail(run, f"macro_{corner}.lib has no cell {macro}")


def parent_macros(run, reports, macros):
    """Every macro run must be instantiated in the parent's netlist."""
    text = read_text(run, reports / "synth_stat.txt")
    if text is None:
        return
    for macro in macros:
        if not re.search(rf"^\s+\d+\s+(\S+\s+)?{macro}_macro$", text, re.M):
            fail(run, f"no instance of macro {macro}_macro in synth_stat.txt")


def read_run(build, run, macros, is_macro):
    logs = build / "logs" / "asap7" / run / "base"
    reports = build / "reports" / "asap7" / run / "base"
    if not logs.is_dir() or not reports.is_dir():
        fail(run, "run not found")
        return None
    stopped_step(run, logs)
    figures = {"synth": synth_cells(run, reports)}
    if macros:
        parent_macros(run, reports, macros)
    if is_macro:
        macro_views(run, build / "results" / "asap7" / run / "base")

    metrics = read_metrics(run, logs / "6_report.json")
    figures["cells"] = metric(run, metrics, "finish__design__instance__count", "6_report.json")
    figures["macros"] = metric(run, metrics, "finish__design__instance__count__macros", "6_report.json")
    figures["core"] = metric(run, metrics, "finish__design__core__area", "6_report.json")
    figures["util"] = metric(run, metrics, "finish__design__instance__utilization", "6_report.json")
    figures["hold_buffers"] = hold_buffers(run, build / "results" / "asap7" / run / "base")
    figures["unrouted"], figures["drc"] = route_figures(run, logs, reports)

    final = read_text(run, reports / "6_finish.rpt")
    figures["setup"] = figures["hold"] = figures["slew"] = figures["cap"] = None
    if final is not None:
        figures["slew"] = limit_violations(run, final, "max_slew", "max slew")
        figures["cap"] = limit_violations(run, final, "max_cap", "max cap")
        figures["setup"] = worst_path(run, final, "report_checks -path_delay max")
        figures["hold"] = worst_path(run, final, "report_checks -path_delay min")

        # Both corners must be loaded, which the power section shows per corner
        power = report_section(run, final, "report_power")
        if power is not None:
            found = re.findall(r"^Corner: (\S+)", power, re.M)
            for corner in CORNERS:
                if corner not in found:
                    fail(run, f"corner {corner} not analysed in 6_finish.rpt")
    figures["minutes"], figures["peak"] = run_time(run, logs)
    return figures


# ----------------------------------------------------------------------------
# Checks and table
# ----------------------------------------------------------------------------

def check(run, figures):
    if figures["unrouted"]:
        fail(run, "unrouted nets after detailed routing")
    if figures["drc"]:
        fail(run, f"{figures['drc']} router DRC violations")
    for kind, name in (("slew", "transition"), ("cap", "capacitance")):
        if figures[kind]:
            fail(run, f"{figures[kind]} {name} limit violations")
    for kind, name in (("setup", "setup"), ("hold", "hold")):
        path = figures[kind]
        if path is None:
            continue
        slack, corner, start, end = path
        if corner not in CORNERS:
            fail(run, f"worst {name} path at unknown corner {corner}")
        if slack < 0:
            fail(run, f"{name} slack {slack:.2f} ps at {corner}, {start} to {end}")


def show(value, form):
    return "?" if value is None else form.format(value)


def main():
    if len(sys.argv) < 4:
        raise SystemExit("usage: pnr_report.py BUILD TABLE RUN...")
    build = Path(sys.argv[1])
    table = read_table(Path(sys.argv[2]))
    runs = []
    for run in sys.argv[3:]:
        # A parent's macro runs are reported ahead of it
        for macro in table.get(run, {}).get("macros", []) + [run]:
            if macro not in runs:
                runs.append(macro)
    macro_runs = {macro for run in runs if run in table for macro in table[run]["macros"]}

    header = ("Run", "Module", "Expected", "Synth", "Cells", "Macros", "Core (um2)", "Util (%)",
              "Unrouted", "DRC", "Slew viol.", "Cap viol.", "Setup (ps)", "Hold (ps)", "Hold buffers", "Minutes", "Peak (GB)")
    rows = []
    for run in runs:
        if run not in table:
            fail(run, "not in the run table")
            continue
        figures = read_run(build, run, table[run]["macros"], run in macro_runs)
        if figures is None:
            rows.append((run, table[run]["module"], table[run]["cells"]) + ("?",) * (len(header) - 3))
            continue
        check(run, figures)
        setup = figures["setup"]
        hold = figures["hold"]
        rows.append((run, table[run]["module"], table[run]["cells"],
                     show(figures["synth"], "{}"), show(figures["cells"], "{:.0f}"),
                     show(figures["macros"], "{:.0f}"), show(figures["core"], "{:.1f}"),
                     show(None if figures["util"] is None else 100 * figures["util"], "{:.1f}"),
                     show(figures["unrouted"], "{}"), show(figures["drc"], "{}"),
                     show(figures["slew"], "{}"), show(figures["cap"], "{}"),
                     "?" if setup is None else f"{setup[0]:.2f} {setup[1]}",
                     "?" if hold is None else f"{hold[0]:.2f} {hold[1]}",
                     show(figures["hold_buffers"], "{}"),
                     f"{figures['minutes']:.1f}", f"{figures['peak']:.1f}"))

    widths = [max(len(str(row[column])) for row in rows + [header]) for column in range(len(header))]
    for row in [header] + rows:
        print("  ".join(str(value).ljust(width) for value, width in zip(row, widths)).rstrip())

    for line in failures:
        print(line, file=sys.stderr)
    sys.exit(1 if failures else 0)


if __name__ == "__main__":
    main()
