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
WORK = ROOT / "build" / "mutants"

UNIT_FILES = {
    "ingress": ["rtl/lcr_ingress.v"],
    "agc": ["rtl/lcr_agc.v"],
    "nco_rot": ["rtl/lcr_nco_rot.v", "rtl/lcr_lane_phase.v", "rtl/lcr_rotator.v"],
    "pll": ["rtl/lcr_pll.v", "rtl/lcr_pll_error.v", "rtl/lcr_pll_det.v", "rtl/lcr_pll_filter.v",
            "rtl/lcr_pll_comp.v", "rtl/lcr_pll_loop.v", "rtl/lcr_pll_branch.v",
            "rtl/lcr_pll_digits.v", "rtl/lcr_pll_rows.v", "rtl/lcr_carry_save.v", "rtl/lcr_pll_seq.v"],
    "decide": ["rtl/lcr_decide.v", "rtl/lcr_lockdet.v", "rtl/lcr_lock_compare.v",
               "rtl/lcr_obuf.v"],
    "csr": ["rtl/lcr_csr.v"],
    "fll": ["rtl/lcr_fll.v", "rtl/lcr_fll_pair.v", "rtl/lcr_fll_group.v", "rtl/lcr_fll_window.v",
            "rtl/lcr_fll_gate.v", "rtl/lcr_fll_cordic.v"],
    "doppler": ["rtl/lcr_doppler.v"],
    "lfe_ingress": ["rtl/lfe_ingress.v"],
    "lfe_level": ["rtl/lfe_level.v"],
    "lfe_timing": ["rtl/lfe_timing.v", "rtl/lfe_timing_ted.v", "rtl/lfe_timing_gain.v",
                   "rtl/lfe_timing_loop.v", "rtl/lfe_timing_lock.v", "rtl/lfe_timing_seq.v"],
    "lfe_pol": ["rtl/lfe_pol.v", "rtl/lfe_pol_lane.v"],
    "lfe_cma": ["rtl/lfe_cma.v", "rtl/lfe_cma_input.v", "rtl/lfe_cma_row.v", "rtl/lfe_cma_ref.v",
                "rtl/lfe_cma_sep.v", "rtl/lfe_cma_sing.v", "rtl/lfe_cma_conv.v"],
    "lfe_egress": ["rtl/lfe_egress.v"],
    "lfe_csr": ["rtl/lfe_csr.v", "rtl/lfe_csr_shadow.v"],
}

# Each block has its own file list, top and testbench. A looper-FE row names the CI runs
# of dv/tb/lfe_tb.mk, which share some names with looper-CR's, so the unit decides.
BLOCKS = {
    "lcr": {"filelist": "lcr.f", "top": "lcr_top", "tb_list": "lcr_tb.f"},
    "lfe": {"filelist": "lfe.f", "top": "lfe_top", "tb_list": "lfe_tb.f"},
}


def block_of(row):
    return "lfe" if row["unit"].startswith("lfe_") else "lcr"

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
        if args.kind == "control":
            picked = shuf(control, args.per_unit)
        elif args.kind == "data":
            picked = shuf(data, args.per_unit)
        else:
            picked = shuf(control, args.per_unit - half) + shuf(data, half)
        for name, number, text, kind in picked:
            rows.append({"id": str(next_id), "unit": unit, "kind": kind, "file": name,
                         "line": str(number), "old": text.strip(),
                         "new": mutate(text.split("//")[0]).strip(), "test": args.test})
            next_id += 1
    write_table(rows)
    print(f"{len(rows)} rows in {TABLE.relative_to(ROOT)}")
    return 0


def apply_fault(row, folder):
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
    return "ok"


