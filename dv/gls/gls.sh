#!/usr/bin/env bash
# Netlist checks of one synthesized unit linked with every run below it: reset X check in
# Icarus, then tests of its bench in Verilator. UNIT all checks every unit and part of tmc_top.
# Usage: dv/gls/gls.sh UNIT BUILD_DIR [TEST...|all]
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
unit=${1:?unit}
build=$(cd "${2:?build folder}" 2> /dev/null && pwd) || { echo "gls: no build folder $2"; exit 1; }
shift 2
tests=("$@")
cd "$root" || exit 2

# every run below tmc_top, one after the other, each with its own log
if [ "$unit" = all ]; then
  mkdir -p "$build/gls"
  summary=$build/gls/summary.txt
  : > "$summary"
  status=0
  for run in $(python3 dv/gls/link_netlist.py tmc_top); do
    [ "$run" = tmc_top ] && continue
    "$0" "$run" "$build" "${tests[@]}" > "$build/gls/$run.log" 2>&1 || status=1
    grep -E "^gls: $run(:| reset (PASS|FAIL)| test | has no)" "$build/gls/$run.log" | tee -a "$summary"
  done
  [ $status -eq 0 ] && echo "GLS PASSED" || echo "GLS FAILED"
  exit $status
fi

# GLS_STEPS=reset or bench runs one of the two checks alone, in a folder of its own.
steps=${GLS_STEPS:-reset bench}
work=$build/gls/$unit${GLS_STEPS:+.$GLS_STEPS}
cells=${FLOW_HOME:-}/platforms/asap7/verilog/stdcell
libs=${FLOW_HOME:-}/platforms/asap7/lib/NLDM
cell_libs=$(ls "$libs"/asap7sc7p5t_{AO,INVBUF,OA,SEQ,SIMPLE}_RVT_TT_nldm_*.lib* 2> /dev/null)
status=0

fail() { echo "gls: $unit: $*"; echo "GLS FAILED"; exit 1; }
verdict() {
  local scope=${GLS_STEPS:+ ($GLS_STEPS only)}
  [ $status -eq 0 ] && echo "GLS PASSED$scope" || echo "GLS FAILED$scope"
  exit $status
}

# Wall time and peak memory of the largest process of each step go to the log, whatever the
# step's own output is redirected to.
exec 3>&1
timed() {
  local step=$1
  shift
  /usr/bin/time -f '%e %M' -o "$work/$step.time" "$@"
  local rc=$?
  read -r wall peak < <(tail -1 "$work/$step.time")
  printf 'gls: %s %s: %s s, peak %d MB\n' "$unit" "$step" "$wall" $((peak / 1024)) >&3
  return $rc
}

for tool in iverilog vvp verilator yosys openroad python3; do
  command -v "$tool" > /dev/null || fail "missing tool $tool"
done
[ -d "$cells" ] || fail "no ASAP7 cell models under \$FLOW_HOME"
rm -rf "$work"
mkdir -p "$work"

# netlist of each run below the unit, linked into one file
mapfile -t runs < <(python3 dv/gls/link_netlist.py "$unit")
netlists=()
for run in "${runs[@]}"; do
  results=$build/synth/results/asap7/$run/$run
  netlist=$results/1_synth.v
  [ -e "$netlist" ] || netlist=$results/1_2_yosys.v
  if [ ! -e "$netlist" ]; then
    [ -e "$results/1_synth.odb" ] || fail "no netlist in $results (run make synth TOP=$unit)"
    netlist=$work/$run.v
    GLS_ODB=$results/1_synth.odb GLS_NETLIST=$netlist \
      openroad -no_init -exit dv/gls/write_netlist.tcl > "$work/write_netlist.log" 2>&1 ||
      fail "openroad could not write the netlist of $run (see $work/write_netlist.log)"
  fi
  netlists+=("$netlist")
