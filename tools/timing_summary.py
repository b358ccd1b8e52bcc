#!/usr/bin/env python3
"""Summarize a synthesis run: cells per unit, area and setup slack by path class."""
import os
import re
import sys
from pathlib import Path

FLOW_040 = re.compile(
    r"\[FLOW-040\] (\d+) cells, (\d+) of them registers, area ([\d.]+); "
    r"the clock of ([\d.]+) ns is (met with|missed by) ([\d.]+) ns")
ESTIMATE_PATH = re.compile(
    r"Path from (\S+) to (\S+): starts at (-?[\d.]+), arrives at (-?[\d.]+), "
    r"is needed at (-?[\d.]+), slack (-?[\d.]+)$")
ESTIMATE_MODULE = re.compile(r"Module (\S+): period ")
IDEAL_END = re.compile(r"Endpoint (\S+), slack (-?[\d.]+), from (\S+)$")

# netlist lines
INSTANCE = re.compile(r"\s+(sg13g2_\w+)\s+(\\\S+|\w+)\s+\($")
CONNECTION = re.compile(r"\s+\.(\w+)\((.*)\),?$")
LIB_CELL = re.compile(r"\s*cell\s*\(\"?(\w+)\"?\)\s*\{")
LIB_PIN = re.compile(r"\s*pin\s*\(\"?(\w+)\"?\)\s*\{")
LIB_DIRECTION = re.compile(r"\s*direction\s*:\s*\"?(\w+)\"?\s*;")
LIB_STATE = re.compile(r"\s*(ff|latch)\s*\(")

# units of lcr_top by instance name, the PLL split into its detectors, its loop filter
# and the rest
UNITS = {"u_ingress": "lcr_ingress", "u_agc": "lcr_agc", "u_doppler": "lcr_doppler",
         "u_nco_rot": "lcr_nco_rot", "u_fll": "lcr_fll", "u_pll": "lcr_pll",
         "u_decide": "lcr_decide", "u_csr": "lcr_csr"}
PLL_PARTS = [("lcr_pll_det", re.compile(r"u_pll[./]u_error[./]g_lane\[\d+\]\.u_det[./]")),
             ("lcr_pll_loop", re.compile(r"u_pll[./]u_filter[./]u_loop[./]"))]
GLUE = "top glue"

# units of lfe_top, which has no path classes of its own
LFE_UNITS = {"u_ingress": "lfe_ingress", "u_level": "lfe_level", "u_timing": "lfe_timing",
             "u_pol": "lfe_pol", "u_cma": "lfe_cma", "u_egress": "lfe_egress",
             "u_csr": "lfe_csr"}

SEP = r"[./]"
LOOP_START = re.compile(rf"u_pll{SEP}u_filter{SEP}u_loop{SEP}pll_(delta|dq_one|dq_two|dq_flip)\[")
LOOP_END = re.compile(rf"u_pll{SEP}u_filter{SEP}u_loop{SEP}pll_(delta|dv|nu)\[")
DET_START = re.compile(rf"u_nco_rot{SEP}g_lane\[\d+\]\.rotator{SEP}rot_data_s5\[")
DET_END = re.compile(rf"u_pll{SEP}u_error{SEP}g_lane\[\d+\]\.u_det{SEP}pll_eps_s6\[")


class ReportError(Exception):
    pass


def read_library(path):
    """Output pins of every cell, and the cells that hold state."""
    outputs, state = {}, set()
    cell = pin = None
    for line in path.read_text().splitlines():
        match = LIB_CELL.match(line)
        if match:
            cell, pin = match.group(1), None
            outputs[cell] = set()
            continue
        match = LIB_PIN.match(line)
        if match and cell:
            pin = match.group(1)
            continue
        match = LIB_DIRECTION.match(line)
        if match and cell and pin and match.group(1) == "output":
            outputs[cell].add(pin)
            continue
        if LIB_STATE.match(line) and cell:
            state.add(cell)
    return outputs, state


def unit_of(name, units):
    name = name.lstrip("\\")
    unit = units.get(re.split(r"[./]", name, maxsplit=1)[0])
    if unit is None:
        return GLUE
    if unit == "lcr_pll":
        for part, pattern in PLL_PARTS:
            if pattern.match(name):
                return part
    return unit


