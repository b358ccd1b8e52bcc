#!/usr/bin/env python3
"""Summarize a synthesis run: cells per unit, area and setup slack by path class."""
import re
import sys
from pathlib import Path

FLOW_040 = re.compile(
    r"\[FLOW-040\] (\d+) cells, (\d+) of them registers, area ([\d.]+); "
    r"the clock of ([\d.]+) ns is (met with|missed by) ([\d.]+) ns")
ESTIMATE_PATH = re.compile(
    r"Path from (\S+) to (\S+): starts at (-?[\d.]+), arrives at (-?[\d.]+), "
    r"is needed at (-?[\d.]+), slack (-?[\d.]+)$")
IDEAL_END = re.compile(r"Endpoint (\S+), slack (-?[\d.]+), from (\S+)$")

# cell report lines
SECTION = re.compile(r"=== (.+) ===$")
COUNT_LINE = re.compile(r"\s+(\d+)\s+([\d.]+|-)\s+(.+)$")
AREA_LINE = re.compile(r"\s+Chip area for (top )?module '\\(.+)': [\d.]+$")
SEQ_LINE = re.compile(r"\s+of which used for sequential elements: [\d.]+ \([\d.]+%\)$")

# units of lcr_top, the PLL split into its detectors, its loop filter and the rest
UNITS = ["lcr_ingress", "lcr_agc", "lcr_doppler", "lcr_nco_rot", "lcr_fll", "lcr_pll",
         "lcr_decide", "lcr_csr"]
PLL_PARTS = ["lcr_pll_det", "lcr_pll_loop"]

SEP = r"[./]"
LOOP_START = re.compile(rf"u_pll{SEP}u_loop{SEP}pll_delta\[")
LOOP_END = re.compile(rf"u_pll{SEP}u_loop{SEP}pll_(delta|dv|nu)\[")
DET_START = re.compile(rf"u_nco_rot{SEP}g_lane\[\d+\]\.rotator{SEP}rot_data_s5\[")
DET_END = re.compile(rf"u_pll{SEP}g_lane\[\d+\]\.u_det{SEP}pll_eps_s6\[")


class ReportError(Exception):
    pass


def base_module(name):
    """Variants of one module (m$1, m__hash) count as the module."""
    return re.sub(r"(\$\d+|__[0-9a-f]+)$", "", name)


def read_cells(path):
    """Own cell count and instantiated modules of each module in the cell report."""
    own, subs = {}, {}
    module, in_subs, hierarchy_total = None, False, None
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#") or SEQ_LINE.match(line) or AREA_LINE.match(line):
            continue
        section = SECTION.match(line)
        if section:
            module, in_subs = section.group(1), False
            if module != "design hierarchy":
                own[module], subs[module] = None, {}
            continue
        count = COUNT_LINE.match(line)
        if module is None or count is None:
            raise ReportError(f"{path.name} line {number} not understood: {line.strip()}")
        value, area, what = int(count.group(1)), count.group(2), count.group(3).strip()
        if module == "design hierarchy":
            if what == "cells":
                hierarchy_total = value
            continue
        if area == "-" and what in ("ports", "port bits"):
            continue
        if area != "-" and what.startswith("sg13g2_"):
            continue
        if area != "-" and what == "cells":
            own[module] = value
        elif area == "-" and what == "submodules":
            in_subs = True
        elif area == "-" and in_subs:
            subs[module][what] = value
        else:
            raise ReportError(f"{path.name} line {number} not understood: {line.strip()}")
    missing = [m for m, n in own.items() if n is None]
    if missing or hierarchy_total is None:
        raise ReportError(f"{path.name}: no cell count for {', '.join(missing) or 'the design'}")
    return own, subs, hierarchy_total