def apply_copy(row, folder, block_name=None):
    """Copy rtl/ with the row's fault, or as it is when no row is given, and lint the copy."""
    if folder.exists():
        shutil.rmtree(folder)
    shutil.copytree(ROOT / "rtl", folder / "rtl")
    if row is not None:
        state = apply_fault(row, folder)
        if state != "ok":
            return state
    block = BLOCKS[block_name or block_of(row)]
    filelist = (ROOT / "rtl" / block["filelist"]).read_text().replace("rtl/", f"{folder}/rtl/")
    filelist = filelist.replace(f"+incdir+{folder}/rtl/include", "+incdir+rtl/include")
    (folder / block["filelist"]).write_text(filelist)
    tb_list = (ROOT / "dv" / "tb" / block["tb_list"]).read_text()
    tb_list = tb_list.replace(f"rtl/{block['filelist']}", f"{folder}/{block['filelist']}")
    (folder / block["tb_list"]).write_text(tb_list)
    try:
        builds = subprocess.run(["verilator", "--lint-only", "-Wno-fatal", "-Irtl/include", "-f",
                                 str(folder / block["filelist"]), "--top-module", block["top"]],
                                cwd=ROOT, capture_output=True, text=True, timeout=120)
    except subprocess.TimeoutExpired:
        return "no build"
    return "ok" if builds.returncode == 0 else "no build"


def run_one(row, product, timeout):
    """Apply the row and run its tests in order until one fails. A test that does not pass
    on the product is skipped, because it would fail with or without the fault."""
    folder = WORK / row["id"]
    state = apply_copy(row, folder)
    if state != "ok":
        return row["id"], state, ""
    ran = []
    for run in row["test"].split():
        if run == "eqy":
            return row["id"], run_eqy(row, folder, timeout), run
        if product[(block_of(row), run)].result()[1] != "pass":
            continue
        result = run_test(run, folder, block_of(row), timeout)
        if result == "fail":
            return row["id"], "killed", run
        if result != "pass":
            return row["id"], result, run
        ran.append(run)
    return row["id"], ("survived" if ran else "no test"), " ".join(ran)


def run_test(run, folder, block, timeout):
    """One test or proof on the copy in folder: pass, fail, time-out or undecided."""
    if run.startswith("formal_"):
        return run_formal(run[len("formal_"):], folder, timeout)
    try:
        result = subprocess.run(test_command(run, folder, block), cwd=ROOT, capture_output=True,
                                text=True, timeout=timeout)
    except subprocess.TimeoutExpired:
        return "time-out"
    return "pass" if result.returncode == 0 else "fail"


def check_product(block, run, timeout):
    """A test that fails on the product catches nothing, so every named test runs on it too."""
    folder = WORK / f"product_{block}_{run}"
    if apply_copy(None, folder, block) != "ok":
        return (block, run), "no build"
    return (block, run), run_test(run, folder, block, timeout)


def test_command(run, folder, block="lcr"):
    if block == "lfe":
        return ["make", "-s", "--no-print-directory", "lfe-sim", *run_settings(run, block),
                f"LFE_TB_FILELIST={folder}/lfe_tb.f", f"LFE_TB_BUILD={folder}/lfe_tb",
                f"LFE_TB_NAME={run}"]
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
    return ["make", "-s", "--no-print-directory", "sim", *run_settings(run, block),
            f"TB_FILELIST={folder}/lcr_tb.f", f"TB_BUILD={folder}/tb"]


