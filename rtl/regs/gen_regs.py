#!/usr/bin/python3
"""Generate the register package, C header, register tables and testbench table from tmc_regs.toml.

Usage: /usr/bin/python3 rtl/regs/gen_regs.py [--check]

With --check nothing is written; the run fails if any generated file differs from what the
description gives.
"""

import sys
import tomllib
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
SOURCE = "rtl/regs/tmc_regs.toml"
COMMAND = "/usr/bin/python3 rtl/regs/gen_regs.py"

OUT_PKG = "rtl/tmc_reg_pkg.sv"
OUT_HEADER = "sw/tmc_regs.h"
OUT_DOC = "doc/registers.rst"
OUT_TB = "dv/unit/regs/tb_regs_expect.svh"

ACCESS_TEXT = {"ro": "RO", "rw": "RW", "w1c": "W1C"}


class DescriptionError(Exception):
    pass


def fail(text):
    raise DescriptionError(text)


# description loading and checks


def expand(reg):
    """One register per copy of a repeated register, with {n} filled in."""
    count = reg.get("count", 1)
    copies = []
    for n in range(count):
        def fill(text, n=n):
            return text.replace("{n}", str(n))
        fields = []
        for field in reg["fields"]:
            field = dict(field)
            for key in ("sink", "source"):
                if key in field:
                    field[key] = fill(field[key])
            fields.append(field)
        copies.append({
            "name": fill(reg["name"]),
            "base": reg["name"].replace("{n}", ""),
            "template": reg["name"],
            "copy": n if "count" in reg else None,
            "count": count,
            "stride": reg.get("stride", 0),
            "offset": reg["offset"] + n * reg.get("stride", 0),
            "access": reg["access"],
            "lock": reg.get("lock", False),
            "desc": reg["desc"],
            "fields": fields,
        })
    return copies


def load(path):
    with open(path, "rb") as handle:
        data = tomllib.load(handle)

    blocks = []
    for block in data["block"]:
        regs = [copy for reg in block["reg"] for copy in expand(reg)]
        blocks.append({
            "name": block["name"],
            "title": block["title"],
            "base": block["base"],
            "size": block["size"],
            "text": block.get("text", ""),
            "timing": False,
            "regs": sorted(regs, key=lambda r: r["offset"]),
            "templates": block["reg"],
        })

    for tset in data["timing_set"]:
        regs = []
        for index, entry in enumerate(data["timing"]):
            field = {"name": "ck", "lsb": 0, "width": entry["width"], "reset": entry["reset"],
                     "desc": entry["desc"]}
            if "sink" in tset:
                field["sink"] = f"{tset['sink']}.{entry['field']}"
            if 2 * entry["ck7600"] >= 1 << entry["width"]:
                fail(f"{entry['name']}: {entry['width']} bits do not hold twice {entry['ck7600']}")
            name = f"{tset['name']}_{entry['name']}"
            regs.append({
                "name": name, "base": name, "template": name, "copy": None, "count": 1,
                "stride": 0, "offset": tset["base"] + 4 * index, "access": tset["access"],
                "lock": tset["lock"], "desc": entry["desc"], "fields": [field], "timing": entry,
            })
        blocks.append({
            "name": tset["name"].lower(),
            "title": tset["title"],
            "base": tset["base"],
            "size": tset["size"],
            "text": data["timing_text"]["text"] if tset is data["timing_set"][0] else "",
            "timing": True,
            "set": tset["name"],
            "regs": regs,
        })

    blocks.sort(key=lambda b: b["base"])
    check(data["addr_w"], blocks)
    check_reset_map(blocks)
    return {
        "title": data["title"],
        "addr_w": data["addr_w"],
        "intro": data["intro"],
        "blocks": blocks,
        "regs": [reg for block in blocks for reg in block["regs"]],
        "timing": data["timing"],
        "timing_sets": data["timing_set"],
    }


