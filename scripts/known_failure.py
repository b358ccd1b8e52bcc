#!/usr/bin/env python3
"""Tells whether a run on a known-failure list failed exactly as it is listed."""

import argparse
import re
import sys

UNKNOWN_VALUE = re.compile(r"^ERROR cycle \d+: .*\bunknown\b")
WATCHDOG = re.compile(r"\bwatchdog\b")


def first(lines, pattern):
    for line in lines:
        if pattern.search(line):
            return line
    return None


def judge(log, expected, sim_error, sim_fatal):
    """Returns None for the listed failure, otherwise why the run is not it."""
    if not sim_error or not sim_fatal:
        return "the simulator's error and fatal line patterns were not given"
    expected = expected.strip()
    named = re.match(r"FAIL (\S+): ", expected)
    if not named:
        return "no FAIL line is recorded for this run"
    test = named.group(1)

    try:
        with open(log, encoding="utf-8", errors="replace") as handle:
            lines = handle.read().splitlines()
    except OSError:
        return f"no log {log}"
    if not lines:
        return f"empty log {log}"

    # faults that no listed failure may hide
    mismatches = [line for line in lines if line.startswith("MISMATCH")]
    if mismatches:
        return f"{len(mismatches)} MISMATCH lines, the first: {mismatches[0]}"
    error_pattern = re.compile(sim_error)
    line = first(lines, error_pattern)
    if line is not None:
        return f"the simulator reported an error: {line}"
    line = first(lines, WATCHDOG)
    if line is not None:
        return f"watchdog: {line}"
    line = first(lines, UNKNOWN_VALUE)
    if line is not None:
        return f"unknown value: {line}"

    # the listed failure, then the end of the test
    fails = [number for number, line in enumerate(lines) if line.startswith("FAIL")]
    if not fails:
        passed = any(line.startswith("PASS") for line in lines)
        return "the run passed" if passed else "the log has no FAIL line"
    if lines[fails[0]] != expected:
        return f"first FAIL line differs: {lines[fails[0]]}"
    if any(line.startswith("PASS") for line in lines):
        return "the log has a PASS line beside its FAIL line"

    fatal_pattern = re.compile(sim_fatal)
    fatals = [number for number, line in enumerate(lines) if fatal_pattern.search(line)]
    end = re.compile(sim_fatal + r"\s*test " + re.escape(test) + r" failed$")
    if len(fatals) != 1 or fatals[0] < fails[0] or not end.search(lines[fatals[0]]):
        seen = "; ".join(lines[number] for number in fatals) or "none"
        return f"the run did not stop at the end of test {test} (fatal lines: {seen})"
    return None


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("log")
    parser.add_argument("expected", help="the run's first FAIL line, exactly")
    parser.add_argument("--sim-error", default="",
                        help="regular expression of the simulator's own error lines")
    parser.add_argument("--sim-fatal", default="",
                        help="regular expression of the start of the simulator's $fatal line")
    args = parser.parse_args()

    problem = judge(args.log, args.expected, args.sim_error, args.sim_fatal)
    if problem:
        print(f"not the failure it is listed for: {problem}")
        return 1
    print("failed exactly as listed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
