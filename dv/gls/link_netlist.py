#!/usr/bin/env python3
"""Runs of make synth below a unit, and their netlists linked into one file for simulation."""
import argparse
import os
import re
import sys

LEVEL = re.compile(r"^LEVEL_(\w+)\s*:=\s*(.*)$")
MODULE = re.compile(r"^\s*module\s+(\S+?)\s*[(;]", re.M)
# Yosys writes a black box's parameter list on its instance, which no netlist module takes.
PARAMETERS = re.compile(r"#\(\s*(?:\.[\w$\\]+\s*\([^()]*\)\s*,?\s*)*\)")


def read_levels(makefile):
    """LEVEL_<run> lists of syn/synth.mk, with continuation lines joined."""
    levels = {}
    with open(makefile) as text:
        joined = text.read().replace("\\\n", " ")
    for line in joined.splitlines():
        match = LEVEL.match(line)
        if match:
            levels[match.group(1)] = match.group(2).split()
    return levels


def runs_below(unit, levels):
    """Runs in the order of synth.mk's runs_below: every run below a level, then the level."""
    runs = []
    for child in levels.get(unit, []):
        runs += runs_below(child, levels)
    return runs + [unit]


def split_modules(text):
    """(name, text) of every module of a netlist, in order."""
    starts = [match.start() for match in MODULE.finditer(text)]
    modules = []
    for index, start in enumerate(starts):
        end = text.find("endmodule", start)
        if end < 0 or (index + 1 < len(starts) and end > starts[index + 1]):
            sys.exit("link_netlist: module without endmodule")
        end += len("endmodule")
        modules.append((MODULE.match(text, start).group(1), text[start:end]))
    return modules


def link(runs, netlists, levels, output):
    defined = {}
    duplicates = []
    with open(output, "w") as out:
        for run, netlist in zip(runs, netlists):
            with open(netlist) as text:
                body = text.read()
            if run in levels:
                body = PARAMETERS.sub("", body)
            for name, module in split_modules(body):
                if name in defined:
                    # The same parameter set gives the same name, so a second copy is dropped.
                    duplicates.append(f"{name} ({run}, first in {defined[name]})")
                    continue
                defined[name] = run
                out.write(module + "\n\n")
    for run in runs:
        if run not in defined:
            sys.exit(f"link_netlist: no module {run} in its netlist")
    missing = [run for run in levels if run in runs and not set(levels[run]) <= set(defined)]
    if missing:
        sys.exit(f"link_netlist: units of {' '.join(missing)} have no netlist")
    print(f"link_netlist: {len(runs)} netlists, {len(defined)} modules in {output}")
    for line in duplicates:
        print(f"link_netlist: dropped a second copy of {line}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("unit")
    parser.add_argument("--makefile", default="syn/synth.mk")
    parser.add_argument("--netlists", nargs="*", help="netlist of each run, in the order of runs")
    parser.add_argument("--output", help="linked netlist")
    args = parser.parse_args()
    levels = read_levels(args.makefile)
    runs = runs_below(args.unit, levels)
    if args.output is None:
        print("\n".join(runs))
        return
    if args.netlists is None or len(args.netlists) != len(runs):
        sys.exit(f"link_netlist: {args.unit} takes the netlists of {' '.join(runs)}")
    for netlist in args.netlists:
        if not os.path.isfile(netlist):
            sys.exit(f"link_netlist: no netlist {netlist}")
    link(runs, args.netlists, levels, args.output)


if __name__ == "__main__":
    main()