def check(addr_w, blocks):
    for block, following in zip(blocks, blocks[1:]):
        if block["base"] + block["size"] > following["base"]:
            fail(f"block {block['name']} overlaps {following['name']}")
    if blocks[-1]["base"] + blocks[-1]["size"] > 1 << addr_w:
        fail(f"block {blocks[-1]['name']} ends beyond the address space")

    names = set()
    offsets = set()
    for block in blocks:
        for reg in block["regs"]:
            name = reg["name"]
            if name in names:
                fail(f"register {name} defined twice")
            names.add(name)
            offset = reg["offset"]
            if offset % 4 or not block["base"] <= offset < block["base"] + block["size"]:
                fail(f"{name}: offset {offset:#x} misaligned or outside block {block['name']}")
            if offset in offsets:
                fail(f"{name}: offset {offset:#x} used twice")
            offsets.add(offset)
            if reg["access"] not in ACCESS_TEXT:
                fail(f"{name}: unknown access {reg['access']}")
            used = 0
            fields = set()
            for field in reg["fields"]:
                if field["name"] in fields:
                    fail(f"{name}.{field['name']} defined twice")
                fields.add(field["name"])
                mask = field_mask(field)
                if field["lsb"] + field["width"] > 32 or used & mask:
                    fail(f"{name}.{field['name']} overlaps or leaves the register")
                used |= mask
                if field["reset"] >> field["width"]:
                    fail(f"{name}.{field['name']}: reset does not fit")
                if field.get("pulse") and (reg["access"] != "rw" or field["reset"]):
                    fail(f"{name}.{field['name']}: a pulse field is rw and resets to 0")
                if "source" in field and reg["access"] == "rw":
                    fail(f"{name}.{field['name']}: a writable field has no source")


def check_reset_map(blocks, line_bits=34):
    """The reset address map must use each line address bit once and cover the reset capacity."""
    selects = []
    capacity = 0
    for block in blocks:
        for reg in block["regs"]:
            for field in reg["fields"]:
                sink = field.get("sink", "")
                if sink.startswith("cfg.amap.") and "_sel" in sink:
                    selects.append(field["reset"])
                if sink.startswith("cfg.capacity_lines"):
                    low = int(sink.split("[")[1].split(":")[1].rstrip("]"))
                    capacity |= field["reset"] << low
    used = [value for value in selects if value < line_bits]
    if len(used) != len(set(used)):
        fail("reset address map uses a line address bit twice")
    if capacity != 1 << len(used) or sorted(used) != list(range(len(used))):
        fail("reset address map does not cover exactly the reset capacity")


def field_mask(field):
    return ((1 << field["width"]) - 1) << field["lsb"]


def reg_mask(reg, pulse=None):
    mask = 0
    for field in reg["fields"]:
        if pulse is None or bool(field.get("pulse")) == pulse:
            mask |= field_mask(field)
    return mask


def reg_reset(reg):
    value = 0
    for field in reg["fields"]:
        value |= field["reset"] << field["lsb"]
    return value


def write_mask(reg):
    return 0 if reg["access"] == "ro" else reg_mask(reg)


def bits_text(field):
    if field["width"] == 1:
        return str(field["lsb"])
    return f"{field['lsb'] + field['width'] - 1}:{field['lsb']}"


def access_text(reg):
    text = ACCESS_TEXT[reg["access"]]
    if reg["lock"]:
        text += " (ports off)"
    return text


def first_copies(desc):
    """Each single register and the first copy of each repeated one."""
    return [reg for reg in desc["regs"] if not reg["copy"]]


def header_lines(comment):
    return [
        f"{comment} Generated by {COMMAND} from {SOURCE}. Do not edit.",
        f"{comment} Edit the description and run the command again.",
    ]


# SystemVerilog package


def sv_hex(width, value):
    digits = (width + 3) // 4
    return f"{width}'h{value:0{digits}X}"


def sv_table(name, width, values):
    lines = [f"  localparam logic [NUM_REGS-1:0][{width - 1}:0] {name} = {{"]
    items = [sv_hex(width, v) for v in reversed(values)]
    lines += [f"    {item}," for item in items[:-1]] + [f"    {items[-1]}", "  };"]
    return lines


def sv_flags(name, flags):
    """A flag per register, as 64-bit chunks from the top."""
    value = sum(1 << index for index, flag in enumerate(flags) if flag)
    chunks = []
    for low in range(0, len(flags), 64):
        width = min(64, len(flags) - low)
        chunks.insert(0, sv_hex(width, (value >> low) & ((1 << width) - 1)))
    lines = [f"  localparam logic [NUM_REGS-1:0] {name} = {{"]
    joined = "    " + ", ".join(chunks)
    if len(joined) <= 100:
        return lines + [joined, "  };"]
    return lines + [f"    {chunk}," for chunk in chunks[:-1]] + [f"    {chunks[-1]}", "  };"]


