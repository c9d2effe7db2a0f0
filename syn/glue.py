#!/usr/bin/env python3
"""Glue of a wiring level: its own cells, with its unit instances cut out and their pins made ports

usage: glue.py <level> <level netlist> <out.v> <out.map> <unit netlist>... [--cut <module>...]

Units synthesized inside the level's own netlist (the host ports of tmc_top) are named by --cut.

Yosys removes every unit instance and turns the nets that met its pins into ports named
<instance>__<pin>. A bit that no glue cell drives or reads is a plain wire between units, or
between a unit and the level's port, and is dropped, as is every unit's clock. The map lists
each remaining port bit with the pin of the linked design it stands for, relative to the level
(a port of the level, or <instance>/<pin> of a unit), for the glue's section of port budgets.
"""
import json
import os
import pathlib
import re
import subprocess
import sys
import tempfile

SEP = "__"


def yosys(script, log):
    result = subprocess.run(["yosys", "-q", "-l", log, "-p", script], capture_output=True,
                            text=True)
    if result.returncode:
        sys.exit(f"glue: yosys failed, see {log}\n{result.stderr[-2000:]}")


def libraries():
    lib_dir = pathlib.Path(os.environ["FLOW_HOME"]) / "platforms" / "asap7" / "lib" / "NLDM"
    libs = sorted(lib_dir.glob("asap7sc7p5t_*_RVT_SS_nldm_*.lib*")) + \
        sorted(lib_dir.glob("fakeregfile_*.lib"))
    if not libs:
        sys.exit(f"glue: no Liberty files in {lib_dir}")
    return "; ".join(f"read_liberty -lib {lib}" for lib in libs)


def clean(name):
    """Port name without the characters of a generate scope or an escaped identifier"""
    return re.sub(r"[^A-Za-z0-9_]", "_", name.lstrip("\\"))


def main():
    if len(sys.argv) < 6:
        sys.exit(__doc__)
    level, netlist, out_v, out_map = sys.argv[1:5]
    rest = sys.argv[5:]
    units = rest[:rest.index("--cut")] if "--cut" in rest else rest
    inside = rest[rest.index("--cut") + 1:] if "--cut" in rest else []
    work = pathlib.Path(tempfile.mkdtemp(prefix=f"glue_{level}_", dir=os.environ.get("TMPDIR")))
    unit_modules = []
    for path in units:
        unit_modules.append(pathlib.Path(path).parent.name)
    reads = "; ".join(f"read_verilog -lib {path}" for path in units)
    selection = " ".join(f"t:{module}" for module in unit_modules + inside)
    yosys(f"{libraries()}; {reads}; read_verilog {netlist}; hierarchy -top {level}; "
          f"write_json {work}/level.json; expose -evert -sep {SEP} {selection}; write_json {work}/everted.json",
          f"{work}/everted.log")

    design = json.loads((work / "everted.json").read_text())
    module = design["modules"][level]
    original = set(json.loads((work / "level.json").read_text())["modules"][level]["ports"])

    # bits that a glue cell drives or reads
    used = set()
    for cell in module["cells"].values():
        for bits in cell["connections"].values():
            used.update(bit for bit in bits if isinstance(bit, int))
    input_bits = set()
    for name, port in module["ports"].items():
        if port["direction"] == "input":
            input_bits.update(bit for bit in port["bits"] if isinstance(bit, int))

    # A bit stays a port if a glue cell reads it (an input) or drives it (an output). A port
    # with only some such bits is split into one port a bit, named <port>_<bit>.
    ports = {}
    lines = []
    for name, port in module["ports"].items():
        if name.endswith(SEP + "clk") and name not in original:
            continue
        direction = port["direction"]
        bits = port["bits"]
        if direction == "input":
            keep = [isinstance(bit, int) and bit in used for bit in bits]
        else:
            keep = [isinstance(bit, int) and bit in used and bit not in input_bits
                    for bit in bits]
        if not any(keep):
            continue
        if name in original:
            base, pin = name, name
        else:
            instance, _, unit_pin = name.rpartition(SEP)
            base, pin = clean(name), f"{instance}/{unit_pin}"
        width = len(bits)
        offset = port.get("offset", 0)
        upto = port.get("upto", 0)
        bus = width > 1 or "offset" in port
        whole = all(keep)
        for index, bit in enumerate(bits):
            if not keep[index]:
                continue
            number = offset + (width - 1 - index if upto else index)
            suffix = f"[{number}]" if bus else ""
            port_name = base + suffix if whole else (f"{base}_{number}" if bus else base)
            lines.append(f"{port_name}\t{direction}\t{pin}{suffix}")
            if not whole:
                ports[port_name] = {"direction": direction, "bits": [bit]}
                module["netnames"][port_name] = {"hide_name": 0, "bits": [bit]}
        if whole:
            ports[base] = port
            if base != name:
                module["netnames"][base] = module["netnames"].pop(name)
    if len({line.split("\t")[0] for line in lines}) != len(lines):
        sys.exit("glue: two port bits of the same name")
    module["ports"] = ports

    # modules left below the level (the synchronizers of tmc_top) are flattened into it
    kept_modules = {level: module}
    todo = [level]
    while todo:
        for cell in design["modules"][todo.pop()]["cells"].values():
            if cell["type"] in design["modules"] and cell["type"] not in kept_modules and \
                    not design["modules"][cell["type"]].get("attributes", {}).get("blackbox"):
                kept_modules[cell["type"]] = design["modules"][cell["type"]]
                todo.append(cell["type"])
    design["modules"] = kept_modules
    (work / "glue.json").write_text(json.dumps(design))

    # Constants that glue cells read get tie cells, and a port that is another port's or a
    # register's alias gets a buffer, because the flow reads no assignment.
    yosys(f"{libraries()}; read_json {work}/glue.json; hierarchy -top {level}; "
          f"flatten; opt_clean -purge; "
          f"hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L; "
          f"insbuf -buf BUFx2_ASAP7_75t_R A Y; opt_clean -purge; check -assert; "
          f"write_verilog -noattr -noexpr {out_v}",
          f"{work}/glue.log")
    pathlib.Path(out_map).write_text("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
