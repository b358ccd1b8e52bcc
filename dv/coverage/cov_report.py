#!/usr/bin/env python3
"""Line, branch and cover-point report of one block's merged coverage data from its top-level runs."""

import argparse
import glob
import os
import re
import sys

LINE_MIN = 90.0
BRANCH_MIN = 90.0

# arms of if/else, case items and ?: as the simulator's line coverage tags them
ARM_KINDS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}

# the test plans' cover points: every bin or property of these names must be present and hit
LCR_REQUIRED = [
    "cg_sequencer.state.idle", "cg_sequencer.state.agc", "cg_sequencer.state.fll",
    "cg_sequencer.state.pll_acq", "cg_sequencer.state.track", "cg_sequencer.state.holdover",
    "cg_sequencer.transition.idle_agc", "cg_sequencer.transition.agc_fll",
    "cg_sequencer.transition.fll_pll_acq", "cg_sequencer.transition.pll_acq_track",
    "cg_sequencer.transition.reacquire_pll_acq", "cg_sequencer.transition.reacquire_track",
    "cg_sequencer.transition.hold_from_fll", "cg_sequencer.transition.hold_from_pll_acq",
    "cg_sequencer.transition.hold_from_track", "cg_sequencer.transition.return_fll",
    "cg_sequencer.transition.return_pll_acq", "cg_sequencer.transition.return_track",
    "cg_sequencer.transition.hold_limit",
    "cg_loop.gear.auto_acq", "cg_loop.gear.auto_trk", "cg_loop.gear.forced_acq",
    "cg_loop.gear.forced_trk", "cg_loop.detector.tanh", "cg_loop.detector.linear",
] + [f"cg_output.level.level[{n}]" for n in range(9)] + [
    "c_one_beat", "c_two_beats", "c_drop", "c_missing_beat", "c_commit_held_write",
    "c_segment_on_time", "c_segment_late", "c_push_refused", "c_fll_handoff", "c_clamp_high",
    "c_clamp_low", "c_fade_start", "c_fade_end", "c_lock_gained", "c_lock_lost",
    "c_slip_positive", "c_slip_negative",
]

LFE_REQUIRED = [
    f"cg_sequencer.state.{state}" for state in ("idle", "level", "t_acq", "t_track", "holdover")
] + [
    f"cg_sequencer.transition.{step}" for step in (
        "idle_level", "level_idle", "level_acq", "acq_track", "acq_hold", "acq_idle",
        "track_acq", "track_hold", "track_idle", "hold_acq", "hold_track", "hold_idle")
] + [
    "cg_mode.mode.single", "cg_mode.mode.dual", "cg_mode.mode.frozen",
] + [
    f"cg_mode.change.{change}" for change in (
        "single_dual", "single_frozen", "dual_single", "dual_frozen", "frozen_single",
        "frozen_dual")
] + [
    f"cg_step.{point}.{value}" for point in ("setting", "at_limit")
    for value in ("one", "two", "three")
] + [
    "c_enable_over_fade", "c_enable_over_lock_loss", "c_reacquire_over_fade",
    "c_reacquire_over_lock_loss", "c_fade_over_lock_loss", "c_hold_limit", "c_singular_reinit",
    "c_gate_open",
] + [
    f"c_count_{name}" for name in (
        "missing", "lock_loss", "fade", "singular", "clip_xi", "clip_xq", "clip_yi", "clip_yq",
        "sat_x", "sat_y")
]

# Each block counts its own rtl/PREFIX_*.v files and the shared modules its file list
# names, and reads the cover points of its own cover module only.
BLOCKS = {
    "lcr": {"prefix": "lcr_", "filelist": "rtl/lcr.f", "cover": "dv/coverage/lcr_cover.sv",
            "required": LCR_REQUIRED},
    "lfe": {"prefix": "lfe_", "filelist": "rtl/lfe.f", "cover": "dv/coverage/lfe_cover.sv",
            "required": LFE_REQUIRED},
}

POINT_RE = re.compile(r"^C '(.*)' (\d+)$")


class Failure(Exception):
    pass


def parse_ranges(text):
    lines = set()
    for part in text.split(","):
        if "-" in part:
            first, last = part.split("-")
            lines.update(range(int(first), int(last) + 1))
        elif part:
            lines.add(int(part))
    return lines


