#!/usr/bin/env python3
"""Prove a unit's synthesized netlist against its RTL, one kept module at a time."""
import argparse
import fcntl
import re
import subprocess
import sys
import time
from pathlib import Path

MODULE = re.compile(r"^module\s+(\S+?)\s*\(.*?^endmodule\b", re.MULTILINE | re.DOTALL)
INSTANCE = re.compile(r"^\s*(\S+)\s+(?:#\s*\(.*?\)\s*)?\\?\S+\s*\(", re.MULTILINE | re.DOTALL)
SLOTS = 2
CLOCK_PORT = re.compile(r"^\s*input\s+clk\s*;", re.MULTILINE)
NUMBER = re.compile(r"([+-]?)(?:(\d+)?'(s?)([bodh])([0-9a-f_]+)|(\d[\d_]*))$", re.IGNORECASE)
BASES = {"b": 2, "o": 8, "d": 10, "h": 16}


def parse_args():
    parser = argparse.ArgumentParser()
    parser.add_argument("--run", help="only run the job file of this folder")
    parser.add_argument("--join", nargs="+", metavar="FILE",
                        help="only write the unit's netlist FILE from its top and part netlists")
    parser.add_argument("--unit")
    parser.add_argument("--lanes", help="- for none")
    parser.add_argument("--netlist")
    parser.add_argument("--stages")
    parser.add_argument("--folder")
    parser.add_argument("--budget", type=int, help="seconds for the unit's top")
    parser.add_argument("--part", action="append", default=[],
                        help="module:budget[:NAME=VALUE,...], one for each kept module")
    parser.add_argument("--filelist", default="rtl/lcr.f")
    parser.add_argument("--include", default="rtl/include")
    parser.add_argument("--lib")
    parser.add_argument("--slots", help="folder of the locks that limit proofs at once")
    parser.add_argument("--open", action="append", default=[], metavar="MODULE",
                        help="a module proved by the open flow in place of eqcheck")
    parser.add_argument("--open-flow", help="the open flow's script")
    args = parser.parse_args()
    if not args.run and not args.join and not all((args.budget, args.slots, args.unit, args.lanes, args.netlist, args.stages, args.folder, args.lib)):
        parser.error("a unit needs --budget, --slots, --unit, --lanes, --netlist, --stages, --folder and --lib")
    if args.open and not args.open_flow:
        parser.error("--open needs --open-flow")
    return args


def base_name(name, kept):
    plain = name.split("$")[0]
    return plain if plain in kept else name


def split_netlist(text):
    return {match.group(1): match.group(0) for match in MODULE.finditer(text)}


def kept_instances(body, kept):
    found = []
    for match in INSTANCE.finditer(body):
        name = base_name(match.group(1), kept)
        if name in kept and name not in found:
            found.append(name)
    return found


def rename_variants(body, kept):
    for name in kept:
        body = re.sub(rf"\b{re.escape(name)}\$\d+\b", name, body)
    return body


# one slot of two, so that no more than two proofs run at once across make's jobs
def take_slot(lock_dir):
    lock_dir.mkdir(parents=True, exist_ok=True)
    while True:
        for slot in range(SLOTS):
            handle = open(lock_dir / f"slot{slot}", "w")
            try:
                fcntl.flock(handle, fcntl.LOCK_EX | fcntl.LOCK_NB)
                return handle
            except BlockingIOError:
                handle.close()
        time.sleep(2)


