#!/usr/bin/env python3
"""Cells and worst setup slack per unit of a synthesized design; fails on a missing report."""
import collections
import pathlib
import re
import sys

# levels of the hierarchy that only wire units together
PASS_THROUGH = {"u_subch"}


def unit_of(path):
    parts = [p for p in re.split(r"[./]", path) if p]
    kept = []
    for part in parts:
        kept.append(part)
        if part.startswith("u_") and part not in PASS_THROUGH:
            break
    return ".".join(kept) if kept and kept[-1].startswith("u_") else "(top)"


def main():
    run_dir = pathlib.Path(sys.argv[1])
    design = sys.argv[2]
    reports = run_dir / "reports" / "asap7" / design / design
    stat = reports / "synth_stat.txt"
    timing = reports / "timing_end.txt"
    for path in (stat, timing):
        if not path.is_file():
            sys.exit(f"report: {path} is missing")

    cells = collections.Counter()
    module = None
    for line in stat.read_text().splitlines():
        head = re.match(r"=== (.+) ===", line)
        if head:
            module = head.group(1)
            continue
        count = re.match(r"\s+(\d+)\s+\S+\s+cells$", line)
        if count and module and module != "design hierarchy":
            instance = module.split("$", 1)[1] if "$" in module else design
            instance = instance.split(".", 1)[1] if "." in instance else ""
            cells[unit_of(instance)] += int(count.group(1))
    if not cells:
        sys.exit("report: no cell count found")

    worst = {}
    for line in timing.read_text().splitlines():
        fields = [f for f in line.split() if f not in ("(VIOLATED)", "(MET)")]
        if len(fields) < 4 or not re.match(r"-?[\d.]+$", fields[-1]):
            continue
        slack = float(fields[-1])
        unit = unit_of(fields[0])
        if unit not in worst or slack < worst[unit][0]:
            worst[unit] = (slack, fields[0])
    if not worst:
        sys.exit("report: no endpoint slack found")

    print(f"{'unit':40} {'cells':>8} {'worst slack ps':>15}  endpoint")
    for unit in sorted(set(cells) | set(worst)):
        slack, endpoint = worst.get(unit, (None, ""))
        shown = f"{slack:15.1f}" if slack is not None else f"{'-':>15}"
        print(f"{unit:40} {cells.get(unit, 0):8d} {shown}  {endpoint}")
    print(f"{'total':40} {sum(cells.values()):8d}")


if __name__ == "__main__":
    main()