def read_points(path):
    """Yield the key fields and count of every point of a .dat file."""
    if not os.path.isfile(path):
        raise Failure(f"coverage data {path} is missing")
    with open(path, encoding="utf-8", errors="replace") as data:
        first = data.readline()
        if not first.startswith("# SystemC::Coverage"):
            raise Failure(f"{path} is not coverage data")
        for number, text in enumerate(data, start=2):
            text = text.rstrip("\n")
            if not text:
                continue
            match = POINT_RE.match(text)
            if not match:
                raise Failure(f"{path}:{number}: cannot parse '{text[:80]}'")
            fields = {}
            for item in match.group(1).split("\x01")[1:]:
                key, _, value = item.partition("\x02")
                fields[key] = value
            yield fields, int(match.group(2))


def read_exclusions(path, root):
    """Rules as [file, lines or None, kind or None, reason, uses]; a bad line is a failure."""
    if not os.path.isfile(path):
        raise Failure(f"exclusion file {path} is missing")
    rules = []
    with open(path, encoding="utf-8") as rules_file:
        for number, text in enumerate(rules_file, start=1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            fields = [field.strip() for field in text.split("|")]
            if len(fields) != 4 or not all(fields):
                raise Failure(f"{path}:{number}: expected 'file[:line[-line]] | kind | text | reason'")
            where, kind, fingerprint, reason = fields
            name, _, span = where.partition(":")
            if not os.path.isfile(os.path.join(root, name)):
                raise Failure(f"{path}:{number}: {name} does not exist")
            if span:
                match = re.fullmatch(r"(\d+)(?:-(\d+))?", span)
                if not match:
                    raise Failure(f"{path}:{number}: bad line or range '{span}'")
                first = int(match.group(1))
                last = int(match.group(2) or first)
                with open(os.path.join(root, name), encoding="utf-8") as source:
                    source_lines = source.read().split("\n")
                # the text guards against a rule left behind when the source moved
                if last < first or last > len(source_lines) or fingerprint not in source_lines[first - 1]:
                    raise Failure(f"{path}:{number}: {name}:{first} does not contain '{fingerprint}'")
                lines = range(first, last + 1)
            else:
                lines = None
                if kind != "*" or fingerprint != "*":
                    raise Failure(f"{path}:{number}: a whole-file rule takes '* | *'")
            if kind != "*" and kind not in ARM_KINDS | {"line"}:
                raise Failure(f"{path}:{number}: unknown kind '{kind}'")
            rules.append([name, lines, None if kind == "*" else kind, reason, 0])
    return rules


def excluded(rules, name, line, kind):
    for rule in rules:
        if rule[0] == name and (rule[1] is None or line in rule[1]) and rule[2] in (None, kind):
            rule[4] += 1
            return True
    return False


def run_status(log):
    """Pass when the run exited 0, printed PASS and reported no failure or error."""
    if not os.path.isfile(log):
        return "no log"
    with open(log, encoding="utf-8", errors="replace") as text:
        content = text.read()
    status = re.search(r"^exit (\d+)$", content, re.M)
    if not status:
        return "no exit status"
    if status.group(1) != "0":
        return f"exit {status.group(1)}"
    problem = re.search(r"^(MISMATCH|FAIL).*$|%Error.*$", content, re.M)
    if problem:
        return problem.group(0)[:110]
    if not re.search(r"^PASS", content, re.M):
        return "no PASS line"
    return None


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("data", help="merged coverage data (.dat)")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--runs", nargs="*", default=[], help="run names, each with NAME.log")
    parser.add_argument("--log-dir", default=".")
    parser.add_argument("--block", default="lcr", choices=sorted(BLOCKS))
    parser.add_argument("--filelist", help="the RTL file list that was built, if not the block's own")
    parser.add_argument("--root", default=".")
    args = parser.parse_args()
    block = BLOCKS[args.block]
    filelist_name = args.filelist or block["filelist"]
    required = block["required"]

    passed = failed = 0

    def check(ok, text):
        nonlocal passed, failed
        print(f"{'PASS' if ok else 'FAIL'} {text}")
        if ok:
            passed += 1
        else:
            failed += 1

    # runs
    print("Runs")
    for run in args.runs:
        problem = run_status(os.path.join(args.log_dir, run + ".log"))
        check(problem is None, f"run {run}" + (f": {problem}" if problem else ""))

    try:
        rules = read_exclusions(args.exclusions, args.root)
        own = {os.path.relpath(path, args.root)
               for path in glob.glob(os.path.join(args.root, "rtl", block["prefix"] + "*.v"))}
        if not own:
            raise Failure(f"no rtl/{block['prefix']}*.v files")
        with open(os.path.join(args.root, filelist_name), encoding="utf-8") as filelist:
            built = {os.path.normpath(word) for word in filelist.read().split() if word.endswith(".v")}
        shared = {name for name in built
                  if name.startswith("rtl/") and os.path.isfile(os.path.join(args.root, name))}
        rtl_files = sorted(own | shared)
        lines = {}
        arms = {}
        covers = {}
        for fields, count in read_points(args.data):
            name = os.path.normpath(fields.get("f", ""))
            kind = fields.get("t")
            if kind in ("user", "covergroup"):
                if name != block["cover"]:
                    continue
                label = fields.get("h", "") if kind == "covergroup" else fields.get("o", "")
                covers[label] = covers.get(label, 0) + count
                continue
            if kind not in ("line", "branch") or name not in rtl_files:
                continue
            line = int(fields["l"])
            if fields.get("o") in ARM_KINDS:
                key = (name, line, fields["n"], fields["o"])
                arms[key] = arms.get(key, 0) + count
            for statement in parse_ranges(fields.get("S", "")):
                key = (name, statement)
                lines[key] = max(lines.get(key, 0), count)
    except (Failure, KeyError, ValueError, OSError) as error:
        check(False, f"coverage data: {error}")
        print(f"{passed} passed, {failed} failed")
        return 1

    # per-file table
    table = {name: [0, 0, 0, 0, 0, 0] for name in rtl_files}
    missed_lines = {}
    missed_arms = {}
    for (name, line), count in lines.items():
        if excluded(rules, name, line, "line"):
            table[name][4] += 1
            continue
        table[name][1] += 1
        if count:
            table[name][0] += 1
        else:
            missed_lines.setdefault(name, []).append(line)
    for (name, line, _, kind), count in arms.items():
        if excluded(rules, name, line, kind):
            table[name][5] += 1
            continue
        table[name][3] += 1
        if count:
            table[name][2] += 1
        else:
            missed_arms.setdefault(name, []).append(f"{line}:{kind}")

    print(f"\nLine and branch coverage of rtl/{block['prefix']}*.v and the shared modules of "
          f"{filelist_name} (excluded points in brackets)")
    print(f"{'file':28s} {'lines':>15s} {'%':>6s} {'branches':>15s} {'%':>6s}")
    totals = [0, 0, 0, 0]
    empty = []
    for name in rtl_files:
        row = table[name]
        if row[1] + row[3] + row[4] + row[5] == 0:
            empty.append(name)
        for index in range(4):
            totals[index] += row[index]
        if row[1] + row[3] == 0:
            print(f"{name:28s} {'excluded':>15s}")
            continue
        line_text = f"{percent(row[0], row[1]):6.1f}" if row[1] else f"{'-':>6s}"
        branch_text = f"{percent(row[2], row[3]):6.1f}" if row[3] else f"{'-':>6s}"
        print(f"{name:28s} {row[0]:6d}/{row[1]:<5d}[{row[4]}] {line_text} "
              f"{row[2]:6d}/{row[3]:<5d}[{row[5]}] {branch_text}")
    line_pct = percent(totals[0], totals[1])
    branch_pct = percent(totals[2], totals[3])
    print(f"{'total':28s} {totals[0]:6d}/{totals[1]:<8d} {line_pct:6.1f} "
          f"{totals[2]:6d}/{totals[3]:<8d} {branch_pct:6.1f}")

    print("\nUncovered lines and branch arms")
    for name in rtl_files:
        if name in missed_lines or name in missed_arms:
            print(f"  {name}: lines {', '.join(map(str, sorted(missed_lines.get(name, [])))) or '-'}")
            print(f"  {' ' * len(name)}  arms {', '.join(missed_arms.get(name, [])) or '-'}")

    print("\nCover points")
    for label in required:
        if label not in covers:
            print(f"  missing  {label}")
        else:
            print(f"  {'hit' if covers[label] else 'MISSED':7s}  {label} ({covers[label]})")
    for label in sorted(set(covers) - set(required)):
        print(f"  extra    {label} ({covers[label]})")

    print("\nChecks")
    for name in rtl_files:
        if name not in built:
            check(False, f"{name} is not in {filelist_name}, so it was not simulated")
    for name in empty:
        if name in built:
            print(f"note {name} holds no statement or branch that is counted")
    for rule in rules:
        if rule[4] == 0 and rule[0] in rtl_files:
            span = f"{rule[1].start}-{rule[1].stop - 1}" if rule[1] else "*"
            check(False, f"exclusion of {rule[0]}:{span} matched no point")
    check(line_pct >= LINE_MIN, f"line coverage {line_pct:.1f} % (at least {LINE_MIN:.0f} %)")
    check(branch_pct >= BRANCH_MIN,
          f"branch coverage {branch_pct:.1f} % (at least {BRANCH_MIN:.0f} %)")
    hit = sum(1 for label in required if covers.get(label, 0) > 0)
    check(hit == len(required), f"cover points {hit} of {len(required)} hit")
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