def run_part(args, part, golden_top, design_top, params, boxes, body, budget):
    folder = Path(args.folder) / part
    inputs = folder / "in"
    inputs.mkdir(parents=True)
    (inputs / "net.v").write_text(body)
    if golden_top in args.open:
        run_open(args, folder, golden_top, params, boxes, budget)
        return
    # each part has the stages of its own synthesis, beside the unit's
    stages = Path(args.stages)
    if golden_top != args.unit:
        stages = stages.parent / golden_top / "stages"
    subprocess.run(["cp", "-r", str(stages), str(inputs / "stages")], check=True)

    ref = ["gatesyn", "ref", "--top", golden_top]
    for name, value in params:
        ref += ["-G", f"{name}={value}"]
    ref += ["-I", args.include, "-f", args.filelist, "--lib", args.lib,
            "--findings", str(inputs / "ref.v.findings"), "-o", str(inputs / "ref.v")]
    for box in boxes:
        ref += ["--blackbox", box]
    with open(inputs / "ref.v.log", "w") as log:
        made = subprocess.run(ref, stdout=log, stderr=subprocess.STDOUT)
    if made.returncode != 0 or not (inputs / "ref.v").is_file():
        (folder / "equiv.rc").write_text("5\n")
        (folder / "equiv.time").write_text(f"0 {budget}\n")
        (folder / "equiv.log").write_text((inputs / "ref.v.log").read_text())
        return
    if not (inputs / "ref.v.boxes").is_file():
        (inputs / "ref.v.boxes").write_text("")

    job = [
        "input_paths:",
        "  - ['in/ref.v', 'in/ref.v.boxes']",
        "  - ['in/net.v', 'in/ref.v.boxes']",
        f"verilog_design1_top: {golden_top}",
        f"verilog_design2_top: {design_top}",
        f"liberty_files: ['{args.lib}']",
        "registers: paired",
        "polarity: either",
        "controls: plain",
        "golden_x: free",
    ]
    # a combinational part has no clock, and eqcheck refuses a clock it cannot find
    if CLOCK_PORT.search(body):
        job.append("clock: ['clk']")
    job += [
        f"budget_wall_s: {budget}",
        "threads: 2",
        "report_json: equiv.json",
        "coarse_cells: true",
        "hints: ['in/stages']",
    ]
    (folder / "equiv.yaml").write_text("\n".join(job) + "\n")
    run_job(folder, budget, Path(args.slots))


# A part named in --open is proved by the open flow (Yosys and yosys-abc's dsec) in place
# of eqcheck. Its exit codes mean what eqcheck's do, and it writes the same files, with
# equiv.checker saying which flow gave the result. A run that outlives its budget by
# more than a minute is stopped and counts as no answer.
def run_open(args, folder, module, params, boxes, budget):
    command = ["python3", args.open_flow, "--top", module, "--filelist", args.filelist,
               "--include", args.include, "--netlist", str(folder / "in" / "net.v"),
               "--lib", args.lib, "--folder", str(folder / "open"), "--budget", str(budget)]
    for name, value in params:
        command += ["--parameter", f"{name}={value}"]
    for box in boxes:
        command += ["--box", box]
    (folder / "equiv.checker").write_text("dsec\n")
    slot = take_slot(Path(args.slots))
    start = time.time()
    try:
        with open(folder / "equiv.log", "w") as log:
            try:
                code = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT,
                                      timeout=budget + 60).returncode
            except subprocess.TimeoutExpired:
                log.write(f"stopped after {budget + 60} s\n")
                code = 2
    finally:
        slot.close()
    (folder / "equiv.rc").write_text(f"{code}\n")
    (folder / "equiv.time").write_text(f"{round(time.time() - start)} {budget}\n")


# The exit code and the time go to files, for the summary to judge.
def run_job(folder, budget, slots):
    slot = take_slot(slots)
    start = time.time()
    try:
        with open(folder / "equiv.log", "w") as log:
            checked = subprocess.run(["eqcheck", "--config", "equiv.yaml"], stdout=log,
                                     stderr=subprocess.STDOUT, cwd=folder)
    finally:
        slot.close()
    (folder / "equiv.checker").write_text("eqcheck\n")
    (folder / "equiv.rc").write_text(f"{checked.returncode}\n")
    (folder / "equiv.time").write_text(f"{round(time.time() - start)} {budget}\n")