def unit_cells(netlist, library, units):
    """Cells of each unit. Registers belong to the unit their name starts with. Logic
    between registers has no such name, so a gate counts with the unit whose registers
    it feeds, the unit of most of its readers where they differ, and top glue where it
    feeds output ports only."""
    outputs, state = read_library(library)
    cells = {}
    drives, reads = {}, {}
    name = None
    for number, line in enumerate(netlist.read_text().splitlines(), 1):
        match = INSTANCE.match(line)
        if match:
            kind, name = match.groups()
            if kind not in outputs:
                raise ReportError(f"{netlist.name} line {number}: {kind} is not in the library")
            cells[name] = kind
            continue
        if name is None:
            continue
        if line.strip() == ");":
            name = None
            continue
        match = CONNECTION.match(line)
        if match is None:
            raise ReportError(f"{netlist.name} line {number} not understood: {line.strip()}")
        pin, net = match.group(1), match.group(2).strip()
        if pin in outputs[cells[name]]:
            drives.setdefault(name, []).append(net)
        else:
            reads.setdefault(net, []).append(name)
    if not cells:
        raise ReportError(f"{netlist.name}: no cells")

    unit = {c: unit_of(c, units) for c, kind in cells.items() if kind in state}
    pending = [c for c, kind in cells.items() if kind not in state]
    while pending:
        cell = pending.pop()
        if cell in unit:
            continue
        readers = [r for net in drives.get(cell, []) for r in reads.get(net, [])]
        waiting = [r for r in readers if r not in unit]
        if waiting:
            pending.append(cell)
            pending.extend(waiting)
            continue
        votes = {}
        for reader in readers:
            votes[unit[reader]] = votes.get(unit[reader], 0) + 1
        unit[cell] = min(votes, key=lambda u: (-votes[u], u)) if votes else GLUE

    counts = {}
    for cell in cells:
        counts[unit[cell]] = counts.get(unit[cell], 0) + 1
    return counts, len(cells)


def read_estimate(path, top):
    """Paths of the estimate's section for the top module. Modules built apart have
    sections of their own, which the top's paths already cross."""
    paths, module, sections = [], None, []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        section = ESTIMATE_MODULE.match(line)
        if section:
            module = section.group(1)
            sections.append(module)
            continue
        if not line.startswith("Path from"):
            continue
        match = ESTIMATE_PATH.match(line)
        if match is None or module is None:
            raise ReportError(f"{path.name} line {number} not understood: {line}")
        if module == top:
            paths.append((float(match.group(6)), match.group(1), match.group(2)))
    if not paths:
        raise ReportError(f"{path.name}: no paths of {top}")
    return paths, [m for m in sections if m != top]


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


def read_run(report_dir, netlist, library, units, top, cells):
    """Cells by unit, the estimate's paths and the worst endpoints of one run, with the
    netlist's cell count checked against the run's."""
    counts, netlist_cells = unit_cells(netlist, library, units)
    paths, apart = read_estimate(report_dir / "estimate.txt", top)
    ends = (report_dir / "paths_end.txt").read_text().splitlines()
    if not ends:
        raise ReportError("paths_end.txt is empty")
    if netlist_cells != int(cells):
        raise ReportError(f"the netlist holds {netlist_cells} cells, the run reports {cells}")
    return counts, paths, apart, ends


def summary_lfe(report_dir, netlist, library, cells, registers, area, period, worst):
    """looper-FE: cells by unit, the latest paths of the estimate, the worst endpoints."""
    try:
        counts, paths, apart, ends = read_run(report_dir, netlist, library, LFE_UNITS,
                                              "lfe_top", cells)
    except (ReportError, OSError) as error:
        print(f"timing summary: {error}")
        return 1
    print(f"cells {cells}, registers {registers}, area {area} um2")
    print("cells by unit, gates counted with the unit whose registers they feed:")
    for unit in list(LFE_UNITS.values()) + [GLUE]:
        print(f"  {unit:<22} {counts.get(unit, 0):>8}")
    missing = [u for u in LFE_UNITS.values() if counts.get(u, 0) == 0]
    if missing:
        print(f"timing summary: no cells found for {', '.join(missing)}")
        return 1
    print(f"setup slack at {period} ns by the layout estimate, after repair:")
    print(f"  worst overall          {worst:+.3f} ns")
    if apart:
        print(f"  (modules built apart, with sections of their own: {', '.join(apart)})")
    print("latest paths of the estimate:")
    for slack, start, end in sorted(paths)[:4]:
        print(f"  {slack:+.3f} ns  {start} -> {end}")
    print("worst endpoints before repair:")
    for line in ends[:10]:
        print("  " + line)
    return 0 if worst >= 0 else 2


