#!/usr/bin/env python3
"""Summarize the unit layouts and their equivalence checks, failing on any gap."""
import json
import re
import sys
from pathlib import Path

MAX_CELLS = 40000
EQUIV_RESULTS = {0: "equivalent", 1: "not equivalent", 2: "no answer", 3: "netlist refused",
                 4: "job refused", 5: "could not run"}
# eqcheck, or the open flow's dsec for the parts that eqcheck gave no answer on
CHECKERS = ("eqcheck", "dsec")


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    return path.read_text()


def layout_figures(flow, unit):
    reports = flow / "reports" / "ihp-sg13g2" / unit / "base"
    logs = flow / "logs" / "ihp-sg13g2" / unit / "base"
    figures = {}
    patterns = {
        "cells": r"^cells (\d+)$",
        "unrouted": r"^unrouted (\d+)$",
        "area": r"^Design area ([\d.]+) um\^2 ([\d.]+)% utilization\.$",
        "latency": r"^latency fast (-?[\d.]+)$",
    }
    for corner in ("slow", "fast"):
        for check in ("setup", "hold"):
            patterns[f"{check} {corner}"] = rf"^{check} {corner} (-?[\d.]+)$"
    lines = read(reports / "6_unit_figures.rpt").splitlines()
    for line in lines:
        if not any(re.match(pattern, line) for pattern in patterns.values()):
            raise ReportError(f"6_unit_figures.rpt: cannot parse '{line}'")
    for key, pattern in patterns.items():
        found = [re.match(pattern, line) for line in lines]
        found = [match for match in found if match]
        if len(found) != 1:
            raise ReportError(f"6_unit_figures.rpt: no single '{key}' line")
        figures[key] = found[0].groups()

    # The cell limit is checked on the count of the flow's final report, which leaves out
    # fill cells and keeps antenna diodes.
    metrics = json.loads(read(logs / "6_report.json"))
    final_cells = metrics.get("finish__design__instance__count__stdcell")
    if not isinstance(final_cells, int):
        raise ReportError("6_report.json has no standard cell count")
    figures["cells"] = (final_cells,)

    route_log = read(logs / "5_2_route.log")
    counts = re.findall(r"\[INFO DRT-0199\]\s+Number of violations = (\d+)\.", route_log)
    if not counts:
        raise ReportError("5_2_route.log has no final violation count")
    drc_report = read(reports / "5_route_drc.rpt")
    listed = len(re.findall(r"^\s*violation type:", drc_report, re.MULTILINE))
    if listed != int(counts[-1]):
        raise ReportError(f"router count {counts[-1]} and 5_route_drc.rpt ({listed}) disagree")
    figures["drc"] = (counts[-1],)
    seconds = read(flow / "seconds").strip()
    if not seconds.isdigit():
        raise ReportError(f"{flow}/seconds: cannot parse '{seconds}'")
    figures["seconds"] = (seconds,)
    return figures


def equiv_result(folder):
    rc_text = read(folder / "equiv.rc").strip()
    time_text = read(folder / "equiv.time").split()
    if not rc_text.isdigit() or len(time_text) != 2 or not all(t.isdigit() for t in time_text):
        raise ReportError(f"{folder}: cannot parse equiv.rc or equiv.time")
    read(folder / "equiv.log")
    rc = int(rc_text)
    checker = read(folder / "equiv.checker").strip()
    if checker not in CHECKERS:
        raise ReportError(f"{folder}: unknown checker '{checker}'")
    return rc, int(time_text[0]), int(time_text[1]), checker


def main():
    build = Path(sys.argv[1])
    # a unit laid out in parts is given as unit:part, and each part is a run of its own
    runs = {}
    for word in sys.argv[2:]:
        unit, _, part = word.partition(":")
        runs[part or unit] = f"{unit}: {part}" if part else unit
    units = list(runs)
    failed = set()
    print(f"{'unit':<24} {'cells':>6} {'area um2':>9} {'util':>5} {'setup slow':>10} "
          f"{'hold slow':>9} {'setup fast':>10} {'hold fast':>9} {'clock fast':>10} "
          f"{'unrouted':>8} {'drc':>4} {'layout':>7}")
    for unit in units:
        try:
            figures = layout_figures(build / unit / "flow", unit)
        except ReportError as error:
            print(f"{runs[unit]:<24} FAIL: {error}")
            failed.add(unit)
            continue
        cells = int(figures["cells"][0])
        area, util = figures["area"]
        slacks = [float(figures[f"{check} {corner}"][0])
                  for corner in ("slow", "fast") for check in ("setup", "hold")]
        unrouted = int(figures["unrouted"][0])
        drc = int(figures["drc"][0])
        latency = float(figures["latency"][0])
        print(f"{runs[unit]:<24} {cells:>6} {float(area):>9.0f} {util:>4}% {slacks[0]:>10.3f} "
              f"{slacks[1]:>9.3f} {slacks[2]:>10.3f} {slacks[3]:>9.3f} {latency:>10.3f} "
              f"{unrouted:>8} {drc:>4} {figures['seconds'][0]:>5} s")
        problems = [text for text, bad in (
            (f"over {MAX_CELLS} cells", cells > MAX_CELLS), ("negative slack", min(slacks) < 0),
            ("unrouted nets", unrouted), ("router DRC violations", drc)) if bad]
        if problems:
            print(f"{runs[unit]:<24} FAIL: {', '.join(problems)}")
            failed.add(unit)

    print()
    print(f"{'unit':<24} {'step':<20} {'part':<16} {'result':<16} {'time':>7} {'budget':>7} "
          "checker")
    for unit in units:
        equiv = build / unit / "equiv"
        try:
            parts = read(equiv / "rtl" / "parts").split()
            if not parts or parts[-1] != unit:
                raise ReportError(f"{equiv / 'rtl' / 'parts'} does not end with the unit's top")
        except ReportError as error:
            print(f"{runs[unit]:<24} {'RTL to synthesis':<20} FAIL: {error}")
            failed.add(unit)
            parts = []
        proofs = [("RTL to synthesis", part, equiv / "rtl" / part) for part in parts]
        proofs.append(("synthesis to routed", unit, equiv / "route"))
        for step, part, folder in proofs:
            try:
                rc, seconds, budget, checker = equiv_result(folder)
            except ReportError as error:
                print(f"{runs[unit]:<24} {step:<20} {part:<16} FAIL: {error}")
                failed.add(unit)
                continue
            result = EQUIV_RESULTS.get(rc, f"exit {rc}")
            print(f"{runs[unit]:<24} {step:<20} {part:<16} {result:<16} {seconds:>5} s {budget:>5} s "
                  f"{checker}")
            if rc != 0 or seconds > budget:
                failed.add(unit)

    if failed:
        print("failed: " + " ".join(unit for unit in units if unit in failed))
        return 1
    print("all units pass")
    return 0


if __name__ == "__main__":
    sys.exit(main())
