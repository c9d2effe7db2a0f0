#!/usr/bin/env bash
# Applies each planted bug to a copy of the RTL and requires its proof to fail:
# broken.sh [--bounded] [OUT [BUG ...]], where BUG is a row number and no BUG means every row.
# With --bounded the bounded run of the proof (*_bmc.sby) must fail instead.
set -u
suffix=
if [ "${1:-}" = --bounded ]; then
  suffix=_bmc
  shift
fi
root=$(cd "$(dirname "$0")/../.." && pwd)
out=${1:-$root/build/formal_broken}
mkdir -p "$out"

# proof @ file @ old text (found exactly once) @ new text
bugs=(
  "prac_abo@rtl/tmc_prac_abo.sv@acts_nxt >= limit_nxt@acts_nxt > limit_nxt"
  "prac_abo@rtl/tmc_prac_abo.sv@(first_nxt || hold_nxt || drain_cut_nxt)@(first_nxt || hold_nxt)"
  "prac_abo@rtl/tmc_prac_abo.sv@hold_nxt  = hold_r || first_r;@hold_nxt  = 1'b0;"
  "prac_abo@rtl/tmc_prac.sv@CMD_ACT:   act[r] = 1'b1;@CMD_ACT:   act[0] = 1'b1;"
  "refresh_debt@rtl/tmc_refresh.sv@end else if (debt_r[r] >= limit_hi) begin@end else if (debt_r[r] > limit_hi) begin"
  "refresh_debt@rtl/tmc_refresh.sv@debt_r[r] > limit_lo;@debt_r[r] >= limit_lo;"
  "refresh_debt@rtl/tmc_maint_arb.sv@(!i_ref_req.req.valid ||@(1'b1 ||"
  "prac_abo@rtl/tmc_prac_abo.sv@if (!waiting) begin@if (1'b1) begin"
  "prac_abo@rtl/tmc_prac_abo.sv@restart && (!waiting || start_left < kept_left)@restart"
)

failed=0
picked=("${@:2}")
for i in "${!bugs[@]}"; do
  if [ ${#picked[@]} -gt 0 ] && [[ " ${picked[*]} " != *" $((i + 1)) "* ]]; then
    continue
  fi
  IFS='@' read -r proof file old new <<< "${bugs[$i]}"
  proof=$proof$suffix
  name=bug$((i + 1))_$proof
  work=$out/$name
  rm -rf "$work"
  mkdir -p "$work/dv"
  cp -r "$root/rtl" "$work/rtl"
  cp -r "$root/dv/formal" "$work/dv/formal"

  # the old text must be there exactly once, or the bug is not planted
  if ! python3 - "$work/$file" "$old" "$new" << 'EOF'; then
import sys
path, old, new = sys.argv[1:]
text = open(path).read()
if text.count(old) != 1:
    sys.exit(1)
open(path, "w").write(text.replace(old, new))
EOF
    echo "$name: not planted ($file)"
    failed=1
    continue
  fi

  "$work/dv/formal/run.sh" "$work/run" "$proof" > /dev/null
  verdict=$(cut -d' ' -f1 "$work/run/$proof/status" 2> /dev/null)
  failure=$(grep -o 'failed assertion .* step [0-9]*' "$work/run/$proof.log" | head -1)
  if [ "$verdict" = FAIL ] && [ -n "$failure" ]; then
    step=${failure##* }
    check=${failure#failed assertion }
    check=${check//\\/}
    echo "$name: FAIL as planted, ${check%% *} at step $step, $((step + 1)) cycles ($file: $old)"
  else
    echo "$name: ${verdict:-no verdict}, the planted bug was not found ($file: $old)"
    failed=1
  fi
done
exit $failed