def main() -> int:
    args = sys.argv[1:]
    top = "lcr_top"
    if "--top" in args:
        at = args.index("--top")
        top = args[at + 1]
        del args[at:at + 2]
    report_dir = Path(args[0])
    netlist = Path(args[1]) if len(args) > 1 else report_dir / f"{top}.v"
    library = (Path(os.environ.get("PDK_ROOT", "")) / "ihp-sg13g2/libs.ref/sg13g2_stdcell/lib"
               / "sg13g2_stdcell_slow_1p08V_125C.lib")
    try:
        log = (report_dir / "synth.log").read_text()
    except OSError as error:
        print(f"timing summary: {error}")
        return 1
    estimate = FLOW_040.search(log)
    if estimate is None:
        print("timing summary: no FLOW-040 line in synth.log, so the run did not finish")
        return 1
    cells, registers, area, period, verdict, margin = estimate.groups()
    worst = float(margin) if verdict == "met with" else -float(margin)
    if top == "lfe_top":
        return summary_lfe(report_dir, netlist, library, cells, registers, area, period, worst)

    try:
        counts, paths, apart, ends = read_run(report_dir, netlist, library, UNITS, top, cells)
        ideal = {name: read_ideal(report_dir / f"ideal_{name}.txt")
                 for name in ("loop", "detector", "other")}
    except (ReportError, OSError) as error:
        print(f"timing summary: {error}")
        return 1

    print(f"cells {cells}, registers {registers}, area {area} um2")
    print("cells by unit, gates counted with the unit whose registers they feed:")
    for unit in list(UNITS.values()) + [GLUE]:
        if unit == "lcr_pll":
            parts = [part for part, _ in PLL_PARTS]
            total = sum(counts.get(u, 0) for u in [unit] + parts)
            print(f"  {unit:<22} {total:>8}")
            for part in parts:
                print(f"    {part:<20} {counts.get(part, 0):>8}")
            print(f"    {'lcr_pll other':<20} {counts.get(unit, 0):>8}")
        else:
            print(f"  {unit:<22} {counts.get(unit, 0):>8}")
    missing = [u for u in UNITS.values() if u != "lcr_pll" and counts.get(u, 0) == 0]
    missing += [part for part, _ in PLL_PARTS if counts.get(part, 0) == 0]
    if missing:
        print(f"timing summary: no cells found for {', '.join(missing)}")
        return 1

    print(f"setup slack at {period} ns by the layout estimate, after repair:")
    print(f"  worst overall          {worst:+.3f} ns")
    if apart:
        print(f"  (modules built apart, with sections of their own: {', '.join(apart)})")
    reg_paths = [p for p in paths if is_register(p[1]) and is_register(p[2])]
    reg_bound = max(p[0] for p in reg_paths) if reg_paths else None
    labels = {"loop": "loop recurrence", "detector": "detector path", "other": "every other path"}
    for name in ("loop", "detector", "other"):
        found = [p for p in paths if path_class(p[1], p[2]) == name]
        found_reg = [p for p in found if p in reg_paths]
        if found:
            slack, start, end = min(found)
            print(f"  {labels[name]:<22} {slack:+.3f} ns  {start} -> {end}")
            if name == "other" and not found_reg and reg_bound is not None:
                print(f"  {'':<22} (other register paths above {reg_bound:+.3f} ns)")
        elif reg_bound is not None:
            print(f"  {labels[name]:<22} above {reg_bound:+.3f} ns, not among the "
                  f"{len(reg_paths)} latest register paths of the estimate")
        else:
            print(f"timing summary: no register paths in estimate.txt for {labels[name]}")
            return 1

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
