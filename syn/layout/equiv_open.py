#!/usr/bin/env python3
"""Prove one module's netlist against its RTL with Yosys and ABC's dsec."""
import argparse
import re
import subprocess
import sys
import time
from pathlib import Path

# exit codes, shared with the equivalence summary
EQUIVALENT = 0
DIFFERENT = 1
NO_ANSWER = 2
REFUSED = 4
COULD_NOT_RUN = 5

# cells without logic that a routed netlist holds
PHYSICAL_CELLS = ["*_fill_*", "*_decap_*", "*_tap*", "*_antenna*"]


def parse_args():
    parser = argparse.ArgumentParser()
    parser.add_argument("--top", required=True)
    parser.add_argument("--parameter", action="append", default=[], metavar="NAME=VALUE")
    parser.add_argument("--filelist", default="rtl/lcr.f")
    parser.add_argument("--include", default="rtl/include")
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--lib", required=True, help="Liberty file whose cell functions are read")
    parser.add_argument("--folder", required=True, help="work folder for the scripts and AIGER files")
    parser.add_argument("--budget", type=int, required=True, help="seconds for the whole run")
    parser.add_argument("--box", action="append", default=[],
                        help="a kept module that the part instantiates, compared at its pins")
    return parser.parse_args()


def rtl_files(filelist):
    files = []
    for line in Path(filelist).read_text().splitlines():
        line = line.strip()
        if line and not line.startswith(("//", "#", "+", "-")):
            files.append(line)
    return files


# Both sides end in the same form. Every flip-flop becomes a plain one that resets to 0,
# with inverters around those that reset to 1, so that a start from all zeros is the
# reset state on both sides, whatever polarity synthesis chose for a register. The
# asynchronous reset is then modelled in the clock's frame.
def common_steps(top, aiger):
    return [
        f"hierarchy -check -top {top}",
        "flatten",
        "proc",
        "opt_clean",
        "memory_map",
        "techmap",
        "opt -fast",
        "dfflegalize -cell $_DFF_PN0_ 01 -cell $_DFF_P_ 01",
        "async2sync",
        "dffunmap",
        "setundef -undriven -zero",
        "setundef -init -zero",
        "aigmap",
        "opt_clean",
        "stat",
        f"write_aiger -symbols {aiger}",
    ]


def read_rtl(args):
    steps = [f"read_verilog -sv -I {args.include} {' '.join(rtl_files(args.filelist))}"]
    if args.parameter:
        sets = " ".join("-set " + parameter.replace("=", " ", 1) for parameter in args.parameter)
        steps.append(f"chparam {sets} {args.top}")
    return steps + [f"hierarchy -top {args.top}"]


# A box is cut out on both sides, so that its outputs become inputs of the part and its
# inputs outputs, named instance.pin by expose -evert. The netlist names boxes without
# their parameters, so the RTL's elaborated box is renamed to the plain module name and
# its ports are written out for the netlist side.
def cut_boxes(args):
    return ["flatten", " ".join(["expose -evert"] + [f"{args.top}/t:{box}" for box in args.box])]


def rtl_script(args, folder, elaborated):
    steps = read_rtl(args)
    for box, module in elaborated.items():
        steps.append(f"blackbox ={module}")
        if module != box:
            steps += [f"rename {module} {box}", f"chtype -map {module} {box}"]
    if args.box:
        steps += [f"hierarchy -top {args.top}",
                  "select " + " ".join(f"={box}" for box in args.box),
                  f"write_verilog -selected -blackboxes {folder / 'boxes.v'}",
                  "select -clear"] + cut_boxes(args)
    return steps + common_steps(args.top, folder / "rtl.aig")


def netlist_script(args, folder):
    deletes = " ".join(f"t:{pattern}" for pattern in PHYSICAL_CELLS)
    steps = [f"read_liberty -ignore_miss_func -ignore_miss_dir {args.lib}"]
    if args.box:
        steps.append(f"read_verilog {folder / 'boxes.v'}")
    steps += [
        f"read_verilog {args.netlist}",
        f"select -set physical {deletes}",
        "delete @physical",
    ]
    if args.box:
        steps += [f"hierarchy -top {args.top}"] + cut_boxes(args)
    return steps + common_steps(args.top, folder / "net.aig")


# the module that elaboration made of each box, which must be one
def elaborated_boxes(args, folder, deadline):
    script = read_rtl(args) + [f"tee -q -o {folder / 'modules.txt'} ls"]
    (folder / "modules.ys").write_text("\n".join(script) + "\n")
    code = run(["yosys", "-q", "-s", str(folder / "modules.ys")], folder / "modules.out", deadline)
    if code != 0:
        return None, COULD_NOT_RUN, f"yosys could not elaborate {args.top}, exit {code}"
    modules = [line.strip() for line in (folder / "modules.txt").read_text().splitlines()
               if line.startswith("  ")]
    found = {}
    for box in args.box:
        names = [module for module in modules
                 if module == box or module.startswith(f"$paramod\\{box}\\")
                 or (module.startswith("$paramod$") and module.endswith(f"\\{box}"))]
        if len(names) != 1:
            return None, REFUSED, f"box {box} is elaborated as {len(names)} modules, and one is needed"
        found[box] = names[0]
    return found, None, None


def run(command, log, deadline, folder=None):
    left = deadline - time.time()
    if left <= 0:
        raise subprocess.TimeoutExpired(command, 0)
    with open(log, "w") as handle:
        return subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT, cwd=folder,
                              timeout=left).returncode


def main():
    args = parse_args()
    folder = Path(args.folder)
    folder.mkdir(parents=True, exist_ok=True)
    deadline = time.time() + args.budget

    try:
        elaborated = {}
        if args.box:
            elaborated, code, problem = elaborated_boxes(args, folder, deadline)
            if problem:
                print(problem)
                return code
        for side, script in (("rtl", rtl_script(args, folder, elaborated)),
                             ("net", netlist_script(args, folder))):
            (folder / f"{side}.ys").write_text("\n".join(script) + "\n")
            code = run(["yosys", "-q", "-l", str(folder / f"{side}.yosys.log"),
                        "-s", str(folder / f"{side}.ys")], folder / f"{side}.out", deadline)
            if code != 0 or not (folder / f"{side}.aig").is_file():
                print(f"yosys failed on the {side} side, exit {code}")
                print((folder / f"{side}.out").read_text()[-4000:])
                return COULD_NOT_RUN

        # dsec matches inputs and outputs by name and stops itself at -T. It runs in the
        # work folder because it writes an unsolved miter to the current one.
        limit = max(1, int(deadline - time.time()) - 5)
        run(["yosys-abc", "-c", f"dsec -T {limit} rtl.aig net.aig"], folder / "dsec.out",
            deadline, folder)
    except subprocess.TimeoutExpired:
        print(f"no answer within {args.budget} s")
        return NO_ANSWER

    output = (folder / "dsec.out").read_text()
    print(output)
    verdicts = re.findall(r"^Networks are (equivalent|NOT EQUIVALENT|UNDECIDED)", output,
                          re.MULTILINE)
    if len(verdicts) != 1:
        print("dsec gave no single verdict")
        return COULD_NOT_RUN
    return {"equivalent": EQUIVALENT, "NOT EQUIVALENT": DIFFERENT,
            "UNDECIDED": NO_ANSWER}[verdicts[0]]


if __name__ == "__main__":
    sys.exit(main())