def gen_package(desc):
    addr_w = desc["addr_w"]
    regs = desc["regs"]
    index = {reg["name"]: position for position, reg in enumerate(regs)}
    out = header_lines("//")
    out += ["package tmc_reg_pkg;", "",
            "  // A constant table: fields kept for software only have no user in the RTL.",
            "  /* verilator lint_off UNUSEDPARAM */", "",
            f"  localparam int REG_ADDR_W = {addr_w};",
            f"  localparam int NUM_REGS = {len(regs)};", "",
            "  // decode, access and reset tables, one entry per register in offset order"]
    out += sv_table("REG_WORD", addr_w - 2, [reg["offset"] >> 2 for reg in regs])
    out += sv_table("REG_RESET", 32, [reg_reset(reg) for reg in regs])
    out += sv_table("REG_WMASK", 32, [write_mask(reg) for reg in regs])
    out += sv_table("REG_RMASK", 32, [reg_mask(reg, pulse=False) for reg in regs])
    out += sv_table("REG_PULSE", 32, [reg_mask(reg, pulse=True) for reg in regs])
    out += sv_flags("REG_RO", [reg["access"] == "ro" for reg in regs])
    out += sv_flags("REG_W1C", [reg["access"] == "w1c" for reg in regs])
    out += sv_flags("REG_LOCK", [reg["lock"] for reg in regs])

    for block in desc["blocks"]:
        if block["timing"]:
            continue
        out += ["", f"  // {block['title']}"]
        for reg in block["regs"]:
            if reg["copy"]:
                continue
            name = reg["base"]
            if reg["copy"] is None:
                out.append(f"  localparam int IDX_{name} = {index[name]};")
                out.append(f"  localparam logic [REG_ADDR_W-1:0] {name}_OFFSET = "
                           f"{sv_hex(addr_w, reg['offset'])};")
                out.append(f"  localparam logic [31:0] {name}_RESET = {sv_hex(32, reg_reset(reg))};")
                out.append(f"  localparam logic [31:0] {name}_MASK = {sv_hex(32, reg_mask(reg))};")
            else:
                copies = [index[reg["template"].replace("{n}", str(n))]
                          for n in range(reg["count"])]
                out.append(f"  localparam int {name}_COPIES = {reg['count']};")
                line = f"  localparam int IDX_{name}[{name}_COPIES] = '{{{', '.join(map(str, copies))}}};"
                if len(line) > 100:
                    line = line.replace("'{", "'{\n    ").replace(", ", ",\n    ")
                    line = line.replace("};", "\n  };")
                out.append(line)
                out.append(f"  localparam logic [REG_ADDR_W-1:0] {name}_OFFSET = "
                           f"{sv_hex(addr_w, reg['offset'])};")
                out.append(f"  localparam int {name}_STRIDE = {reg['stride']};")
            for field in reg["fields"]:
                label = f"{name}_{field['name'].upper()}"
                out.append(f"  localparam int {label}_LSB = {field['lsb']};")
                out.append(f"  localparam int {label}_W = {field['width']};")

    out += ["", "  // timing sets, one register per field in the order below"]
    for tset in desc["timing_sets"]:
        out.append(f"  localparam logic [REG_ADDR_W-1:0] {tset['name']}_BASE = "
                   f"{sv_hex(addr_w, tset['base'])};")
        out.append(f"  localparam int IDX_{tset['name']} = {index[tset['name'] + '_' + desc['timing'][0]['name']]};")
    out.append(f"  localparam int TIM_REGS = {len(desc['timing'])};")
    for position, entry in enumerate(desc["timing"]):
        out.append(f"  localparam int TIM_{entry['name']}_IDX = {position};")
        out.append(f"  localparam int TIM_{entry['name']}_W = {entry['width']};")

    out += ["", "  /* verilator lint_on UNUSEDPARAM */", "", "endpackage", ""]
    return "\n".join(out)


# C header


