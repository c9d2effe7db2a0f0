#!/usr/bin/env python3
"""Figures of a synth run (cells and slack per unit, paths between units) or of a layout run"""
import collections
import json
import pathlib
import re
import sys

SLACK = r"-?\d+(?:\.\d+)?"
# the controller clock, 480 MHz
CLOCK_PERIOD = 2080.0


def fail(message):
    sys.exit(f"report: {message}")


def read(path):
    if not path.is_file():
        fail(f"{path} is missing")
    return path.read_text().splitlines()


def parse_tabbed(path, fields):
    rows = []
    for number, line in enumerate(read(path), 1):
        row = line.split("\t")
        if len(row) != fields:
            fail(f"{path}:{number}: cannot parse '{line}'")
        rows.append(row)
    return rows


def parse_summary(path):
    """Startpoint, endpoint and slack of the worst path to every endpoint"""
    rows = []
    lines = read(path)
    if len(lines) < 2 or not lines[0].startswith("Startpoint") or not lines[1].startswith("---"):
        fail(f"{path}: no path summary")
    for number, line in enumerate(lines[2:], 3):
        match = re.fullmatch(rf"(\S+) \(\S+\)\s+(\S+) \(\S+\)\s+({SLACK})", line.strip())
        if match:
            rows.append((match.group(1), match.group(2), float(match.group(3))))
        elif line.strip():
            fail(f"{path}:{number}: cannot parse '{line}'")
    if not rows:
        fail(f"{path}: no endpoint")
    return rows


def stat_cells(path):
    totals = [int(m.group(1)) for m in
              (re.match(r"\s+(\d+)\s+\S+\s+cells$", line) for line in read(path)) if m]
    if not totals:
        fail(f"{path}: no cell count")
    return totals[-1]


def option(args, name):
    """Words after --name up to the next option"""
    if name not in args:
        return []
    rest = args[args.index(name) + 1:]
    return rest[:next((i for i, word in enumerate(rest) if word.startswith("--")), len(rest))]


