#!/usr/bin/env python3
"""Deliberate one-line RTL faults: draw them into the table, and run them against the tests."""
import argparse
import concurrent.futures
import csv
import os
import re
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
FIELDS = ["id", "unit", "kind", "file", "line", "old", "new", "test"]

UNIT_FILES = {
    "ingress": ["rtl/lcr_ingress.v"],
    "agc": ["rtl/lcr_agc.v"],
    "nco_rot": ["rtl/lcr_nco_rot.v", "rtl/lcr_lane_phase.v", "rtl/lcr_rotator.v"],
    "pll": ["rtl/lcr_pll.v", "rtl/lcr_pll_error.v", "rtl/lcr_pll_det.v", "rtl/lcr_pll_filter.v",
            "rtl/lcr_pll_comp.v", "rtl/lcr_pll_loop.v", "rtl/lcr_pll_branch.v",
            "rtl/lcr_pll_rows.v", "rtl/lcr_pll_seq.v"],
    "decide": ["rtl/lcr_decide.v", "rtl/lcr_lockdet.v", "rtl/lcr_lock_compare.v",
               "rtl/lcr_obuf.v"],
    "csr": ["rtl/lcr_csr.v"],
    "fll": ["rtl/lcr_fll.v", "rtl/lcr_fll_pair.v", "rtl/lcr_fll_group.v", "rtl/lcr_fll_window.v",
            "rtl/lcr_fll_gate.v", "rtl/lcr_fll_cordic.v"],
    "doppler": ["rtl/lcr_doppler.v"],
}

# The fixed operator list, tried in this order; the first that applies to a line is used.
OPERATORS = [
    ("==", r"(?<![=!<>])==(?!=)", "!="),
    ("!=", r"!=(?!=)", "=="),
    ("&&", r"&&", "||"),
    ("||", r"\|\|", "&&"),
    (">=", r"(?<![>])>=", ">"),
    ("<", r"(?<![<])<(?![<=])", "<="),
    (">", r"(?<![->])>(?![>=])", ">="),
    (">>>", r">>>", ">>"),
    ("+", r"(?<=\s)\+(?=\s)", "-"),
    ("-", r"(?<=\s)-(?=\s)", "+"),
    ("1'b1", r"1'b1", "1'b0"),
    ("1'b0", r"1'b0", "1'b1"),
    ("!", r"!(?!=)", ""),
]

CONTROL_WORDS = re.compile(
    r"\b(if|case|state|valid|ready|count|cnt|enable|commit|clear|lock|busy|full|empty|"
    r"push|pop|gap|first|req|ack|hold|fade|restart|run|done|pending|drop)\w*", re.IGNORECASE)
CONSTANT_LOAD = re.compile(r"^\s*[\w\[\]\.:+*-]+\s*<=\s*(\{[^;]*\{\s*1'b[01]\s*\}\s*\}|\d*'[bdh][0-9a-fA-F_]+|\d+|[A-Z_][A-Z0-9_]*(\[[^\]]*\])?)\s*;\s*$")
SKIP = re.compile(r"^\s*(//|input\b|output\b|localparam\b|parameter\b|module\b|endmodule\b|"
                  r"`include|/\*|\*)")


def candidates(unit):
    lines = []
    for name in UNIT_FILES[unit]:
        path = ROOT / name
        if not path.exists():
            continue
        for number, text in enumerate(path.read_text().splitlines(), start=1):
            code = text.split("//")[0]
            if SKIP.match(text) or not code.strip():
                continue
            if re.match(r"^\s*(reg|wire|integer|genvar)\b[^=]*;\s*$", code):
                continue
            # reset branches, constant loads and generate structure make no useful fault
            if "rst_n" in code or CONSTANT_LOAD.match(code) or re.search(r"begin\s*:", code):
                continue
            mutation = mutate(code)
            if mutation is None:
                continue
            kind = "control" if CONTROL_WORDS.search(code) else "data"
            lines.append((name, number, text, kind))
    return lines


def mutate(text):
    for _name, pattern, replacement in OPERATORS:
        match = re.search(pattern, text)
        if match:
            return text[:match.start()] + replacement + text[match.end():]
    return None


def shuf(items, count):
    if not items or count <= 0:
        return []
    data = "\n".join(str(index) for index in range(len(items))) + "\n"
    result = subprocess.run(["shuf", "-n", str(count)], input=data, capture_output=True,
                            text=True, check=True)
    return [items[int(value)] for value in result.stdout.split()]