def gen_header(desc):
    out = ["/* " + line[3:] + " */" for line in header_lines("//")]
    out += ["#ifndef TMC_REGS_H", "#define TMC_REGS_H", ""]
    out.append(f"#define TMC_REG_SPACE_SIZE 0x{1 << desc['addr_w']:X}u")

    for block in desc["blocks"]:
        out += ["", f"/* {block['title']} */"]
        if block["timing"]:
            out.append(f"#define TMC_{block['set']}_BASE 0x{block['base']:03X}u")
        for reg in block["regs"]:
            if reg["copy"]:
                continue
            name = f"TMC_{reg['base']}"
            out.append(f"#define {name}_OFFSET 0x{reg['offset']:03X}u /* {access_text(reg)} */")
            if reg["copy"] is not None:
                out.append(f"#define {name}_STRIDE 0x{reg['stride']:X}u")
                out.append(f"#define {name}_COUNT {reg['count']}u")
            out.append(f"#define {name}_RESET 0x{reg_reset(reg):08X}u")
            for field in reg["fields"]:
                label = f"{name}_{field['name'].upper()}"
                out.append(f"#define {label}_SHIFT {field['lsb']}u")
                out.append(f"#define {label}_WIDTH {field['width']}u")
                out.append(f"#define {label}_MASK 0x{field_mask(field):08X}u")
                out.append(f"#define {label}_RESET 0x{field['reset']:X}u")

    out += ["", "#endif", ""]
    return "\n".join(out)


# register tables


def rst_table(title, header, rows, widths):
    out = [f".. list-table:: {title}", "   :header-rows: 1", f"   :widths: {' '.join(map(str, widths))}", ""]
    for row in [header] + rows:
        first = True
        for cell in row:
            out.append(f"   {'* -' if first else '  -'} {cell}".rstrip())
            first = False
    out.append("")
    return out


def doc_access(reg, field):
    if field.get("pulse"):
        return "W1P"
    return access_text(reg)


def gen_doc(desc):
    out = [".. " + line[3:] for line in header_lines("//")]
    out += ["", "Registers", "---------", ""]
    out += desc["intro"].strip().split("\n")
    out.append("")

    rows = [[f"0x{b['base']:03X}-0x{b['base'] + b['size'] - 1:03X}", b["title"]]
            for b in desc["blocks"]]
    last = desc["blocks"][-1]
    top = last["base"] + last["size"]
    if top < 1 << desc["addr_w"]:
        rows.append([f"0x{top:03X}-0x{(1 << desc['addr_w']) - 1:03X}", "Unassigned"])
    out += rst_table("Address map", ["Range", "Block"], rows, [20, 80])

    for block in desc["blocks"]:
        out += [block["title"], "~" * len(block["title"]), ""]
        if block["text"]:
            out += block["text"].strip().split("\n")
            out.append("")
        if block["timing"]:
            rows = []
            for reg in block["regs"]:
                field = reg["fields"][0]
                rows.append([f"0x{reg['offset']:03X}", reg["name"], bits_text(field),
                             access_text(reg), str(field["reset"]), str(reg["timing"]["ck7600"]),
                             reg["desc"]])
            header = ["Offset", "Register", "Bits", "Access", "Reset (DDR5-3200)", "DDR5-7600",
                      "Description"]
            out += rst_table(block["title"] + " registers", header, rows,
                             [8, 18, 6, 10, 10, 9, 39])
            continue
        rows = []
        for reg in block["regs"]:
            if reg["copy"]:
                continue
            offset = f"0x{reg['offset']:03X}"
            desc_text = reg["desc"]
            if reg["copy"] is not None:
                offset += f" + 0x{reg['stride']:X}n"
                desc_text += f" (n = 0 to {reg['count'] - 1})"
            rows.append([offset, reg["template"].replace("{n}", "n"), "", "31:0",
                         access_text(reg), f"0x{reg_reset(reg):08X}", desc_text])
            for field in reg["fields"]:
                rows.append(["", "", field["name"], bits_text(field), doc_access(reg, field),
                             f"0x{field['reset']:X}", field["desc"]])
        header = ["Offset", "Register", "Field", "Bits", "Access", "Reset", "Description"]
        out += rst_table(block["title"] + " registers", header, rows, [9, 14, 12, 6, 7, 11, 41])

    return "\n".join(out).rstrip("\n") + "\n"


# testbench table