def run_settings(run, block):
    """The make variables of one CI run; a run name the block does not know is an error."""
    table = "LFE_TB_RUN_" if block == "lfe" else "TB_RUN_"
    result = subprocess.run(["make", "-s", "--no-print-directory",
                             f"--eval=print-mutant-run: ; @echo $({table}{run})",
                             "print-mutant-run"], cwd=ROOT, capture_output=True, text=True)
    settings = result.stdout.split()
    if result.returncode != 0 or not settings:
        raise SystemExit(f"{block} has no CI run named {run}")
    return settings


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
    # A looper-FE proof reads every other module of the file list as a black box on both
    # sides, so it covers the module's own logic and matches the box pins like ports.
    # A module with a lane count is proved at 4 lanes, the smallest build, because its
    # partitions grow with the lanes (7,600 for lfe_ingress at 32).
    boxes = ""
    sizing = ""
    if block_of(row) == "lfe":
        listed = (ROOT / "rtl" / BLOCKS["lfe"]["filelist"]).read_text().split()
        boxes = " ".join(str(ROOT / name) for name in listed
                         if name.endswith(".v") and name != row["file"])
        if re.search(r"\bparameter\s+LANES\b", (ROOT / row["file"]).read_text()):
            sizing = f"chparam -set LANES 4 {module}\n"
    sections = []
    for side, source in (("gold", ROOT / row["file"]), ("gate", folder / row["file"])):
        read = f"read_verilog -sv -I {ROOT}/rtl/include {source} {depends}\n"
        if boxes:
            read += f"read_verilog -sv -lib -I {ROOT}/rtl/include {boxes}\n"
        sections.append(f"[{side}]\n{read}{sizing}prep -top {module}\nmemory_map\nopt_clean\n")
    # looper-FE modules split into 800 to 1,500 partitions, which take 15 minutes or more
    # with the sby strategy and under a minute with the sat strategy on all cores.
    if block_of(row) == "lfe":
        sections.append("[strategy sat]\nuse sat\ndepth 2\n")
        command = ["eqy", "-j", str(os.cpu_count() or 2)]
    else:
        sections.append("[strategy sby]\nuse sby\ndepth 2\nengine smtbmc yices\n")
        command = ["eqy"]
    (work / "check.eqy").write_text("\n".join(sections))
    try:
        subprocess.run([*command, "-f", "check.eqy"], cwd=work, capture_output=True, text=True,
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
        return "pass"
    return "fail" if status.startswith("FAIL") else "undecided"


def read_waivers(table):
    """Waived row ids, at most two in each block's rows, each with a reason."""
    path = TABLE.parent / "waivers.txt"
    if not path.exists():
        return set()
    blocks = {row["id"]: block_of(row) for row in table}
    waived = set()
    for line in path.read_text().splitlines():
        if line.strip() and not line.startswith("#"):
            ident, _, reason = line.partition(":")
            if not reason.strip():
                raise SystemExit(f"waiver {ident} has no reason")
            if ident.strip() not in blocks:
                raise SystemExit(f"waiver {ident} names no row of the table")
            waived.add(ident.strip())
    for block in BLOCKS:
        if sum(1 for ident in waived if blocks[ident] == block) > 2:
            raise SystemExit(f"more than two {block} mutants are waived")
    return waived


def run(args):
    global WORK
    WORK = ROOT / args.work
    table = read_table()
    rows = [row for row in table
            if (not args.units or row["unit"] in args.units) and (not args.ids or row["id"] in args.ids)]
    if not rows:
        print("no mutant rows selected")
        return 1
    waived = read_waivers(table)

    # every named test once on the product, beside the faults
    tests = sorted({(block_of(row), run) for row in rows for run in row["test"].split()
                    if run != "eqy"})
    for block, name in tests:
        if not name.startswith("formal_") and name not in ("pll_unit", "fll_unit"):
            run_settings(name, block)
    # The pool takes work in order, so every product check has started before a row waits
    # on one.
    results = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        product = {key: pool.submit(check_product, *key, args.timeout) for key in tests}
        for ident, state, test in pool.map(lambda row: run_one(row, product, args.timeout), rows):
            results[ident] = (state, test)

    for (block, name), check in product.items():
        if check.result()[1] != "pass":
            print(f"test {name} of {block} does not pass on the product: {check.result()[1]}, so it is skipped")
    good = 0
    failed = []
    for row in rows:
        state, test = results[row["id"]]
        ok = state in ("killed", "equal")
        good += ok
        if not ok and row["id"] not in waived:
            failed.append(row["id"])
        print(f"mutant {row['id']:>3} {row['unit']:<11} {row['kind']:<7} {state:<10} {test}")
    for ident in sorted(waived & {row["id"] for row in rows}, key=int):
        print(f"mutant {ident:>3} waived, see dv/mutants/waivers.txt")
    print(f"{good} passed, {len(failed)} failed")
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("--units", nargs="+", required=True, choices=sorted(UNIT_FILES))
    draw_parser.add_argument("--per-unit", type=int, default=4)
    draw_parser.add_argument("--kind", choices=["control", "data"],
                             help="draw one kind only, for a row that left the table")
    draw_parser.add_argument("--test", default="smoke_1 errors_1 latency_1 reset_1 pullin_5",
                             help="CI runs of the units' block, formal_JOB or eqy")
    run_parser = sub.add_parser("run")
    run_parser.add_argument("--units", nargs="*", default=[])
    run_parser.add_argument("--ids", nargs="*", default=[])
    run_parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    run_parser.add_argument("--timeout", type=int, default=600)
    run_parser.add_argument("--work", default="build/mutants", help="folder of the copies")
    args = parser.parse_args()
    return draw(args) if args.command == "draw" else run(args)


if __name__ == "__main__":
    sys.exit(main())
