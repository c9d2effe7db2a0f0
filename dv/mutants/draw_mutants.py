#!/usr/bin/env python3
"""Draw one-line RTL faults per unit with shuf and add them to mutants.tsv (never rewrite rows).

With --since REV --count N UNIT it draws N more rows for UNIT, from the lines added since the
git revision REV only, so that a later change to a unit gets faults on its own lines.
"""
import argparse
import glob
import pathlib
import re
import subprocess
import sys
import tempfile

HERE = pathlib.Path(__file__).resolve().parent
ROOT = HERE.parent.parent
TABLE = HERE / "mutants.tsv"
SEED = "thielsen-dmc-mutants"
# killing test of a new row, until make mutants WHOLE=1 RECORD=1 writes it
UNKNOWN = "?"

# fixed operator list, tried in this order on the drawn line
OPERATORS = [
    (r"==", "!="), (r"!=", "=="), (r"&&", "||"), (r"\|\|", "&&"),
    (r"<=(?=\s*[^=])(?<!<<=)", "<"), (r">=", ">"), (r"(?<![<>=!])<(?![<=])", "<="),
    (r"(?<![<>=!-])>(?![>=])", ">="), (r"\+ 1'b1", "- 1'b1"), (r"\+ 1", "- 1"),
    (r"- 1", "+ 1"), (r"1'b1", "1'b0"), (r"1'b0", "1'b1"), (r"!(?!=)", ""),
    (r"~", ""), (r" & ", " | "), (r" \| ", " & "), (r"\^", "&"),
]
NBA_TARGET = re.compile(r"^\s*(else\s+)?(if\s*\(.*\)\s*)?[\w.]+(\[[^\]]*\]|\.\w+)*\s*$")
CONTROL = re.compile(r"\bif\b|\bcase\b|valid|ready|grant|state|_en\b|enable|full|empty|fence")
SKIP = re.compile(r"^\s*(//|`|import|module|endmodule|input|output|parameter|localparam|"
                  r"typedef|logic\b|assert|a_\w+\s*:|else \$error|\$error|\$fatal)")


def body_lines(path):
    lines = path.read_text().splitlines()
    in_asserts = False
    for number, text in enumerate(lines, 1):
        if "ifndef SYNTHESIS" in text:
            in_asserts = True
        if in_asserts:
            if "endif" in text:
                in_asserts = False
            continue
        if SKIP.search(text) or not text.strip():
            continue
        yield number, text


def mutate(text):
    code = text.split("//")[0]
    for pattern, replacement in OPERATORS:
        for match in re.finditer(pattern, code):
            # a nonblocking assignment is no relational operator
            if match.group(0) == "<=" and NBA_TARGET.match(code[:match.start()]):
                continue
            return code[:match.start()] + replacement + code[match.end():] + text[len(code):]
    return None


def added_lines(since, rel):
    """Line numbers of the working file that are new since the revision."""
    diff = subprocess.run(["git", "diff", "-U0", since, "--", rel], cwd=ROOT,
                          capture_output=True, text=True, check=True).stdout
    numbers = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.M):
        start, count = int(match.group(1)), int(match.group(2) or "1")
        numbers.update(range(start, start + count))
    return numbers


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("units", nargs="*")
    parser.add_argument("--since", help="draw from the lines added since this git revision")
    parser.add_argument("--count", type=int, default=0, help="rows to add with --since")
    args = parser.parse_args()
    rows = TABLE.read_text().splitlines() if TABLE.exists() else []
    header = "id\tunit\tkind\tfile\tline\tbench\told\tnew\ttest"
    if not rows:
        rows = [header]
    taken = {(r.split("\t")[3], r.split("\t")[4]) for r in rows[1:]}
    # ids continue after the highest one, because rows whose line is gone leave gaps
    next_id = 1 + max((int(r.split("\t")[0][1:]) for r in rows[1:]), default=0)
    for spec in (HERE / "units.txt").read_text().splitlines():
        if not spec.strip() or spec.startswith("#"):
            continue
        unit, share, bench, *globs = spec.split()
        if args.units and unit not in args.units:
            continue
        have = sum(1 for r in rows[1:] if r.split("\t")[1] == unit)
        want = args.count if args.since else int(share) - have
        if want <= 0:
            continue
        files = sorted({f for g in globs for f in glob.glob(str(ROOT / g))})
        candidates = []
        for f in files:
            rel = str(pathlib.Path(f).relative_to(ROOT))
            fresh = added_lines(args.since, rel) if args.since else None
            for number, text in body_lines(pathlib.Path(f)):
                if fresh is not None and number not in fresh:
                    continue
                new = mutate(text)
                if new is not None and new != text and (rel, str(number)) not in taken:
                    kind = "control" if CONTROL.search(text) else "data"
                    candidates.append(f"{rel}\t{number}\t{kind}")
        if not candidates:
            sys.exit(f"draw: no mutable line in unit {unit}")
        with tempfile.NamedTemporaryFile("w", suffix=".seed") as seed:
            seed.write((SEED + unit + (args.since or "")) * 65536)
            seed.flush()
            shuffled = subprocess.run(["shuf", "--random-source=" + seed.name],
                                      input="\n".join(candidates), capture_output=True,
                                      text=True, check=True).stdout.split("\n")
        control = [c for c in shuffled if c.endswith("control")]
        data = [c for c in shuffled if c.endswith("data")]
        picks = []
        while len(picks) < want and (control or data):
            source = control if (len(picks) % 2 == 0 and control) or not data else data
            picks.append(source.pop(0))
        for pick in picks:
            rel, number, kind = pick.split("\t")
            text = (ROOT / rel).read_text().splitlines()[int(number) - 1]
            new = mutate(text)
            rows.append("\t".join([f"M{next_id:02d}", unit, kind, rel, number, bench,
                                   text.strip(), new.strip(), UNKNOWN]))
            next_id += 1
    TABLE.write_text("\n".join(rows) + "\n")
    print(f"draw: {len(rows) - 1} rows in {TABLE.relative_to(ROOT)}")


if __name__ == "__main__":
    main()