def gen_tb(desc):
    regs = desc["regs"]
    count = len(regs)
    out = header_lines("//")
    out.append(f"localparam int NUM_REGS = {count};")

    def array(kind, name, values):
        out.append(f"localparam {kind} {name} [NUM_REGS] = '{{")
        for start in range(0, count, 6):
            chunk = ", ".join(values[start:start + 6])
            tail = "," if start + 6 < count else ""
            out.append(f"  {chunk}{tail}")
        out.append("};")

    array("string", "REG_NAME", [f'"{r["name"]}"' for r in regs])
    array("logic [11:0]", "REG_OFFSET", [sv_hex(12, r["offset"]) for r in regs])
    array("logic [31:0]", "REG_RESET", [sv_hex(32, reg_reset(r)) for r in regs])
    array("logic [31:0]", "REG_MASK", [sv_hex(32, reg_mask(r)) for r in regs])
    array("logic [31:0]", "REG_PULSE", [sv_hex(32, reg_mask(r, pulse=True)) for r in regs])
    array("string", "REG_ACCESS", [f'"{r["access"]}"' for r in regs])
    array("bit", "REG_LOCK", ["1'b1" if r["lock"] else "1'b0" for r in regs])

    out.append("")
    for position, reg in enumerate(regs):
        if reg["name"].startswith(("ATIM_", "STIM_")):
            continue
        out.append(f"localparam int IDX_{reg['name']} = {position};")
        if reg["copy"]:
            continue
        for field in reg["fields"]:
            label = f"{reg['base']}_{field['name'].upper()}"
            out.append(f"localparam int {label}_LSB = {field['lsb']};")
            out.append(f"localparam int {label}_W = {field['width']};")
    first_tim = [i for i, r in enumerate(regs) if r["name"].startswith("ATIM_")][0]
    first_stim = [i for i, r in enumerate(regs) if r["name"].startswith("STIM_")][0]
    out.append(f"localparam int IDX_ATIM_FIRST = {first_tim};")
    out.append(f"localparam int IDX_STIM_FIRST = {first_stim};")
    out.append(f"localparam int NUM_TIM = {len(desc['timing'])};")

    out += ["", "// Compares every register-driven output with the register images in img.",
            "function automatic int sink_errors(input logic [31:0] img[NUM_REGS]);",
            "  int errors = 0;"]
    for position, reg in enumerate(regs):
        for field in reg["fields"]:
            if "sink" not in field:
                continue
            top = field["lsb"] + field["width"] - 1
            value = f"img[{position}][{top}:{field['lsb']}]"
            out.append(f"  if (32'({field['sink']}) !== 32'({value})) begin")
            out.append(f"    $display(\"sink %s.%s: output %0h, register %0h\", "
                       f"\"{reg['name']}\", \"{field['name']}\", {field['sink']}, {value});")
            out.append("    errors++;")
            out.append("  end")
    out += ["  return errors;", "endfunction", ""]

    out += ["// Expected image of every status register from the status inputs.",
            "function automatic void source_images(ref logic [31:0] img[NUM_REGS]);"]
    for position, reg in enumerate(regs):
        if reg["access"] != "ro" or not any("source" in f for f in reg["fields"]):
            continue
        out.append(f"  img[{position}] = '0;")
        for field in reg["fields"]:
            top = field["lsb"] + field["width"] - 1
            out.append(f"  img[{position}][{top}:{field['lsb']}] = "
                       f"{field['width']}'({field['source']});")
    out += ["endfunction", "",
            "// Interrupt source of every IRQ_RAW bit.",
            "function automatic logic [31:0] irq_source_bits();",
            "  logic [31:0] bits = '0;"]
    for reg in regs:
        if reg["name"] == "IRQ_RAW":
            for field in reg["fields"]:
                top = field["lsb"] + field["width"] - 1
                out.append(f"  bits[{top}:{field['lsb']}] = {field['width']}'({field['source']});")
    out += ["  return bits;", "endfunction", ""]
    return "\n".join(out)


def outputs(desc):
    return {
        OUT_PKG: gen_package(desc),
        OUT_HEADER: gen_header(desc),
        OUT_DOC: gen_doc(desc),
        OUT_TB: gen_tb(desc),
    }


def main(argv):
    check_only = "--check" in argv[1:]
    try:
        desc = load(ROOT / SOURCE)
    except (DescriptionError, KeyError, tomllib.TOMLDecodeError) as err:
        print(f"{SOURCE}: {err}", file=sys.stderr)
        return 1

    stale = []
    for rel, text in outputs(desc).items():
        path = ROOT / rel
        if check_only:
            if not path.exists() or path.read_text() != text:
                stale.append(rel)
            continue
        path.parent.mkdir(parents=True, exist_ok=True)
        path.write_text(text)
    for rel in stale:
        print(f"{rel} is not up to date, run {COMMAND}", file=sys.stderr)
    return 1 if stale else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
