#!/usr/bin/env python3
"""Netlist for Icarus with every ASAP7 cell instance replaced by the primitives of its model.

Icarus spends most of its memory on the scope and port nets of each cell instance, about 8 kB a
cell, which the whole design cannot afford. The cell functions, including the flip-flop UDPs
and their X handling, are those of the PDK models. Their timing checks are dropped, as Icarus
runs them without timing anyway, so a delayed input is the input itself and the notifier never
changes.
"""
import argparse
import re
import sys

CELL = re.compile(r"\bmodule\s+(\w+)\s*\(([^)]*)\)\s*;(.*?)\bendmodule", re.S)
PRIMITIVE = re.compile(r"\bprimitive\s+(\w+)\b.*?\bendprimitive", re.S)
STATEMENT = re.compile(r"^(\w+)\s*\((.*)\)$", re.S)
INSTANCE = re.compile(r"^\s*(\w+)\s+(\S+)\s*\(\s*$")
ATTRIBUTE = re.compile(r"^\s*\(\*.*\*\)\s*$")
PIN = re.compile(r"^\s*\.(\w+)\((.*)\)\s*,?\s*$")


def read_cells(paths):
    cells = {}
    primitives = {}
    for path in paths:
        with open(path) as text:
            source = text.read()
        source = re.sub(r"\bspecify\b.*?\bendspecify\b", "", source, flags=re.S)
        source = re.sub(r"//[^\n]*", "", source)
        for match in PRIMITIVE.finditer(source):
            primitives.setdefault(match.group(1), match.group(0))
        for match in CELL.finditer(source):
            name, _, body = match.groups()
            outputs, locals_, gates = set(), [], []
            for statement in body.split(";"):
                statement = " ".join(statement.split())
                if not statement:
                    continue
                word = statement.split()[0]
                names = [n.strip() for n in statement[len(word):].split(",")]
                if word == "output":
                    outputs.update(names)
                elif word == "input":
                    pass
                elif word in ("wire", "reg"):
                    locals_ += [n for n in names if not n.startswith("delayed_") and n != "notifier"]
                else:
                    gate = STATEMENT.match(statement)
                    if not gate:
                        sys.exit(f"inline_cells: {name}: cannot read '{statement}'")
                    terms = [t.strip() for t in gate.group(2).split(",")]
                    gates.append((gate.group(1), terms))
            cells[name] = (outputs, locals_, gates)
    return cells, primitives


def expand(cell, pins, index, cells, out):
    """Primitives of one cell instance, its local nets named after the instance's index."""
    outputs, locals_, gates = cells[cell]
    names = {}
    for net in locals_:
        names[net] = f"gls_c{index}_{net}"
        out.write(f"  wire {names[net]};\n")
    for pin in outputs:
        if not pins.get(pin, "").strip():
            names[pin] = f"gls_c{index}_{pin}"
            out.write(f"  wire {names[pin]};\n")

    def term(text):
        text = re.sub(r"^delayed_", "", text)
        if text == "notifier":
            return "gls_notifier"
        if text in names:
            return names[text]
        if text in pins:
            return pins[text] if pins[text] else "1'bx"
        return text

    for primitive, terms in gates:
        out.write(f"  {primitive} ({', '.join(term(t) for t in terms)});\n")


def inline(netlist, cells, primitives, output):
    count = 0
    with open(netlist) as text, open(output, "w") as out:
        for name in sorted(primitives):
            out.write(primitives[name] + "\n\n")
        notifier = False
        lines = iter(text)
        for line in lines:
            if re.match(r"\s*module\b", line):
                notifier = False
            if ATTRIBUTE.match(line):
                continue
            match = INSTANCE.match(line)
            if not match or match.group(1) not in cells:
                out.write(line)
                continue
            pins = {}
            for pin_line in lines:
                if pin_line.strip() == ");":
                    break
                pin = PIN.match(pin_line)
                if not pin:
                    sys.exit(f"inline_cells: cannot read pin '{pin_line.strip()}' of {match.group(2)}")
                # an escaped name ends at white space, so it keeps one
                pins[pin.group(1)] = pin.group(2).strip() + " "
            if not notifier:
                out.write("  reg gls_notifier;\n")
                notifier = True
            expand(match.group(1), pins, count, cells, out)
            count += 1
    print(f"inline_cells: {count} cell instances inlined into {output}")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("netlist")
    parser.add_argument("output")
    parser.add_argument("--cells", nargs="+", required=True, help="cell model files of the PDK")
    args = parser.parse_args()
    cells, primitives = read_cells(args.cells)
    inline(args.netlist, cells, primitives, args.output)


if __name__ == "__main__":
    main()