class ParameterError(Exception):
    pass


def number(text):
    match = NUMBER.match(text.replace(" ", ""))
    if not match:
        return None
    sign, size, signed, base, digits, plain = match.groups()
    try:
        if plain is not None:
            value = int(plain.replace("_", ""))
        else:
            value = int(digits.replace("_", ""), BASES[base.lower()])
            if signed and size and value >> (int(size) - 1) & 1:
                value -= 1 << int(size)
    except ValueError:
        return None
    return -value if sign == "-" else value


def closing(text, start):
    depth = 0
    for index in range(start, len(text)):
        if text[index] == "(":
            depth += 1
        elif text[index] == ")":
            depth -= 1
            if depth == 0:
                return index
    return -1


def split_top_level(text):
    items, depth, start = [], 0, 0
    for index, char in enumerate(text):
        depth += {"(": 1, ")": -1}.get(char, 0)
        if char == "," and depth == 0:
            items.append(text[start:index])
            start = index + 1
    items.append(text[start:])
    return items


# Every instance of a kept module in one synthesized netlist, as (parent, module,
# instance, {parameter: value text}). Anything that does not read as a plain instance
# with named parameters is an error, never an instance without parameters.
def box_instances(text, kept):
    names = "|".join(re.escape(name) for name in kept)
    head = re.compile(rf"^[ \t]*\\?({names})(?:\$\d+)?(?=[\s#])", re.MULTILINE)
    found = []
    for parent, body in split_netlist(text).items():
        for match in head.finditer(body):
            module = match.group(1)
            where = f"{parent}, line {body.count(chr(10), 0, match.start()) + 1} of the module"
            rest = match.end()
            while rest < len(body) and body[rest].isspace():
                rest += 1
            overrides = {}
            if body.startswith("#", rest):
                opening = body.find("(", rest)
                end = closing(body, opening) if opening >= 0 and not body[rest + 1:opening].strip() else -1
                if end < 0:
                    raise ParameterError(f"cannot read the parameters of {module} in {where}")
                for item in split_top_level(body[opening + 1:end]):
                    named = re.fullmatch(r"\s*\.(\w+)\s*\((.*)\)\s*", item, re.DOTALL)
                    if not named:
                        raise ParameterError(f"cannot read parameter '{item.strip()}' of {module} in {where}")
                    overrides[named.group(1)] = named.group(2).strip()
                rest = end + 1
            instance = re.match(r"\s*(\\\S+|[A-Za-z_]\w*)\s*\(", body[rest:])
            if not instance:
                raise ParameterError(f"cannot read the instance of {module} in {where}")
            found.append((parent, module, instance.group(1), overrides))
    return found


def rtl_default(args, module, name):
    for line in Path(args.filelist).read_text().splitlines():
        line = line.strip()
        if not line.endswith(".v") or line.startswith(("+", "#", "//")):
            continue
        text = Path(line).read_text()
        body = re.search(rf"^\s*module\s+{re.escape(module)}\b.*?^\s*endmodule\b", text,
                         re.MULTILINE | re.DOTALL)
        if body:
            default = re.search(rf"\bparameter\s+(?:integer\s+)?{re.escape(name)}\s*=\s*([^,;)\n]+)",
                                body.group(0))
            return default.group(1).strip() if default else "unknown"
    return "unknown"


