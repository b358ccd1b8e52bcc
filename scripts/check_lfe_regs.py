#!/usr/bin/env python3
"""Compare sw/lfe_regs.h with rtl/include/lfe_regs.vh and the state codes of lfe_defs.vh."""

import os
import re
import sys

def find_root():
    folder = os.path.dirname(os.path.abspath(__file__))
    while not os.path.isfile(os.path.join(folder, "rtl", "include", "lfe_regs.vh")):
        parent = os.path.dirname(folder)
        if parent == folder:
            sys.exit("lfe_regs: run inside the repository")
        folder = parent
    return folder


ROOT = find_root()
VH_LINE = re.compile(r"^\s*localparam\s+(?:integer|\[[^\]]+\])\s+(LFE_\w+)\s*=\s*([^;]+);")
H_LINE = re.compile(r"^#define\s+(LFE_\w+)\s+(0x[0-9A-Fa-f]+|\d+)u\s*$")


def verilog_value(text):
    text = text.strip().replace("_", "")
    sized = re.fullmatch(r"(\d+)?'([hdb])([0-9A-Fa-f]+)", text)
    if sized:
        return int(sized.group(3), {"h": 16, "d": 10, "b": 2}[sized.group(2)])
    if re.fullmatch(r"-?\d+", text):
        return int(text)
    return None


def read_vh(name):
    values = {}
    with open(os.path.join(ROOT, "rtl", "include", name), encoding="ascii") as handle:
        for line in handle:
            match = VH_LINE.match(line)
            if match:
                values[match.group(1)] = verilog_value(match.group(2))
    return values


def read_h():
    values = {}
    with open(os.path.join(ROOT, "sw", "lfe_regs.h"), encoding="ascii") as handle:
        for line in handle:
            match = H_LINE.match(line)
            if match:
                values[match.group(1)] = int(match.group(2), 0)
    return values


def header_name(name):
    """The name in lfe_regs.h that carries the value of a lfe_regs.vh constant."""
    if name.startswith(("LFE_REG_", "LFE_ID_VALUE")):
        return name
    if name.startswith("LFE_RST_"):
        return "LFE_" + name[len("LFE_RST_"):] + "_RESET"
    if name.endswith("_LSB"):
        return name[:-len("_LSB")] + "_POS"
    if name.endswith("_W"):
        return name[:-len("_W")] + "_WIDTH"
    return name + "_POS"


def main():
    regs = read_vh("lfe_regs.vh")
    defs = read_vh("lfe_defs.vh")
    header = read_h()
    problems = []

    for name, value in regs.items():
        target = header_name(name)
        if name == "LFE_HOLD_LIMIT_W":
            target = "LFE_HOLD_LIMIT_WIDTH"
        if target not in header:
            problems.append("%s has no %s in the header" % (name, target))
        elif header[target] != value:
            problems.append("%s = 0x%X but %s = 0x%X" % (name, value, target, header[target]))

    for name in [key for key in defs if key.startswith(("LFE_MODE_", "LFE_GEAR_", "LFE_ST_"))]:
        if name in ("LFE_MODE_W",):
            continue
        if header.get(name) != defs[name]:
            problems.append("%s = %d but the header has %s" % (name, defs[name], header.get(name)))

    # every field mask must match its position and width, and lie inside its register
    for name, pos in header.items():
        if not name.endswith("_POS"):
            continue
        stem = name[:-len("_POS")]
        width = header.get(stem + "_WIDTH")
        mask = header.get(stem + "_MASK")
        if width is None or mask is None:
            problems.append("%s has no WIDTH or MASK" % stem)
        elif mask != ((1 << width) - 1) << pos or pos + width > 32:
            problems.append("%s: mask 0x%08X does not match position %d and width %d" %
                            (stem, mask, pos, width))

    for message in problems:
        print("lfe_regs: " + message, file=sys.stderr)
    print("lfe_regs: %d constants of lfe_regs.vh compared, %d problems" % (len(regs), len(problems)))
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
