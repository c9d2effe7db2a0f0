#!/usr/bin/env bash
# Proves one mutant of mutants.tsv equivalent to the design with eqy: prove_equiv.sh <id> [depth]
set -eu
root=$(cd "$(dirname "$0")/../.." && pwd)
work=$(mktemp -d "${TMPDIR:-/tmp}/tmc_eqy_XXXXXX")
trap 'rm -rf "$work"' EXIT
cd "$root"

# mutated copy of the row's file, every other source as it is
read -r rel module < <(python3 dv/mutants/apply_mutant.py "$1" "$work/mutant.sv")
[ -n "${module:-}" ] || { echo "prove_equiv: row $1 does not apply"; exit 1; }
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
