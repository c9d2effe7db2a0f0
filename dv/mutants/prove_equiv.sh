#!/usr/bin/env bash
# Proves one mutant of mutants.tsv equivalent to the design with eqy: prove_equiv.sh <id> [depth]
set -eu
root=$(cd "$(dirname "$0")/../.." && pwd)
work=$(mktemp -d "${TMPDIR:-/tmp}/tmc_eqy_XXXXXX")
trap 'rm -rf "$work"' EXIT
cd "$root"

# mutated copy of the row's file, every other source as it is
read -r rel module < <(python3 - "$1" "$work" <<'PY'
import pathlib, re, sys
ident, work = sys.argv[1], pathlib.Path(sys.argv[2])
rows = [r.split("\t") for r in open("dv/mutants/mutants.tsv").read().splitlines()[1:] if r]
_, _, _, rel, number, _, old, new = next(r for r in rows if r[0] == ident)
lines = open(rel).read().splitlines(keepends=True)
index = int(number) - 1
assert lines[index].strip() == old, "row does not apply"
indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
lines[index] = indent + new + "\n"
(work / "mutant.sv").write_text("".join(lines))
module = re.search(r"^module\s+(\w+)", "".join(lines), re.M).group(1)
print(rel, module)
PY
)
grep -v '^\s*#' rtl/tmc.f | sed "s#^#$root/#" > "$work/gold.f"
sed "s#^$root/$rel\$#$work/mutant.sv#" "$work/gold.f" > "$work/gate.f"
cat > "$work/equiv.eqy" <<CFG
[gold]
read_slang -f $work/gold.f --top $module -D SYNTHESIS
prep -top $module
memory_map
opt_clean

[gate]
read_slang -f $work/gate.f --top $module -D SYNTHESIS
prep -top $module
memory_map
opt_clean

[strategy sby]
use sby
depth ${2:-2}
engine smtbmc yices
CFG
eqy -d "$work/run" "$work/equiv.eqy"
