#!/usr/bin/env python3
"""Apply each mutant of the units in ci_units.txt to a copy and run the test that kills it."""
import argparse
import concurrent.futures
import pathlib
import os
import shutil
import signal
import subprocess
import sys
import threading
import time

HERE = pathlib.Path(__file__).resolve().parent
ROOT = HERE.parent.parent
TABLE = HERE / "mutants.tsv"
COLUMNS = ["id", "unit", "kind", "file", "line", "bench", "old", "new", "test"]
NO_TEST = "-"
UNKNOWN = "?"
# benches whose builds take longest, started first so that no long build is left for the end
SLOW_FIRST = ["sched", "top", "rob", "timing", "prac"]


def bench_paths(bench):
    name, _, only = bench.partition(":")
    if name == "top":
        return "dv/tb/files.f", "tb_top", "dv/tests/tests.txt", only
    return f"dv/unit/{name}/files.f", f"tb_{name}", f"dv/unit/{name}/tests.txt", only


def read_table():
    lines = TABLE.read_text().splitlines()
    if not lines or lines[0].split("\t") != COLUMNS:
        sys.exit(f"mutants: the header of {TABLE.name} must be: {' '.join(COLUMNS)}")
    rows = []
    for number, line in enumerate(lines[1:], 2):
        if not line.strip():
            continue
        row = line.split("\t")
        if len(row) != len(COLUMNS) or not row[8].strip():
            sys.exit(f"mutants: {TABLE.name}:{number}: expected {len(COLUMNS)} tab-separated fields")
        rows.append(row)
    return lines[0], rows


def read_pairs(name):
    """Id and the rest of the line, from a list file of this folder."""
    path = HERE / name
    pairs = {}
    if path.exists():
        for line in path.read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                ident, rest = line.split(None, 1)
                pairs[ident] = rest
    return pairs


def known_failures():
    path = ROOT / "dv" / "known_issues.txt"
    if not path.exists():
        return set()
    return {l.split()[0] for l in path.read_text().splitlines() if l.strip() and not l.startswith("#")}


def bench_tests(work, tests, only):
    specs = []
    for spec in (work / tests).read_text().splitlines():
        if not spec.strip() or spec.startswith("#"):
            continue
        name, *args = spec.split()
        if not only or name == only:
            specs.append((name, args))
    return specs


def run_timed(command, cwd, timeout=None, shell=False):
    """Exit status (None after a time-out), output, and the processor seconds of the command
    and its children."""
    process = subprocess.Popen(command, cwd=cwd, shell=shell, stdout=subprocess.PIPE,
                               stderr=subprocess.STDOUT, text=True, start_new_session=True)
    expired = threading.Event()

    def expire():
        expired.set()
        os.killpg(process.pid, signal.SIGKILL)

    timer = threading.Timer(timeout, expire) if timeout else None
    if timer:
        timer.start()
    output = process.stdout.read()
    process.stdout.close()
    _, status, usage = os.wait4(process.pid, 0)
    process.returncode = os.waitstatus_to_exitcode(status)
    if timer:
        timer.cancel()
    seconds = usage.ru_utime + usage.ru_stime
    return (None if expired.is_set() else process.returncode), output, seconds


def run_test(work, args, timeout, spent):
    """True if the test passes, False if it fails, None on a wall-clock time-out."""
    status, output, seconds = run_timed([str(work / "obj" / "sim")] + args, work, timeout)
    spent["test"] += seconds
    if status is None:
        return None
    return (status == 0 and "\nTEST PASSED" in "\n" + output
            and "TEST FAILED" not in output)