done
netlist=$work/netlist.v
python3 dv/gls/link_netlist.py "$unit" --netlists "${netlists[@]}" --output "$netlist" ||
  fail "netlists do not link"
echo "gls: $unit netlist of ${runs[*]}"

# Register-file macros take the models of rtl/sim, and only where the netlist holds them.
macro_models=()
macro_libs=()
for model in rtl/sim/fakeregfile_*x*.sv; do
  macro=$(basename "$model" .sv)
  if grep -q "^\s*$macro\s" "$netlist"; then
    macro_models+=("$model")
    macro_libs+=("$libs/$macro.lib")
  fi
done
[ ${#macro_models[@]} -eq 0 ] || macro_models=(rtl/sim/fakeregfile_model.sv "${macro_models[@]}")

# reset X check, with the cell models inlined as their primitives
if [[ $steps == *reset* ]]; then
  python3 dv/gls/reset_bench.py --payload dv/gls/payload.txt "$netlist" "$unit" "$work/tb_gls_reset.v" ||
    fail "no reset bench"
  timed inline python3 dv/gls/inline_cells.py "$netlist" "$work/reset_netlist.v" \
    --cells "$cells"/*RVT*.v || fail "cells of the netlist could not be inlined"
  if ! timed reset.build iverilog -g2012 -o "$work/reset.vvp" -s tb_gls_reset "$work/tb_gls_reset.v" \
       "$work/reset_netlist.v" "${macro_models[@]}" "$cells/empty.v" > "$work/reset.build.log" 2>&1; then
    tail -20 "$work/reset.build.log"
    fail "reset bench does not compile (see $work/reset.build.log)"
  fi
  # shellcheck disable=SC2086
  timed reset.run vvp -n "$work/reset.vvp" ${GLS_RESET_ARGS:-} > "$work/reset.log" 2>&1
  grep -v '\$finish' "$work/reset.log" | head -60
  if grep -q '^TEST PASSED' "$work/reset.log"; then
    echo "gls: $unit reset PASS"
  else
    echo "gls: $unit reset FAIL (see $work/reset.log)"
    status=1
  fi
else
  echo "gls: $unit reset check not run"
fi

# unit bench
case $unit in
  tmc_top) bench=top flist=dv/tb/files.f list=dv/tests/tests.txt ;;
  tmc_ecc_enc | tmc_ecc_dec) bench=ecc ;;
  tmc_host_arb) bench=axi_port ;;
  *) bench=${unit#tmc_} ;;
esac
if [ "$unit" != tmc_top ]; then
  flist=dv/unit/$bench/files.f
  list=dv/unit/$bench/tests.txt
fi
if [ ! -e "$flist" ]; then
  echo "gls: $unit has no unit bench, reset check only"
  verdict
fi
if [[ $steps != *bench* ]]; then
  echo "gls: $unit bench not run"
  verdict
fi

# Verilator takes the netlist with the cells as their Liberty functions, either as a cell
# library beside the netlist or flattened into it (GLS_FLAT=1). GLS_HIER=1 verilates every run
# below the unit on its own, once however often it is placed, to keep the memory of a large
# netlist down.
hier=()
if [ -n "${GLS_HIER:-}" ] && [ ${#runs[@]} -gt 1 ]; then
  { echo '`verilator_config'
    for run in "${runs[@]}"; do
      [ "$run" = "$unit" ] || echo "hier_block -module \"$run\""
    done; } > "$work/hier.vlt"
  hier=(--hierarchical "$work/hier.vlt")
fi
if [ -n "${GLS_FLAT:-}" ]; then
  sim_files=("$work/sim_netlist.v")
  GLS_UNIT=$unit GLS_NETLIST=$netlist GLS_SIM_NETLIST=$work/sim_netlist.v GLS_CELL_LIBS="$cell_libs" \
    GLS_MACRO_LIBS="${macro_libs[*]}" TMPDIR=/tmp \
    timed flatten yosys -q -l "$work/sim_netlist.log" -c dv/gls/sim_netlist.tcl > /dev/null 2>&1 ||
    fail "yosys could not flatten the netlist (see $work/sim_netlist.log)"
else
  sim_files=("$netlist" "$work/cells.v")
  GLS_CELL_LIBS="$cell_libs" GLS_CELL_MODELS=$work/cells.v TMPDIR=/tmp \
    yosys -q -l "$work/cells.log" -c dv/gls/cell_models.tcl > /dev/null 2>&1 ||
    fail "yosys could not write the cell models (see $work/cells.log)"
fi

# The bench keeps its own files and every RTL source whose modules the netlist does not hold.
expand() {
  local line
  while read -r line; do
    case "$line" in
      '' | \#* | //*) ;;
      -f\ *) expand < "${line#-f }" ;;
      *) echo "$line" ;;
    esac
  done
}
grep -ho '^\s*module\s\+[A-Za-z_][A-Za-z0-9_$]*' "${sim_files[0]}" | awk '{print $2}' |
  sort -u > "$work/netlist_modules.txt"
expand < "$flist" | while read -r line; do
  case "$line" in
    rtl/*.sv)
      grep -ho '^\s*module\s\+[A-Za-z_][A-Za-z0-9_]*' "$line" | awk '{print $2}' |
        grep -qxFf "$work/netlist_modules.txt" || echo "$line"
      ;;
    *) echo "$line" ;;
  esac
done > "$work/bench.f"
{ cat "$work/bench.f"; printf '%s\n' "${sim_files[@]}" "${macro_models[@]}"; } |
  awk '!seen[$0]++' > "$work/files.f"

# The netlist keeps no parameters, so a bench override of one is only reported. A port width
# that differs from the synthesized default stops the run, and any other value is the bench's
# to get right.
vflags=(--binary --assert --timing -Wno-fatal -Wno-lint -Wno-style -fno-dfg-peephole
        --x-assign unique --x-initial unique -O2 +define+TMC_GLS
        -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O1
        -Wwarn-PINNOTFOUND -Wwarn-WIDTHEXPAND -Wwarn-WIDTHTRUNC ${GLS_VERILATOR_FLAGS:-})
if ! timed bench.build verilator "${vflags[@]}" "${hier[@]}" -j "${JOBS:-2}" -f "$work/files.f" \
     --top-module "tb_$bench" -Mdir "$work/vl" -o sim > "$work/bench.build.log" 2>&1; then
  grep -m 10 '%Error' "$work/bench.build.log"
  fail "unit bench does not build on the netlist (see $work/bench.build.log)"
fi
grep "PINNOTFOUND" "$work/bench.build.log"
if grep "port connection '" "$work/bench.build.log"; then
  fail "port widths of the bench and the netlist differ"
fi

[ ${#tests[@]} -eq 0 ] && mapfile -t tests < <(awk -v u="$unit" '$1 == u {print $2}' dv/gls/tests.txt)
[ ${#tests[@]} -eq 0 ] && fail "no test named for $unit in dv/gls/tests.txt"
if [ "${tests[0]}" = all ]; then
  mapfile -t tests < <(grep -v '^\s*#' "$list" | awk 'NF {print $1}')
fi
for test in "${tests[@]}"; do
  grep -q "^$test\b" "$list" || fail "no test $test in $list"
  args=$(awk -v t="$test" '$1 == t {$1 = ""; print; exit}' "$list")
  # shellcheck disable=SC2086
  timed "test.$test" timeout "${TEST_TIMEOUT:-1800}" "$work/vl/sim" $args > "$work/$test.log" 2>&1
  rc=$?
  if [ $rc -eq 0 ] && grep -q '^TEST PASSED' "$work/$test.log" &&
     ! grep -q '^TEST FAILED\|%Error' "$work/$test.log"; then
    echo "gls: $unit test $test PASS"
  else
    echo "gls: $unit test $test FAIL (see $work/$test.log)"
    status=1
  fi
done

verdict
