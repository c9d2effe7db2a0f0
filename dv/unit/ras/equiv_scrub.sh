#!/usr/bin/env bash
# Proves a tmc_ras_scrub mutant equivalent: equiv_scrub.sh <mutant id>, run from the repository root
set -eu
work=$(mktemp -d "${TMPDIR:-/tmp}/tmc_equiv_XXXXXX")
trap 'rm -rf "$work"' EXIT
mkdir -p "$work/mutant"
read -r rel _ < <(python3 dv/mutants/apply_mutant.py "$1" "$work/mutant/tmc_ras_scrub_mutant.sv" _mutant)
[ "$rel" = rtl/tmc_ras_scrub.sv ] || { echo "equiv_scrub: row $1 is not in tmc_ras_scrub"; exit 1; }
sed "s#mutant/tmc_ras_scrub_mutant.sv#$work/mutant/tmc_ras_scrub_mutant.sv#" \
  dv/unit/ras/equiv_scrub.sby > "$work/equiv.sby"
sby -f -d "$work/run" "$work/equiv.sby"
