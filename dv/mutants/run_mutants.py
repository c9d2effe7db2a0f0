#!/usr/bin/env python3
"""Apply each mutant of the units listed in ci_units.txt to a copy and run its bench's tests."""
import argparse
import concurrent.futures
import pathlib
import shutil
import subprocess
import sys

HERE = pathlib.Path(__file__).resolve().parent
ROOT = HERE.parent.parent
# benches whose builds take longest, started first so that no long build is left for the end
SLOW_FIRST = ["sched", "top", "prac", "timing"]


def bench_paths(bench):
    name, _, only = bench.partition(":")
    if name == "top":
        return "dv/tb/files.f", "tb_top", "dv/tests/tests.txt", only
    return f"dv/unit/{name}/files.f", f"tb_{name}", f"dv/unit/{name}/tests.txt", only


def known_failures():
    path = ROOT / "dv" / "known_issues.txt"
    if not path.exists():
        return set()
    return {l.split()[0] for l in path.read_text().splitlines() if l.strip() and not l.startswith("#")}


def run_row(row, build, timeout, skip):
    ident, unit, kind, rel, number, bench, old, new = row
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
        return ident, "GONE", "line no longer matches the table"
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + new + "\n"
    target.write_text("".join(lines))

    flist, top, tests, only = bench_paths(bench)
    # same options as the test stage, so ccache serves every generated file the fault leaves alone
    built = subprocess.run(["bash", "dv/build_bench.sh", flist, top, "obj"], cwd=work,
                           capture_output=True, text=True)
    if built.returncode != 0:
        return ident, "NOBUILD", (built.stdout + built.stderr)[-400:]
    for spec in (work / tests).read_text().splitlines():
        if not spec.strip() or spec.startswith("#"):
            continue
        name, *args = spec.split()
        if only and name != only:
            continue
        # a test that already fails on the real design cannot kill a mutant
        if f"{bench.partition(':')[0]}/{name}" in skip:
            continue
        try:
            result = subprocess.run([str(work / "obj" / "sim")] + args, cwd=work,
                                    capture_output=True, text=True, timeout=timeout)
        except subprocess.TimeoutExpired:
            continue
        output = result.stdout + result.stderr
        passed = (result.returncode == 0 and "\nTEST PASSED" in "\n" + output
                  and "TEST FAILED" not in output)
        if not passed:
            shutil.rmtree(work / "obj")
            return ident, "KILLED", name
    return ident, "SURVIVED", ""


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=str(ROOT / "build" / "mutants"))
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=600)
    parser.add_argument("--only", default="")
    args = parser.parse_args()
    build = pathlib.Path(args.build).resolve()

    units = set()
    ci_units = HERE / "ci_units.txt"
    if ci_units.exists():
        units = {l.split()[0] for l in ci_units.read_text().splitlines()
                 if l.strip() and not l.startswith("#")}
    waivers = {}
    waiver_file = HERE / "waivers.txt"
    if waiver_file.exists():
        for line in waiver_file.read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                ident, reason = line.split(None, 1)
                waivers[ident] = reason
    if len(waivers) > 2:
        sys.exit("mutants: more than two waivers")
    # survivors with an equivalence proof: id and the command that proves it
    proofs = {}
    proof_file = HERE / "equivalent.txt"
    if proof_file.exists():
        for line in proof_file.read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                ident, command = line.split(None, 1)
                proofs[ident] = command

    rows = [r.split("\t") for r in (HERE / "mutants.tsv").read_text().splitlines()[1:] if r]
    rows = [r for r in rows if r[1] in units and (not args.only or r[0] == args.only)]
    if not rows:
        print("mutants: no unit is in CI yet")
        print("0 passed, 1 failed")
        return 1
    skip = known_failures()
    slowness = {name: rank for rank, name in enumerate(SLOW_FIRST)}
    rows.sort(key=lambda r: slowness.get(r[5].partition(":")[0], len(SLOW_FIRST)))
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        results = list(pool.map(lambda r: run_row(r, build, args.timeout, skip), rows))
    killed = failed = 0
    for ident, status, detail in sorted(results):
        if status == "SURVIVED" and ident in proofs:
            try:
                proved = subprocess.run(proofs[ident], shell=True, cwd=ROOT, capture_output=True,
                                        text=True, timeout=args.timeout * 3).returncode == 0
            except subprocess.TimeoutExpired:
                proved = False
            status, detail = ("EQUIVALENT", proofs[ident]) if proved else ("SURVIVED", "proof failed")
        if status in ("KILLED", "EQUIVALENT"):
            killed += 1
        elif status == "SURVIVED" and ident in waivers:
            status = "WAIVED"
            detail = waivers[ident]
        else:
            failed += 1
        print(f"{ident} {status} {detail}".rstrip())
    print(f"mutants: {killed} killed or proved equivalent of {len(results)}")
    print(f"{len(results) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
