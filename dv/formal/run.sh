#!/usr/bin/env bash
# Runs SymbiYosys tasks side by side: run.sh OUT [task ...]. Passes only if every one reports PASS.
set -u
mkdir -p "$1"
out=$(cd "$1" && pwd)
shift
cd "$(dirname "$0")"
proofs=("$@")
if [ ${#proofs[@]} -eq 0 ]; then
  for f in *.sby; do proofs+=("${f%.sby}"); done
fi

for p in "${proofs[@]}"; do
  rm -rf "${out:?}/$p" "$out/$p.log"
  sby -f -d "$out/$p" "$p.sby" > "$out/$p.log" 2>&1 &
done
wait

# sby writes its verdict to the status file; a missing file is a crash
failed=0
for p in "${proofs[@]}"; do
  verdict=$(cut -d' ' -f1 "$out/$p/status" 2> /dev/null)
  took=$(grep -o 'Elapsed clock time.*' "$out/$p.log" | tail -1)
  echo "formal $p: ${verdict:-no verdict} ${took}"
  [ "$verdict" = PASS ] || failed=1
done
exit $failed