def synth(out, top, args):
    runs = option(["--runs"] + args, "--runs")
    levels = set(option(args, "--levels"))
    glue = set(option(args, "--glue"))
    sections = option(args, "--sections")
    reports = out / "reports" / "asap7" / top / top

    units = {}
    for path, module, cells in parse_tabbed(reports / "units.txt", 3):
        if not cells.isdigit():
            fail(f"units.txt: bad cell count for {path}")
        units[path] = (module, int(cells))
    modules = {module for module, _ in units.values()}
    for run in runs:
        if run not in modules and run != top:
            fail(f"unit {run} is not in the linked design")
        stat = out / "reports" / "asap7" / run / run / "synth_stat.txt"
        if run not in levels:
            cells = stat_cells(stat)
            linked = {count for module, count in units.values() if module == run}
            if linked and linked != {cells}:
                fail(f"{run}: {cells} cells in synthesis but {linked} linked")
        elif not stat.is_file():
            fail(f"{stat} is missing")

    # unit of a pin is the longest unit path above it. A port of a wiring level stands alone.
    def unit_of(pin):
        if "/" not in pin:
            return "(port)" if top in levels else top
        above = [path for path in units if pin.startswith(path + "/")]
        return max(above, key=len) if above else top

    summary = parse_summary(reports / "timing_summary.txt")
    worst = {}
    cross = {}
    for start, end, slack in summary:
        end_unit = unit_of(end)
        start_unit = unit_of(start)
        if end_unit not in worst or slack < worst[end_unit][0]:
            worst[end_unit] = (slack, start, end)
        if start_unit != end_unit:
            pair = (start_unit, end_unit)
            if pair not in cross or slack < cross[pair][0]:
                cross[pair] = (slack, start, end)
    # A module synthesized inside its level's netlist (tmc_sync, tmc_maint_arb) is part of the
    # level's glue, and a combinational one has no endpoint of its own.
    targets = set(runs) | set(sections)
    owner = {}
    for path, (module, _) in units.items():
        if module in levels:
            continue
        if module.split("$")[0] not in targets:
            parent = path.rpartition("/")[0] or top
            owner.setdefault(parent, []).append(path)
        elif path not in worst:
            fail(f"no timed endpoint in {path} ({module})")

    # a level's own cells are laid out as its glue, so a level without one must have none
    for path, (module, cells) in units.items():
        if module in levels and module not in glue and (cells or path in owner):
            fail(f"{path} ({module}) has cells of its own and no glue layout")
    for parent, paths in owner.items():
        if parent not in units or units[parent][0] not in levels:
            fail(f"{', '.join(paths)} lies in no level's glue")

    entering = {}
    for path, start, end, slack in parse_tabbed(reports / "timing_inputs.txt", 4):
        if path not in units or not re.fullmatch(SLACK, slack):
            fail(f"timing_inputs.txt: cannot parse '{path} {start} {end} {slack}'")
        entering[path] = (float(slack), start, end)

    traced = collections.defaultdict(dict)
    for bus, start, end, slack in parse_tabbed(reports / "timing_trace.txt", 4):
        if not re.fullmatch(SLACK, slack):
            fail(f"timing_trace.txt: cannot parse slack '{slack}'")
        end_unit = unit_of(end)
        if end_unit not in traced[bus] or float(slack) < traced[bus][end_unit][0]:
            traced[bus][end_unit] = (float(slack), start, end)

    print(f"Cells and worst setup slack per unit ({top}, ps)")
    print(f"{'unit':34} {'module':14} {'cells':>8} {'worst':>8} {'entering':>9}  worst path")
    for path in sorted(set(units) | set(worst)):
        module, cells = units.get(path, ("", 0))
        slack, start, end = worst.get(path, (None, "", ""))
        shown = f"{slack:8.1f}" if slack is not None else f"{'-':>8}"
        inward = f"{entering[path][0]:9.1f}" if path in entering else f"{'-':>9}"
        route = f"{start} -> {end}" if end else ""
        print(f"{path:34} {module:14} {cells:8d} {shown} {inward}  {route}")
    print(f"{'total':34} {'':14} {sum(c for _, c in units.values()):8d} "
          f"{min(s for s, _, _ in worst.values()):8.1f}")

    if entering:
        print("\nWorst path entering each unit through its inputs")
    for path in sorted(entering):
        slack, start, end = entering[path]
        print(f"{path:34} {slack:8.1f}  from {unit_of(start)}: {start} -> {end}")

    if top in levels:
        print("\nWorst endpoint paths between units (start unit -> end unit)")
    for (start_unit, end_unit), (slack, start, end) in sorted(
            cross.items(), key=lambda item: item[1][0])[:30 if top in levels else 0]:
        print(f"{start_unit:34} -> {end_unit:34} {slack:8.1f}  {start} -> {end}")

    for bus in sorted(traced):
        print(f"\nEndpoints reached through {bus}")
        for end_unit, (slack, start, end) in sorted(traced[bus].items(), key=lambda i: i[1][0]):
            print(f"{end_unit:34} {slack:8.1f}  {start} -> {end}")

    # Wired boundaries between layout targets: the time that the two budgets leave must fit in
    # the period less the wire allowance, and the driver must keep the earliest arrival that
    # the load assumes.
    problems = []
    if sections:
        for section in sections:
            read(reports / "ports" / f"{section}.sdc")
        rows = parse_tabbed(reports / "boundaries.txt", 6)
        worst = ("-", "-", "-", "-")
        for driver, load, used, limit, kept, assumed in rows:
            if not all(re.fullmatch(SLACK, value) for value in (used, limit, kept, assumed)):
                fail(f"boundaries.txt: cannot parse '{driver} {load} {used} {limit}'")
            if float(used) > float(limit) or float(assumed) > float(kept):
                problems.append(f"boundary {driver} -> {load} ({used} of {limit} ps, "
                                f"earliest {kept} against {assumed} ps)")
            if worst[2] == "-" or float(used) > float(worst[2]):
                worst = (driver, load, used, limit)
        print(f"\n{len(rows)} wired boundaries between layout targets, the fullest "
              f"{worst[0]} -> {worst[1]} with {worst[2]} of {worst[3]} ps")

    negative = [(slack, start, end) for start, end, slack in summary if slack < 0]
    if negative:
        slack, start, end = min(negative)
        problems.append(f"{len(negative)} negative endpoints, worst {slack:.1f} ps "
                        f"({start} -> {end})")
    if problems:
        fail("\n".join(problems))


