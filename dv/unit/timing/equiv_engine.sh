#!/usr/bin/env bash
# Proves tmc_timing of the working tree equivalent at its ports to that of a git revision, at the
# full size of the package: equiv_engine.sh <revision>, run from the repository root
set -eu
root=$(pwd)
rev=${1:?give the revision to compare against}
work=$(mktemp -d "${TMPDIR:-/tmp}/tmc_equiv_XXXXXX")
trap 'rm -rf "$work"' EXIT

# the engine's sources in file list order, packages first
engine='^rtl/tmc_(pkg|timing[a-z_]*)\.sv$'
mkdir "$work/gold"
gold=()
for file in $(git show "$rev:rtl/tmc.f" | grep -E "$engine"); do
  git show "$rev:$file" > "$work/gold/${file#rtl/}"
  gold+=("$work/gold/${file#rtl/}")
done
gate=()
for file in $(grep -E "$engine" rtl/tmc.f); do
  gate+=("$root/$file")
done

# Both sides are flattened. The gate's control module and its bank rows' timers lose their own
# level of the instance path, so every register and internal net is named as on the gold side,
# and equiv_make pairs them. The gate's nets between those modules are hidden first, because
# their names would clash with the renamed ones, and so are the control module's own ports.
# Each side is optimized on its own before the pairing, which folds the write chains that
# memory_map builds for the arrays of the rows. The registers pair by name, so the proof holds
# from any state in which paired registers agree: reset gives that for every reset register, and
# the timing table's registers, which have no reset, load from i_tim in every cycle.
cat > "$work/equiv.tcl" <<SCRIPT
yosys -import
proc read_side {side files} {
  yosys read_slang {*}\$files --top tmc_timing -D SYNTHESIS
  yosys prep -top tmc_timing
  yosys memory_map
  yosys flatten
  yosys opt -full
  if {\$side == "gate"} {
    yosys rename -hide w:* w:u_control.* w:*.u_timer.* %u %d
    set ports [tee -q -s result.string select -list x:*]
    set names [tee -q -s result.string select -list w:u_control.* w:*.u_timer.*]
    yosys cd tmc_timing
    foreach name [split [string trim \$names] "\n"] {
      set wire [string range \$name [string length tmc_timing/] end]
      set common [string map {u_control. "" u_bank_act.u_timer. u_bank_act. \
        u_bank_pre.u_timer. u_bank_pre. u_bank_column.u_timer. u_bank_col.} \$wire]
      if {[lsearch -exact [split \$ports "\n"] tmc_timing/\$common] >= 0} {
        yosys rename -hide w:\$wire
      } else {
        yosys rename \$wire \$common
      }
    }
    yosys cd ..
  }
  yosys rename tmc_timing \$side
  yosys design -stash \$side
}
read_side gold {${gold[*]}}
read_side gate {${gate[*]}}
yosys design -copy-from gold -as gold gold
yosys design -copy-from gate -as gate gate
yosys equiv_make gold gate equiv
yosys hierarchy -top equiv
yosys equiv_simple
yosys equiv_induct
yosys equiv_status -assert
SCRIPT

if yosys -l "$work/equiv.log" -c "$work/equiv.tcl" > /dev/null 2>&1; then
  echo "tmc_timing: equivalent to $rev ($(grep -o 'Found [0-9]* \$equiv cells' "$work/equiv.log" | tail -1))"
else
  echo "tmc_timing: NOT proved equivalent to $rev"
  grep -B2 -A10 'Found [0-9]* unproven\|ERROR' "$work/equiv.log" | head -40
  exit 1
fi
