#!/usr/bin/env python3
"""Estimate the wall time of .ci/run on a machine of CORES cores from the processor seconds that
make test (times.txt of its build folder) and make mutants (times.txt of theirs) recorded.

Every item runs for its recorded user + system seconds. Runnable threads share the cores
equally, which is how Linux treats a set of busy processes, so the estimate holds for an
otherwise idle machine. The queues follow dv/run_tests.sh and dv/mutants/run_mutants.py.
"""
import argparse
import pathlib
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent


class Job:
    def __init__(self, name, work, threads=1, after=None):
        self.name = name
        self.left = work
        self.threads = threads
        self.after = after


def share(jobs, now, cores, until=None):
    """Advance processor sharing to the first job that ends (or to until); returns the time."""
    while jobs:
        threads = sum(j.threads for j in jobs)
        rate = min(1.0, cores / threads)
        step = min(j.left / (rate * j.threads) for j in jobs)
        if until is not None and now + step > until:
            for j in jobs:
                j.left -= (until - now) * rate * j.threads
            return until, []
        now += step
        for j in jobs:
            j.left -= step * rate * j.threads
        done = [j for j in jobs if j.left <= 1e-9]
        if done:
            return now, done
    return now, []


def read_times(path):
    times = {}
    for line in path.read_text().splitlines():
        fields = line.split()
        if len(fields) >= 3:
            times[fields[0]] = float(fields[1]) + float(fields[2])
    return times


def test_queue(times, order):
    """Builds and scripts in the order of dv/run_tests.sh, and each bench's tests."""
    benches = [k[:-len("/build")] for k in times if k.endswith("/build")]
    slow_first = order or ["sched", "top", "prac", "timing"]
    ranked = sorted(benches, key=lambda b: slow_first.index(b) if b in slow_first else
                    len(slow_first) + sorted(benches).index(b))
    tests = {b: [(k, v) for k, v in times.items()
                 if k.startswith(b + "/") and k != b + "/build"] for b in benches}
    return ranked, tests


def simulate(times, cores, jobs, beside, mutant_rows, mutant_jobs, top_threads, order):
    benches, tests = test_queue(times, order)
    queue = [("build", b) for b in benches]
    running = []
    side = [Job(name, seconds) for name, seconds in beside]
    now = 0.0
    while queue or running:
        while len(running) < jobs and queue:
            kind, name = queue.pop(0)
            if kind == "build":
                threads = top_threads if name == "top" else 1
                running.append(Job(name, times[name + "/build"], threads, "build"))
            else:
                running.append(Job(name, times[name]))
        now, done = share(running + side, now, cores)
        for j in done:
            if j in side:
                side.remove(j)
                continue
            running.remove(j)
            if j.after == "build":
                queue += [("test", t) for t, _ in tests[j.name]]
    tests_end = now

    # the mutants, beside whatever of lint, elab and the proofs is left
    pool = list(mutant_rows)
    running = []
    while pool or running:
        while len(running) < mutant_jobs and pool:
            ident, seconds = pool.pop(0)
            running.append(Job(ident, seconds))
        now, done = share(running + side, now, cores)
        for j in done:
            if j in side:
                side.remove(j)
            else:
                running.remove(j)
    while side:
        now, done = share(side, now, cores)
        for j in done:
            side.remove(j)
    return tests_end, now


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("tests", help="times.txt of a make test build folder")
    parser.add_argument("mutants", help="times.txt of a make mutants build folder")
    parser.add_argument("--cores", type=int, default=2)
    parser.add_argument("--beside", default="",
                        help="name=seconds,... of the stages beside the tests (lint, elab, formal)")
    parser.add_argument("--top-threads", type=int, default=2)
    parser.add_argument("--order", default="", help="benches built first, comma-separated")
    args = parser.parse_args()

    times = read_times(pathlib.Path(args.tests))
    # rows in the order of run_mutants.py: proofs first, then the slow benches
    rows = []
    slow_first = ["sched", "top", "prac", "timing"]
    for line in pathlib.Path(args.mutants).read_text().splitlines():
        ident, bench, build, test, proof, _ = line.split()
        bench = bench.partition(":")[0]
        rank = (float(proof) == 0, slow_first.index(bench) if bench in slow_first else 4, ident)
        rows.append((rank, ident, float(build) + float(test) + float(proof)))
    rows = [(ident, seconds) for _, ident, seconds in sorted(rows)]
    beside = [(n, float(s)) for n, s in (p.split("=") for p in args.beside.split(",") if p)]
    total = sum(times.values()) + sum(s for _, s in rows) + sum(s for _, s in beside)
    tests_end, end = simulate(times, args.cores, args.cores, beside, rows, args.cores,
                              args.top_threads, [b for b in args.order.split(",") if b])
    print(f"processor time: {total / 60:.1f} min in all, {total / 60 / args.cores:.1f} min "
          f"per core")
    print(f"estimate on {args.cores} cores: tests end at {tests_end / 60:.1f} min, "
          f"all at {end / 60:.1f} min")
    return 0


if __name__ == "__main__":
    sys.exit(main())