def netlist_ports(path):
    """Bits of every port of the routed netlist but the clock, with their direction"""
    ports = {}
    for line in read(path):
        match = re.fullmatch(r"\s*(input|output|inout)\s+(?:\[(\d+):(\d+)\]\s+)?(\S+)\s*;", line)
        if not match:
            continue
        kind, high, low, name = match.groups()
        name = name.lstrip("\\")
        if high is None:
            ports[name] = kind
        else:
            for bit in range(min(int(high), int(low)), max(int(high), int(low)) + 1):
                ports[f"{name}[{bit}]"] = kind
    if not ports:
        fail(f"{path}: no port")
    ports.pop("clk", None)
    return ports


def port_delays(path, ports):
    """Clock period of the final SDC, and the ports that lack a minimum or a maximum delay"""
    period = None
    bounds = collections.defaultdict(set)
    for number, line in enumerate(read(path), 1):
        if line.startswith("create_clock"):
            match = re.search(rf"-period ({SLACK})", line)
            if not match:
                fail(f"{path.name}:{number}: cannot parse '{line}'")
            period = float(match.group(1))
            continue
        match = re.match(r"set_(input|output)_delay\s", line)
        if not match:
            continue
        names = re.search(r"\[get_ports \{(.*)\}\]\s*$", line)
        if not names:
            fail(f"{path.name}:{number}: cannot parse '{line}'")
        given = {flag for flag in ("min", "max") if f" -{flag} " in f" {line} "} or {"min", "max"}
        for name in re.findall(r"\{([^{}]*)\}|(\S+)", names.group(1)):
            port = (name[0] or name[1]).lstrip("\\")
            bounds[(match.group(1), port)] |= given
    missing = sorted(port for port, kind in ports.items()
                     if bounds.get(("input" if kind == "input" else "output", port)) != {"min", "max"})
    return period, missing