def read_table():
    if not TABLE.exists():
        return []
    with TABLE.open() as handle:
        rows = [line for line in handle if not line.startswith("#")]
    return list(csv.DictReader(rows, delimiter="\t"))


def write_table(rows):
    TABLE.parent.mkdir(parents=True, exist_ok=True)
    with TABLE.open("w", newline="") as handle:
        handle.write("# Deliberate test bugs: each row is a one-line fault that the named test must\n")
        handle.write("# catch. A row is applied to a copy of rtl/ in build/mutants, never to the product.\n")
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        for row in rows:
            writer.writerow(row)


def draw(args):
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    next_id = max([int(row["id"]) for row in rows], default=0) + 1
    for unit in args.units:
        pool = [item for item in candidates(unit) if (item[0], str(item[1])) not in taken]
        control = [item for item in pool if item[3] == "control"]
        data = [item for item in pool if item[3] == "data"]
        half = args.per_unit // 2
        picked = shuf(control, args.per_unit - half) + shuf(data, half)
        for name, number, text, kind in picked:
            rows.append({"id": str(next_id), "unit": unit, "kind": kind, "file": name,
                         "line": str(number), "old": text.strip(),
                         "new": mutate(text.split("//")[0]).strip(), "test": args.test})
            next_id += 1
    write_table(rows)
    print(f"{len(rows)} rows in {TABLE.relative_to(ROOT)}")
    return 0


def apply_copy(row, folder):
    if folder.exists():
        shutil.rmtree(folder)
    shutil.copytree(ROOT / "rtl", folder / "rtl")
    path = folder / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        # the line may have moved since the draw: take it where it is now, if it is unique
        matches = [number for number, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) != 1:
            return "line gone"
        index = matches[0]
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    filelist = (ROOT / "rtl" / "lcr.f").read_text().replace("rtl/", f"{folder}/rtl/")
    filelist = filelist.replace(f"+incdir+{folder}/rtl/include", "+incdir+rtl/include")
    (folder / "lcr.f").write_text(filelist)
    tb_list = (ROOT / "dv" / "tb" / "lcr_tb.f").read_text().replace("rtl/lcr.f", f"{folder}/lcr.f")
    (folder / "lcr_tb.f").write_text(tb_list)
    try:
        builds = subprocess.run(["verilator", "--lint-only", "-Wno-fatal", "-Irtl/include", "-f",
                                 str(folder / "lcr.f"), "--top-module", "lcr_top"],
                                cwd=ROOT, capture_output=True, text=True, timeout=120)
    except subprocess.TimeoutExpired:
        return "no build"
    return "ok" if builds.returncode == 0 else "no build"


def run_one(row, timeout):
    folder = ROOT / "build" / "mutants" / row["id"]
    state = apply_copy(row, folder)
    if state != "ok":
        return row["id"], state, ""
    runs = row["test"].split()
    for run in runs:
        if run == "eqy":
            state = run_eqy(row, folder, timeout)
            return row["id"], state, run
        if run.startswith("formal_"):
            state = run_formal(run[len("formal_"):], folder, timeout)
            if state != "survived":
                return row["id"], state, run
            continue
        command = test_command(run, folder)
        try:
            result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True,
                                    timeout=timeout)
        except subprocess.TimeoutExpired:
            return row["id"], "time-out", run
        if result.returncode != 0:
            return row["id"], "killed", run
    return row["id"], "survived", ""


def test_command(run, folder):
    if run == "pll_unit":
        text = (ROOT / "dv" / "tb" / "unit" / "lcr_pll_tb.f").read_text()
        (folder / "lcr_pll_tb.f").write_text(text.replace("rtl/lcr.f", f"{folder}/lcr.f"))
        return ["make", "-s", "--no-print-directory", "test-pll-unit",
                f"PLL_UNIT_FILELIST={folder}/lcr_pll_tb.f", f"PLL_UNIT_BUILD={folder}/pll_unit"]
    if run == "fll_unit":
        text = (ROOT / "dv" / "tb" / "unit" / "lcr_fll_tb.f").read_text()
        text = re.sub(r"^rtl/(?!include)", f"{folder}/rtl/", text, flags=re.MULTILINE)
        (folder / "lcr_fll_tb.f").write_text(text)
        return ["make", "-s", "--no-print-directory", "test-fll-unit",
                f"FLL_UNIT_FILELIST={folder}/lcr_fll_tb.f", f"FLL_UNIT_BUILD={folder}/fll_unit"]
    settings = subprocess.run(["make", "-s", "--no-print-directory", f"print-run-{run}"],
                              cwd=ROOT, capture_output=True, text=True).stdout.split()
    return ["make", "-s", "--no-print-directory", "sim", *settings,
            f"TB_FILELIST={folder}/lcr_tb.f", f"TB_BUILD={folder}/tb"]


