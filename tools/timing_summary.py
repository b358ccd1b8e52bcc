#!/usr/bin/env python3
"""Summarize a synthesis run: cells, area, setup slack and the worst endpoints."""
import re
import sys
from pathlib import Path


def main() -> int:
    report_dir = Path(sys.argv[1])
    log = (report_dir / "synth.log").read_text()
    estimate = re.search(
        r"\[FLOW-040\] (\d+) cells, (\d+) of them registers, area ([\d.]+); "
        r"the clock of ([\d.]+) ns is (met with|missed by) ([\d.]+) ns", log)
    if estimate is None:
        print("timing summary: no FLOW-040 line in synth.log, so the run did not finish")
        return 1
    cells, registers, area, period, verdict, margin = estimate.groups()
    slack = float(margin) if verdict == "met with" else -float(margin)
    print(f"cells {cells}, registers {registers}, area {area} um2")
    print(f"clock {period} ns, setup slack {slack:+.2f} ns by the layout estimate")
    ends = (report_dir / "paths_end.txt").read_text().splitlines()
    if not ends:
        print("timing summary: paths_end.txt is empty")
        return 1
    print("worst endpoints before repair:")
    for line in ends[:10]:
        print("  " + line)
    return 0 if slack >= 0 else 2


if __name__ == "__main__":
    sys.exit(main())
