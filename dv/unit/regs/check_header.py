#!/usr/bin/python3
"""Check sw/tmc_regs.h against rtl/regs/tmc_regs.toml.

Usage: /usr/bin/python3 dv/unit/regs/check_header.py [header]
"""

import re
import shutil
import subprocess
import sys
import tomllib
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
DESCRIPTION = ROOT / "rtl/regs/tmc_regs.toml"
HEADER = ROOT / "sw/tmc_regs.h"

DEFINE = re.compile(r"^#define\s+(TMC_\w+)\s+(0x[0-9A-Fa-f]+|\d+)u?\s*(?:/\*.*\*/)?\s*$")


def expected_registers(desc):
    """(name, offset, stride, count, [(field, lsb, width, reset)]) for every register."""
    regs = []
    for block in desc["block"]:
        for reg in block["reg"]:
            fields = [(f["name"], f["lsb"], f["width"], f["reset"]) for f in reg["fields"]]
            regs.append((reg["name"].replace("{n}", ""), reg["offset"], reg.get("stride", 0),
                         reg.get("count", 1), fields))
    for tset in desc["timing_set"]:
        for index, entry in enumerate(desc["timing"]):
            regs.append((f"{tset['name']}_{entry['name']}", tset["base"] + 4 * index, 0, 1,
                         [("ck", 0, entry["width"], entry["reset"])]))
    return regs


def parse_header(text):
    defines = {}
    for number, line in enumerate(text.splitlines(), 1):
        if not line.startswith("#define"):
            continue
        match = DEFINE.match(line)
        if not match:
            if line.split()[1] != "TMC_REGS_H":
                raise ValueError(f"line {number}: cannot parse {line!r}")
            continue
        name, value = match.groups()
        if name in defines:
            raise ValueError(f"line {number}: {name} defined twice")
        defines[name] = int(value, 0)
    return defines


def compile_header(path):
    compiler = shutil.which("cc") or shutil.which("gcc")
    if compiler is None:
        return ["no C compiler found to compile the header"]
    source = f'#include "{path}"\nint main(void) {{ return (int)TMC_ID_OFFSET; }}\n'
    result = subprocess.run([compiler, "-std=c99", "-Wall", "-Werror", "-fsyntax-only", "-x", "c", "-"],
                            input=source, text=True, capture_output=True, check=False)
    if result.returncode:
        return [f"header does not compile: {result.stderr.strip()}"]
    return []


def main(argv):
    header = Path(argv[1]) if len(argv) > 1 else HEADER
    with open(DESCRIPTION, "rb") as handle:
        desc = tomllib.load(handle)
    text = header.read_text()
    errors = []

    first = "\n".join(text.splitlines()[:2])
    for word in ("Generated", "gen_regs.py", "tmc_regs.toml"):
        if word not in first:
            errors.append(f"first lines do not name {word}")

    try:
        defines = parse_header(text)
    except ValueError as err:
        print(f"FAIL: {err}")
        return 1

    def expect(name, value):
        if name not in defines:
            errors.append(f"{name} missing")
        elif defines[name] != value:
            errors.append(f"{name} is {defines[name]:#x}, description gives {value:#x}")

    seen = {"TMC_REG_SPACE_SIZE"}
    expect("TMC_REG_SPACE_SIZE", 1 << desc["addr_w"])
    regs = expected_registers(desc)
    checked = 0
    for name, offset, stride, count, fields in regs:
        reset = 0
        for field, lsb, width, field_reset in fields:
            label = f"TMC_{name}_{field.upper()}"
            expect(f"{label}_SHIFT", lsb)
            expect(f"{label}_WIDTH", width)
            expect(f"{label}_MASK", ((1 << width) - 1) << lsb)
            expect(f"{label}_RESET", field_reset)
            seen.update(f"{label}_{kind}" for kind in ("SHIFT", "WIDTH", "MASK", "RESET"))
            reset |= field_reset << lsb
            checked += 4
        expect(f"TMC_{name}_OFFSET", offset)
        expect(f"TMC_{name}_RESET", reset)
        seen.update((f"TMC_{name}_OFFSET", f"TMC_{name}_RESET"))
        checked += 2
        if count > 1:
            expect(f"TMC_{name}_STRIDE", stride)
            expect(f"TMC_{name}_COUNT", count)
            seen.update((f"TMC_{name}_STRIDE", f"TMC_{name}_COUNT"))
            checked += 2
    for tset in desc["timing_set"]:
        expect(f"TMC_{tset['name']}_BASE", tset["base"])
        seen.add(f"TMC_{tset['name']}_BASE")

    for name in sorted(set(defines) - seen):
        errors.append(f"{name} is not in the description")

    offsets = {}
    for name, offset, stride, count, _ in regs:
        for n in range(count):
            address = offset + n * stride
            if address in offsets:
                errors.append(f"{name} and {offsets[address]} share offset {address:#x}")
            offsets[address] = name

    errors += compile_header(header.resolve())

    for line in errors:
        print(f"FAIL: {line}")
    print(f"{sum(reg[3] for reg in regs)} registers, {checked} values checked, {len(errors)} errors")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
