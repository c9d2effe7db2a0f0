#!/usr/bin/env bash
# Proves tmc_sched_rq, tmc_sched_rq_pick and tmc_sched_wq at full size equivalent to 22e4320: equiv_dedupe.sh [module ...]
set -eu
root=$(cd "$(dirname "$0")/../../.." && pwd)
base=22e4320
work=$(mktemp -d "${TMPDIR:-/tmp}/tmc_equiv_XXXXXX")
trap 'rm -rf "$work"' EXIT
cd "$root"
modules=("$@")
[ ${#modules[@]} -gt 0 ] || modules=(tmc_sched_rq tmc_sched_rq_pick tmc_sched_wq)

# The gold side is every file of the base version, packages included, so nothing of the
# working tree leaks into it.
common=(tmc_pkg.sv tmc_sched_pkg.sv tmc_age_matrix.sv)
mkdir -p "$work/gold"
for file in "${common[@]}" tmc_sched_rq.sv tmc_sched_rq_pick.sv tmc_sched_wq.sv; do
  git show "$base:rtl/$file" > "$work/gold/$file"
done

# Each side is read in a process of its own. Without opt the flattened pick carries over a
# million wire bits, and equiv_simple then runs out of 3 GB on the first wide group.
read_side() {
  local module=$1 side=$2
  shift 2
  cat > "$work/$module.$side.ys" <<SIDE
read_slang $* --top $module -D SYNTHESIS
prep -top $module
flatten
memory_map
opt
wreduce
opt_clean
rename $module $side
write_rtlil $work/$module.$side.il
SIDE
  yosys -q -l "$work/$module.$side.log" "$work/$module.$side.ys" > /dev/null
}

# Both sides keep the flop names of the queues and of the age matrix, so every flop is a
# matched point and equiv_induct has only the unmatched nets left.
prove() {
  local module=$1
  cat > "$work/$module.ys" <<SCRIPT
read_rtlil $work/$module.gold.il
read_rtlil $work/$module.gate.il
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple
equiv_induct
equiv_status -assert
SCRIPT
  yosys -q -l "$work/$module.log" "$work/$module.ys" > /dev/null 2>&1
}

# every yosys process is held under 3 GB
ulimit -v 3000000
status=0
for module in "${modules[@]}"; do
  start=$(date +%s)
  result=PROVED
  read_side "$module" gold "${common[@]/#/$work/gold/}" "$work/gold/$module.sv" &&
    read_side "$module" gate "${common[@]/#/$root/rtl/}" "$root/rtl/tmc_sched_entry_avoid.sv" \
      "$root/rtl/$module.sv" &&
    prove "$module" || result=FAILED
  if [ $result = FAILED ]; then
    status=1
    tail -20 "$work/$module.log" 2> /dev/null || true
  fi
  cells=$(grep -A1 "Executing EQUIV_STATUS" "$work/$module.log" 2> /dev/null | grep -o "Found [0-9]*" || true)
  unproven=$(grep -o "[0-9]* are unproven" "$work/$module.log" 2> /dev/null || true)
  echo "$module: $result in $(($(date +%s) - start)) s (${cells:-no} equiv cells, ${unproven:-no count})"
done
exit $status