def run_row(row, build, timeout, skip, whole, spent):
    ident, unit, kind, rel, number, bench, old, new, killer = row
    work = build / ident
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    for part in ("rtl", "dv"):
        shutil.copytree(ROOT / part, work / part, ignore=shutil.ignore_patterns("mutants"))
    target = work / rel
    lines = target.read_text().splitlines(keepends=True)
    index = int(number) - 1
    if index >= len(lines) or lines[index].strip() != old:
        return "GONE", "line no longer matches the table"
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + new + "\n"
    target.write_text("".join(lines))

    # the named test must be in the bench's list and pass on the design
    flist, top, tests, only = bench_paths(bench)
    specs = bench_tests(work, tests, only)
    bench_name = bench.partition(":")[0]
    if not whole:
        specs = [s for s in specs if s[0] == killer]
        if not specs:
            return "NOTEST", f"{killer} is not in {tests}"
        if f"{bench_name}/{killer}" in skip:
            return "NOTEST", f"{killer} is a known issue, so it cannot kill"

    # The build takes the flags of make test, so that every generated file the fault leaves
    # unchanged is found in the compiler cache that make test filled.
    status, output, seconds = run_timed(["bash", "dv/build_bench.sh", "--lines", flist, top, "obj"],
                                        work)
    spent["build"] += seconds
    if status != 0:
        return "NOBUILD", output[-400:]
    for name, args in specs:
        # a test that already fails on the real design cannot kill a mutant
        if f"{bench_name}/{name}" in skip:
            continue
        passed = run_test(work, args, timeout, spent)
        if passed is None:
            if whole:
                continue
            return "TIMEOUT", f"{name} ran past {timeout} s, which is no kill"
        if not passed:
            shutil.rmtree(work)
            return "KILLED", name
    if whole:
        return "SURVIVED", ""
    return "SURVIVED", f"{killer} no longer kills it"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default=str(ROOT / "build" / "mutants"))
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=600)
    parser.add_argument("--only", default="",
                        help="comma-separated ids, run in this order, of any unit")
    parser.add_argument("--whole", action="store_true",
                        help="run the whole bench and report the first test that kills each row")
    parser.add_argument("--record", action="store_true",
                        help="with --whole, write the killing test of each row into the table")
    args = parser.parse_args()
    if args.record and not args.whole:
        sys.exit("mutants: --record needs --whole")
    build = pathlib.Path(args.build).resolve()

    ci_units = HERE / "ci_units.txt"
    units = set()
    if ci_units.exists():
        units = {l.split()[0] for l in ci_units.read_text().splitlines()
                 if l.strip() and not l.startswith("#")}
    waivers = read_pairs("waivers.txt")
    if len(waivers) > 2:
        sys.exit("mutants: more than two waivers")
    # survivors with an equivalence proof: id and the command that proves it
    proofs = read_pairs("equivalent.txt")

    header, table = read_table()
    picked = set(filter(None, args.only.split(",")))
    rows = [r for r in table if (r[0] in picked if picked else r[1] in units)]
    if not rows:
        print("mutants: no row selected")
        print("0 passed, 1 failed")
        return 1
    skip = known_failures()
    slowness = {name: rank for rank, name in enumerate(SLOW_FIRST)}
    order = args.only.split(",")
    # proofs take longest and need no build, so they start first
    rows.sort(key=lambda r: order.index(r[0]) if picked else
              (r[0] not in proofs, slowness.get(r[5].partition(":")[0], len(SLOW_FIRST))))

    # Rows without a killing test are equivalent or waived, and only their proof runs in the
    # default mode, because no test can kill them. A row whose test is not recorded yet runs
    # against its whole bench.
    def whole_row(row):
        return args.whole or row[8] == UNKNOWN

    def task(row):
        start = time.monotonic()
        spent = {"build": 0.0, "test": 0.0, "proof": 0.0}
        if row[8] == NO_TEST and not whole_row(row):
            status, detail = "SURVIVED", "no killing test named"
        else:
            status, detail = run_row(row, build, args.timeout, skip, whole_row(row), spent)
        if status == "SURVIVED" and row[0] in proofs and (row[8] == NO_TEST or whole_row(row)):
            result, _, spent["proof"] = run_timed(proofs[row[0]], ROOT, args.timeout * 3, shell=True)
            proved = result == 0
            status, detail = ("EQUIVALENT", proofs[row[0]]) if proved else ("SURVIVED", "proof failed")
        elif status == "SURVIVED" and row[0] in waivers and (row[8] == NO_TEST or whole_row(row)):
            status, detail = "WAIVED", waivers[row[0]]
        seconds = time.monotonic() - start
        print(f"  {row[0]} {status} {detail} [{seconds:.0f} s]".rstrip(), flush=True)
        times.write(f"{row[0]} {row[5]} {spent['build']:.1f} {spent['test']:.1f} "
                    f"{spent['proof']:.1f} {seconds:.1f}\n")
        times.flush()
        return row[0], status, detail, seconds

    # processor seconds of each row's build, test and proof, and its wall seconds
    build.mkdir(parents=True, exist_ok=True)
    times = open(build / "times.txt", "w")
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        results = list(pool.map(task, rows))
    times.close()
    print()

    killed = failed = 0
    found = {}
    for ident, status, detail, seconds in sorted(results):
        row = next(r for r in rows if r[0] == ident)
        if status == "KILLED":
            killed += 1
            found[ident] = detail
            if row[8] == UNKNOWN:
                detail += " (not recorded in the table)"
            elif args.whole and row[8] not in (detail, NO_TEST):
                detail += f" (table names {row[8]})"
        elif status == "EQUIVALENT":
            killed += 1
        elif status != "WAIVED":
            failed += 1
        print(f"{ident} {status} {detail} [{seconds:.0f} s]")

    if args.record and found:
        lines = [header] + ["\t".join(r[:8] + [found.get(r[0], r[8])]) for r in table]
        TABLE.write_text("\n".join(lines) + "\n")
        print(f"mutants: killing tests of {len(found)} rows written to {TABLE.relative_to(ROOT)}")
    print(f"mutants: {killed} killed or proved equivalent of {len(results)}")
    print(f"{len(results) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