def layout(out, unit, variant):
    logs = out / "logs" / "asap7" / unit / variant
    results = out / "results" / "asap7" / unit / variant
    figures = {}
    for number, line in enumerate(read(out / "reports" / "asap7" / unit / variant / "signoff.txt"),
                                  1):
        match = re.fullmatch(rf"(\w+) ({SLACK})", line)
        if not match:
            fail(f"signoff.txt:{number}: cannot parse '{line}'")
        figures[match.group(1)] = float(match.group(2))
    for log, key, name in (("5_2_route.json", "detailedroute__route__drc_errors", "drc_errors"),
                           ("6_report.json", "finish__design__instance__count", "cells"),
                           ("6_report.json", "finish__design__instance__area", "area_um2"),
                           ("6_report.json", "finish__design__instance__utilization",
                            "utilization")):
        metrics = json.loads("\n".join(read(logs / log)))
        if key not in metrics:
            fail(f"{log} has no {key}")
        figures[name] = float(metrics[key])

    seconds = 0
    peak = 0
    for path in sorted(logs.glob("[0-9]_*.log")):
        for line in read(path):
            if not line.startswith("Elapsed time:"):
                continue
            # under an hour the time reads m:ss.cc, from an hour on h:mm:ss
            match = re.match(r"Elapsed time: (?:(\d+):)?(\d+):(\d+)(?:\.\d+)?\[h:\]min:sec\..*"
                             r"Peak memory: (\d+)KB", line)
            if not match:
                fail(f"{path.name}: unparsed step time: {line}")
            else:
                hours, minutes, secs, kbytes = (int(g or 0) for g in match.groups())
                seconds += 3600 * hours + 60 * minutes + secs
                peak = max(peak, kbytes)
    if not seconds:
        fail(f"no step times in {logs}")
    figures["run_minutes"] = round(seconds / 60, 1)
    figures["peak_memory_gb"] = round(peak / 1024 ** 2, 1)

    # the stated clock and a minimum and a maximum delay on every port
    period, missing = port_delays(results / "6_final.sdc", netlist_ports(results / "6_final.v"))
    if period is None:
        fail("6_final.sdc has no clock")
    figures["clock_period_ps"] = period
    figures["ports_without_delays"] = len(missing)

    checks = [f"{check}_wns_{corner}" for corner in ("WC", "BC") for check in ("setup", "hold")]
    required = ("clock_period_ps", "ports_without_delays", "unrouted_nets", "drc_errors", *checks,
                *(name.replace("wns", "tns") for name in checks), "cells", "area_um2",
                "utilization", "run_minutes", "peak_memory_gb")
    missing = [name for name in required if name not in figures]
    if missing:
        fail(f"missing {', '.join(missing)}")
    print(f"Layout of {unit if variant == unit else f'the {variant} of {unit}'}")
    for name in required:
        print(f"  {name:16} {figures[name]:g}")
    problems = [name for name in ("ports_without_delays", "unrouted_nets", "drc_errors")
                if figures[name]]
    if period != CLOCK_PERIOD:
        problems.append(f"clock period {period:g} ps")
    if missing:
        print(f"  ports without a minimum or a maximum delay: {' '.join(missing[:8])}"
              f"{' ...' if len(missing) > 8 else ''}")
    problems += [name for name in checks if figures[name] < 0]
    if problems:
        fail(f"{unit} fails on {', '.join(problems)}")


def layouts(out, units):
    """One line per layout target: its result, or why it has none"""
    failed = 0
    print(f"{'unit':24} {'result':7} {'setup WC/BC (ps)':>18} {'hold WC/BC (ps)':>16} "
          f"{'DRC':>5} {'unrouted':>8}")
    for entry in units:
        unit, _, variant = entry.partition(":")
        result = out / "layout" / f"{unit}.txt"
        signoff = out / "reports" / "asap7" / unit / (variant or unit) / "signoff.txt"
        figures = {}
        if result.is_file():
            for line in read(result)[1:]:
                name, value = line.split()
                figures[name] = value
            verdict = "pass"
        else:
            failed += 1
            verdict = "fails" if signoff.is_file() else "none"
            if signoff.is_file():
                for line in read(signoff):
                    name, value = line.split()
                    figures[name] = value
        setup = f"{figures.get('setup_wns_WC', '-')}/{figures.get('setup_wns_BC', '-')}"
        hold = f"{figures.get('hold_wns_WC', '-')}/{figures.get('hold_wns_BC', '-')}"
        print(f"{unit + (' glue' if variant == 'glue' else ''):24} {verdict:7} {setup:>18} {hold:>16} {figures.get('drc_errors', '-'):>5} "
              f"{figures.get('unrouted_nets', '-'):>8}")
    print(f"{len(units) - failed} of {len(units)} layouts pass")
    if failed:
        fail(f"{failed} layouts fail or did not finish (see {out / 'layout'})")


def main():
    if len(sys.argv) < 4 or sys.argv[1] not in ("synth", "layout", "layouts"):
        fail("usage: report.py synth <dir> <top> <run>... [--levels <level>...] "
             "[--sections <target>...] | "
             "report.py layout <dir> <unit> [<flow variant>] | report.py layouts <dir> <unit>...")
    if sys.argv[1] == "synth":
        synth(pathlib.Path(sys.argv[2]), sys.argv[3], sys.argv[4:])
    elif sys.argv[1] == "layout":
        layout(pathlib.Path(sys.argv[2]), sys.argv[3], sys.argv[4] if len(sys.argv) > 4 else sys.argv[3])
    else:
        layouts(pathlib.Path(sys.argv[2]), sys.argv[3:])


if __name__ == "__main__":
    main()
