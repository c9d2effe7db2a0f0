#!/usr/bin/env bash
# Proves a tmc_ras_scrub mutant equivalent: equiv_scrub.sh <mutant id>, run from the repository root
set -eu
work=$(mktemp -d "${TMPDIR:-/tmp}/tmc_equiv_XXXXXX")
trap 'rm -rf "$work"' EXIT
mkdir -p "$work/mutant"
python3 - "$1" "$work/mutant/tmc_ras_scrub_mutant.sv" <<'PY'
import sys
ident, out = sys.argv[1], sys.argv[2]
rows = [r.split("\t") for r in open("dv/mutants/mutants.tsv").read().splitlines()[1:]]
_, _, _, rel, number, _, old, new = next(r for r in rows if r[0] == ident)
lines = open(rel).read().splitlines(keepends=True)
index = int(number) - 1
assert rel.endswith("tmc_ras_scrub.sv") and lines[index].strip() == old, "row does not apply"
lines[index] = lines[index].replace(old, new)
text = "".join(lines).replace("module tmc_ras_scrub", "module tmc_ras_scrub_mutant", 1)
open(out, "w").write(text)
PY
sed "s#mutant/tmc_ras_scrub_mutant.sv#$work/mutant/tmc_ras_scrub_mutant.sv#" \
  dv/unit/ras/equiv_scrub.sby > "$work/equiv.sby"
sby -f -d "$work/run" "$work/equiv.sby"
