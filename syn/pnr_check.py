#!/usr/bin/env python3
# =============================================================================
# pnr_check.py : layout figures and limits per unit
# =============================================================================
import json
import re
import sys
from pathlib import Path

PLATFORM = "asap7"
CLOCK_PERIOD_PS = 2500.0

# Figure, metric key in the finish or route metrics, limit test
FIGURES = [
    ("cells",       "finish__design__instance__count__stdcell", None),
    ("macros",      "finish__design__instance__count__macros",  None),
    ("setup_ps",    "finish__timing__setup__ws",                lambda v: v >= 0),
    ("hold_ps",     "finish__timing__hold__ws",                 lambda v: v >= 0),
    ("wire_um",     "detailedroute__route__wirelength",         None),
    ("drc",         "detailedroute__route__drc_errors",         lambda v: v == 0),
    ("nets",        "detailedroute__route__net",                lambda v: v > 0),
]


def metrics(path):
    # The flow writes some keys more than once, the last one counts
    values = {}
    for key, value in json.load(path.open(), object_pairs_hook=list):
        values[key] = value
    return values


def check_unit(work, unit):
    logs = work / "logs" / PLATFORM / unit / "base"
    reports = work / "reports" / PLATFORM / unit / "base"
    results = work / "results" / PLATFORM / unit / "base"
    errors = []
    values = {}

    for name in ("5_2_route.json", "6_report.json"):
        if not (logs / name).is_file():
            return {}, ["%s missing" % (logs / name)]
        values.update(metrics(logs / name))

    figures = {}
    for name, key, limit in FIGURES:
        if key not in values:
            errors.append("%s missing (%s)" % (name, key))
            continue
        figures[name] = float(values[key])
        if limit and not limit(figures[name]):
            errors.append("%s out of limits: %g" % (name, figures[name]))

    # The flow writes the routed database only when every net is routed
    route_log = logs / "5_2_route.log"
    if not (results / "5_2_route.odb").is_file() or "unrouted nets" in route_log.read_text():
        errors.append("design not fully routed")

    final_sdc = results / "6_final.sdc"
    period = re.search(r"create_clock .*-period ([\d.]+)", final_sdc.read_text()) \
        if final_sdc.is_file() else None
    if not period or float(period.group(1)) != CLOCK_PERIOD_PS:
        errors.append("clock period is not %g ps" % CLOCK_PERIOD_PS)

    # The finish figures are the worst over both corners, so a positive
    # figure holds at each. The report must show paths of both corners.
    finish = reports / "6_finish.rpt"
    text = finish.read_text() if finish.is_file() else ""
    for corner in ("WC", "BC"):
        if "Corner: %s" % corner not in text:
            errors.append("finish report has no path at corner %s" % corner)

    # The DVFS request and point inputs carry a delay bound of their own,
    # reported per corner after the finish report. A unit without them says
    # none.
    report_log = logs / "6_report.log"
    lines = re.findall(r"^dvfs_inputs (.*)$", report_log.read_text(), re.M) \
        if report_log.is_file() else []
    if not lines:
        errors.append("no DVFS input report in %s" % report_log.name)
    elif lines != ["none"]:
        slacks = {}
        for line in lines:
            match = re.match(r"(WC|BC)\s+(-?[\d.]+) ps$", line.strip())
            if not match:
                errors.append("DVFS input report not understood: %s" % line.strip())
                continue
            slacks[match.group(1)] = float(match.group(2))
        for corner in ("WC", "BC"):
            if corner not in slacks:
                errors.append("no DVFS input slack at corner %s" % corner)
        if slacks:
            figures["dvfs_ps"] = min(slacks.values())
            if figures["dvfs_ps"] < 0:
                errors.append("DVFS input bound missed: %g ps" % figures["dvfs_ps"])

    # Run time and peak memory over every step
    elapsed = 0.0
    peak_kb = 0
    for log in logs.glob("*.log"):
        for hours, clock, memory in re.findall(
                r"Elapsed time: (?:(\d+):)?(\d+:[\d.]+)\[h:\]min:sec.*?Peak memory: (\d+)KB",
                log.read_text()):
            parts = [float(p) for p in clock.split(":")]
            elapsed += float(hours or 0) * 3600 + parts[0] * 60 + parts[1]
            peak_kb = max(peak_kb, int(memory))
    if elapsed == 0:
        errors.append("no step run times in the logs")
    figures["run_min"] = elapsed / 60
    figures["peak_gb"] = peak_kb / 1e6
    return figures, errors


def main():
    work = Path(sys.argv[1])
    failed = False
    print("%-22s %8s %6s %9s %9s %9s %10s %5s %8s %8s %7s" % (
        "unit", "cells", "macros", "setup_ps", "hold_ps", "dvfs_ps", "wire_um", "drc", "nets",
        "run_min", "peak_gb"))
    for unit in sys.argv[2:]:
        figures, errors = check_unit(work, unit)
        row = [figures.get(name) for name in
               ("cells", "macros", "setup_ps", "hold_ps", "dvfs_ps", "wire_um", "drc", "nets",
                "run_min", "peak_gb")]
        print("%-22s %8s %6s %9s %9s %9s %10s %5s %8s %8s %7s" % tuple(
            [unit] + ["-" if v is None else "%.1f" % v if isinstance(v, float) and v % 1 else "%d" % v for v in row]))
        for error in errors:
            print("  FAIL %s: %s" % (unit, error))
        failed = failed or bool(errors)
    if len(sys.argv) < 3:
        print("FAIL no unit given")
        failed = True
    print("PNR CHECK %s" % ("FAILED" if failed else "PASSED"))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