# modules that a mutated module reads, for the equivalence proof
EQY_DEPENDS = {
    "lcr_rotator": ["rtl/lcr_sincos_rom.v"],
    "lcr_lockdet": ["rtl/lcr_commit_reg.v", "rtl/lcr_lock_compare.v"],
}


def run_eqy(row, folder, timeout):
    """Prove the mutated module equal to the original at its ports."""
    module = Path(row["file"]).stem
    work = folder / "eqy"
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    depends = " ".join(str(ROOT / name) for name in EQY_DEPENDS.get(module, []))
    sections = []
    for side, source in (("gold", ROOT / row["file"]), ("gate", folder / row["file"])):
        sections.append(f"[{side}]\nread_verilog -sv -I {ROOT}/rtl/include {source} {depends}\n"
                        f"prep -top {module}\nmemory_map\nopt_clean\n")
    sections.append("[strategy sby]\nuse sby\ndepth 2\nengine smtbmc yices\n")
    (work / "check.eqy").write_text("\n".join(sections))
    try:
        subprocess.run(["eqy", "-f", "check.eqy"], cwd=work, capture_output=True, text=True,
                       timeout=timeout)
    except subprocess.TimeoutExpired:
        return "time-out"
    return "equal" if (work / "check" / "PASS").exists() else "not proved"


def run_formal(job, folder, timeout):
    work = folder / "formal"
    work.mkdir(parents=True, exist_ok=True)
    shutil.copy(ROOT / "dv" / "formal" / f"{job}_formal.sv", work)
    text = (ROOT / "dv" / "formal" / f"{job}.sby").read_text()
    text = text.replace("../../rtl/include/", f"{ROOT}/rtl/include/")
    text = text.replace("../../rtl/", f"{folder}/rtl/")
    (work / f"{job}.sby").write_text(text)
    out = work / "out"
    try:
        subprocess.run(["sby", "-f", f"{job}.sby", "-d", str(out)], cwd=work,
                       capture_output=True, text=True, timeout=timeout)
    except subprocess.TimeoutExpired:
        return "time-out"
    status = (out / "status").read_text() if (out / "status").exists() else ""
    if status.startswith("PASS"):
        return "survived"
    return "killed" if status.startswith("FAIL") else "undecided"


def read_waivers():
    path = TABLE.parent / "waivers.txt"
    if not path.exists():
        return set()
    waived = set()
    for line in path.read_text().splitlines():
        if line.strip() and not line.startswith("#"):
            ident, _, reason = line.partition(":")
            if not reason.strip():
                raise SystemExit(f"waiver {ident} has no reason")
            waived.add(ident.strip())
    if len(waived) > 2:
        raise SystemExit("more than two mutants are waived")
    return waived


def run(args):
    rows = [row for row in read_table()
            if (not args.units or row["unit"] in args.units) and (not args.ids or row["id"] in args.ids)]
    if not rows:
        print("no mutant rows selected")
        return 1
    results = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for ident, state, test in pool.map(lambda row: run_one(row, args.timeout), rows):
            results[ident] = (state, test)
    good = 0
    for row in rows:
        state, test = results[row["id"]]
        good += state in ("killed", "equal")
        print(f"mutant {row['id']:>3} {row['unit']:<8} {row['kind']:<7} {state:<10} {test}")
    waived = read_waivers()
    failed = [row["id"] for row in rows
              if results[row["id"]][0] not in ("killed", "equal") and row["id"] not in waived]
    for ident in sorted(waived, key=int):
        print(f"mutant {ident:>3} waived, see dv/mutants/waivers.txt")
    print(f"{good} passed, {len(failed)} failed")
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("--units", nargs="+", required=True, choices=sorted(UNIT_FILES))
    draw_parser.add_argument("--per-unit", type=int, default=4)
    draw_parser.add_argument("--test", default="smoke_1 errors_1 latency_1 reset_1 pullin_5")
    run_parser = sub.add_parser("run")
    run_parser.add_argument("--units", nargs="*", default=[])
    run_parser.add_argument("--ids", nargs="*", default=[])
    run_parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    run_parser.add_argument("--timeout", type=int, default=600)
    args = parser.parse_args()
    return draw(args) if args.command == "draw" else run(args)


if __name__ == "__main__":
    sys.exit(main())