def unit_counts(own, subs, top):
    totals = {}

    def total(module):
        if module not in totals:
            if module not in own:
                raise ReportError(f"cells.txt: module {module} is used but not reported")
            totals[module] = own[module] + sum(n * total(s) for s, n in subs[module].items())
        return totals[module]

    def under(module, name):
        """Cells of every instance of modules named name below module."""
        found = 0
        for sub, n in subs[module].items():
            if base_module(sub) == name:
                found += n * total(sub)
            else:
                found += n * under(sub, name)
        return found

    rows = []
    accounted = 0
    for unit in UNITS:
        instances = [s for s in subs[top] if base_module(s) == unit]
        if not instances:
            raise ReportError(f"cells.txt: unit {unit} not found under {top}")
        cells = sum(subs[top][s] * total(s) for s in instances)
        rows.append((unit, cells))
        accounted += cells
        if unit == "lcr_pll":
            rest = cells
            for part in PLL_PARTS:
                part_cells = sum(under(s, part) for s in instances)
                if part_cells == 0:
                    raise ReportError(f"cells.txt: {part} not found under lcr_pll")
                rows.append(("  " + part, part_cells))
                rest -= part_cells
            rows.append(("  lcr_pll other", rest))
    rows.append(("top glue", total(top) - accounted))
    return rows, total(top)


def read_estimate(path):
    paths = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.startswith("Path from"):
            continue
        match = ESTIMATE_PATH.match(line)
        if match is None:
            raise ReportError(f"{path.name} line {number} not understood: {line}")
        start, end = match.group(1), match.group(2)
        paths.append((float(match.group(6)), start, end))
    if not paths:
        raise ReportError(f"{path.name}: no paths")
    return paths


def read_ideal(path):
    lines = [l for l in path.read_text().splitlines() if l.strip() and not l.startswith("#")]
    if len(lines) != 1 or IDEAL_END.match(lines[0]) is None:
        raise ReportError(f"{path.name}: expected one endpoint line, found {lines[:3]}")
    match = IDEAL_END.match(lines[0])
    return float(match.group(2)), match.group(3), match.group(1)


def path_class(start, end):
    if LOOP_START.search(start) and LOOP_END.search(end):
        return "loop"
    if DET_START.search(start) and DET_END.search(end):
        return "detector"
    return "other"


def is_register(point):
    return "/" in point


def main() -> int:
    report_dir = Path(sys.argv[1])
    top = sys.argv[2] if len(sys.argv) > 2 else "lcr_top"
    log = (report_dir / "synth.log").read_text()
    estimate = FLOW_040.search(log)
    if estimate is None:
        print("timing summary: no FLOW-040 line in synth.log, so the run did not finish")
        return 1
    cells, registers, area, period, verdict, margin = estimate.groups()
    worst = float(margin) if verdict == "met with" else -float(margin)

    try:
        own, subs, hierarchy_total = read_cells(report_dir / "cells.txt")
        rows, top_total = unit_counts(own, subs, top)
        paths = read_estimate(report_dir / "estimate.txt")
        ideal = {name: read_ideal(report_dir / f"ideal_{name}.txt")
                 for name in ("loop", "detector", "other")}
        ends = (report_dir / "paths_end.txt").read_text().splitlines()
        if not ends:
            raise ReportError("paths_end.txt is empty")
    except (ReportError, OSError) as error:
        print(f"timing summary: {error}")
        return 1
    if top_total != int(cells) or hierarchy_total != int(cells):
        print(f"timing summary: units add up to {top_total} cells, the run reports {cells}")
        return 1

    print(f"cells {cells}, registers {registers}, area {area} um2")
    print("cells by unit:")
    for name, count in rows:
        print(f"  {name:<22} {count:>8}")

    print(f"setup slack at {period} ns by the layout estimate, after repair:")
    print(f"  worst overall          {worst:+.3f} ns")
    reg_paths = [p for p in paths if is_register(p[1]) and is_register(p[2])]
    labels = {"loop": "loop recurrence", "detector": "detector path", "other": "every other path"}
    for name in ("loop", "detector", "other"):
        found = [p for p in paths if path_class(p[1], p[2]) == name]
        if found:
            slack, start, end = min(found)
            print(f"  {labels[name]:<22} {slack:+.3f} ns  {start} -> {end}")
        else:
            pool = reg_paths if name != "other" else paths
            bound = max(p[0] for p in pool)
            print(f"  {labels[name]:<22} above {bound:+.3f} ns, not among the "
                  f"{len(pool)} latest paths of the estimate")

    print("setup slack before repair, ideal clock, wires by fan-out (a guide to order):")
    for name in ("loop", "detector", "other"):
        slack, start, end = ideal[name]
        print(f"  {labels[name]:<22} {slack:+.3f} ns  {start} -> {end}")
    print("worst endpoints before repair:")
    for line in ends[:10]:
        print("  " + line)
    return 0 if worst >= 0 else 2


if __name__ == "__main__":
    sys.exit(main())