# The join takes the parameter values off the box instances, so they are read from the
# netlists as synthesized, the top's beside the unit's netlist and each part's in its own
# folder. Every value that an instance sets must be the one its part is built and proved
# with, and every value the part's proof sets must be set by each instance.
def check_box_parameters(args, parts):
    proofs = {name: dict(params) for name, _, params in parts}
    folder = Path(args.netlist).parent
    sources = [folder / "top.v"] + [folder / name / "netlist.v" for name in proofs]
    problems = []
    seen = set()
    for source in sources:
        if not source.is_file():
            problems.append(f"{source} is missing, so the parameters of its boxes cannot be read")
            continue
        try:
            instances = box_instances(source.read_text(), list(proofs)) if proofs else []
        except ParameterError as error:
            problems.append(f"{source}: {error}")
            continue
        for parent, module, instance, overrides in instances:
            seen.add(module)
            proof = proofs[module]
            for name in sorted(set(overrides) | set(proof)):
                label = f"instance {instance} of part {module} in {parent}"
                if name not in overrides:
                    problems.append(f"{label} leaves {name} at its default "
                                    f"({rtl_default(args, module, name)}), but the part's proof sets {proof[name]}")
                    continue
                value = number(overrides[name])
                if value is None:
                    problems.append(f"{label} sets {name} to '{overrides[name]}', which cannot be read")
                elif name not in proof:
                    problems.append(f"{label} sets {name} to {value}, but the part's proof leaves it at "
                                    f"its default ({rtl_default(args, module, name)})")
                elif number(proof[name]) is None:
                    problems.append(f"part {module} is proved with {name}={proof[name]}, which cannot be read")
                elif number(proof[name]) != value:
                    problems.append(f"{label} sets {name} to {value}, but the part's proof sets {proof[name]}")
    for name in proofs:
        if name not in seen:
            problems.append(f"no instance of part {name} was found, so its parameters cannot be compared")
    return [f"{args.unit}: {problem}" for problem in problems]


# The kept modules' netlists follow the top's. Their boxes lose the parameter values of
# the text, because each netlist module is built for exactly those values.
def join(output, top, parts):
    texts = [Path(top).read_text()] + [Path(part).read_text() for part in parts]
    names = [next(MODULE.finditer(text)).group(1) for text in texts[1:]]
    for name in names:
        texts = [re.sub(rf"^(\s*{re.escape(name)})\s+#\(.*?\)\s+(\S+\s*\()", r"\1 \2", text,
                        flags=re.MULTILINE) for text in texts]
    Path(output).write_text("\n".join(texts))


def main():
    args = parse_args()
    if args.join:
        join(args.join[0], args.join[1], args.join[2:])
        return
    if args.run:
        if not (args.budget and args.slots):
            sys.exit("--run needs --budget and --slots")
        run_job(Path(args.run), args.budget, Path(args.slots))
        return
    folder = Path(args.folder)
    modules = split_netlist(Path(args.netlist).read_text())

    parts = []
    kept = []
    for word in args.part:
        fields = word.split(":")
        params = [tuple(item.split("=", 1)) for item in fields[2].split(",")] if len(fields) > 2 else []
        kept.append(fields[0])
        parts.append((fields[0], int(fields[1]), params))

    problems = check_box_parameters(args, parts)
    if problems:
        print("\n".join(problems), file=sys.stderr)
        sys.exit(f"{args.unit}: the proof is refused, because a kept part is built with "
                 "other parameters than its instance")

    # every kept module and each of its variants alone, then the top with all as boxes
    jobs = []
    for name, budget, params in parts:
        variants = [module for module in modules if base_name(module, kept) == name]
        if not variants:
            sys.exit(f"{args.unit}: kept module {name} is not in the netlist")
        for variant in variants:
            body = rename_variants(modules[variant], kept)
            boxes = kept_instances(modules[variant], kept)
            jobs.append((variant, name, name, params, boxes, body, budget))
    if args.unit not in modules:
        sys.exit(f"{args.unit}: top module is not in the netlist")
    top_params = [] if args.lanes == "-" else [("LANES", args.lanes)]
    top_body = rename_variants(modules[args.unit], kept)
    jobs.append((args.unit, args.unit, args.unit, top_params,
                 kept_instances(modules[args.unit], kept), top_body, args.budget))

    for job in jobs:
        run_part(args, *job)
    (folder / "parts").write_text("".join(job[0] + "\n" for job in jobs))


if __name__ == "__main__":
    main()
