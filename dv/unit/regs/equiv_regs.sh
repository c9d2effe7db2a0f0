#!/usr/bin/env bash
# Proves a tmc_regs mutant equivalent under APB timing: equiv_regs.sh <mutant id>, run from the repository root
set -eu
root=$(pwd)
work=$(mktemp -d "${TMPDIR:-/tmp}/tmc_equiv_XXXXXX")
trap 'rm -rf "$work"' EXIT
read -r rel _ < <(python3 dv/mutants/apply_mutant.py "$1" "$work/tmc_regs.sv")
[ "$rel" = rtl/tmc_regs.sv ] || { echo "equiv_regs: row $1 is not in tmc_regs"; exit 1; }

# Only the ports, the register images, the interrupt flop and the write enables keep their
# names, so they are the matched points. The images and the flop are reset, and the decode
# registers, which may differ outside an access phase, are followed through two cycles instead.
common="$root/rtl/tmc_pkg.sv $root/rtl/tmc_reg_pkg.sv $root/rtl/tmc_regs_map.sv"
read_side() {
  cat <<SIDE
read_slang $common $1 $root/dv/unit/regs/equiv_regs.sv --top equiv_regs -D SYNTHESIS
prep -top equiv_regs
flatten
rename -hide w:* x:* %d w:u_regs.img_r %d w:u_regs.irq_r %d w:u_regs.wr_hit %d
opt_clean
rename equiv_regs $2
design -stash $2
SIDE
}
{
  read_side "$root/rtl/tmc_regs.sv" gold
  read_side "$work/tmc_regs.sv" gate
  cat <<SCRIPT
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv

# Every cell past the matched points reads the same nets in both copies once equiv_make has
# joined them, so opt_merge folds the two copies into one there. An image then has one driver,
# and only the cones that reach back to the decode registers are left for the SAT passes. Every
# matched point is still proved, so the result covers the whole block.
opt_merge
equiv_simple -seq 2
equiv_induct -seq 2
equiv_status -assert
SCRIPT
} > "$work/equiv.ys"
yosys -q -l "$work/equiv.log" "$work/equiv.ys"
sed -n '/EQUIV_STATUS/,$p' "$work/equiv.log" | grep -i "equiv cells"
