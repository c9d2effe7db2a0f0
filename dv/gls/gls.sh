#!/usr/bin/env bash
# Netlist checks of one synthesized module: reset X check in Icarus, then unit tests in Verilator.
# Usage: dv/gls/gls.sh UNIT BUILD_DIR [TEST...|all]
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
unit=${1:?unit}
build=$(cd "${2:?build folder}" 2> /dev/null && pwd) || { echo "gls: no build folder $2"; exit 1; }
shift 2
tests=("$@")
cd "$root" || exit 2

results=$build/synth/results/asap7/$unit/$unit
work=$build/gls/$unit
cells=${FLOW_HOME:-}/platforms/asap7/verilog/stdcell
libs=${FLOW_HOME:-}/platforms/asap7/lib/NLDM
status=0

fail() { echo "gls: $unit: $*"; echo "GLS FAILED"; exit 1; }

for tool in iverilog vvp verilator yosys openroad python3; do
  command -v "$tool" > /dev/null || fail "missing tool $tool"
done
[ -d "$cells" ] || fail "no ASAP7 cell models under \$FLOW_HOME"
rm -rf "$work"
mkdir -p "$work"

# netlist
netlist=$results/1_synth.v
[ -e "$netlist" ] || netlist=$results/1_2_yosys.v
if [ ! -e "$netlist" ]; then
  [ -e "$results/1_synth.odb" ] || fail "no netlist in $results (run make synth TOP=$unit)"
  netlist=$work/netlist.v
  GLS_ODB=$results/1_synth.odb GLS_NETLIST=$netlist \
    openroad -no_init -exit dv/gls/write_netlist.tcl > "$work/write_netlist.log" 2>&1 ||
    fail "openroad could not write the netlist (see $work/write_netlist.log)"
fi
echo "gls: $unit netlist $netlist"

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

# reset X check
python3 dv/gls/reset_bench.py --payload dv/gls/payload.txt "$netlist" "$unit" "$work/tb_gls_reset.v" ||
  fail "no reset bench"
if ! iverilog -g2012 -o "$work/reset.vvp" -s tb_gls_reset "$work/tb_gls_reset.v" "$netlist" \
     "${macro_models[@]}" "$cells"/*RVT*.v "$cells/empty.v" > "$work/reset.build.log" 2>&1; then
  tail -20 "$work/reset.build.log"
  fail "reset bench does not compile (see $work/reset.build.log)"
fi
vvp -n "$work/reset.vvp" ${GLS_RESET_ARGS:-} > "$work/reset.log" 2>&1
grep -v '\$finish' "$work/reset.log" | head -60
if grep -q '^TEST PASSED' "$work/reset.log"; then
  echo "gls: $unit reset PASS"
else
  echo "gls: $unit reset FAIL (see $work/reset.log)"
  status=1
fi

# unit bench on the netlist
case $unit in
  tmc_top) bench=top; flist=dv/tb/files.f; list=dv/tests/tests.txt ;;
  *) bench=${unit#tmc_}; flist=dv/unit/$bench/files.f; list=dv/unit/$bench/tests.txt ;;
esac
[ -e "$flist" ] || fail "no bench file list $flist"

# The bench keeps its packages and own files. Every other RTL source gives way to the netlist.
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
expand < "$flist" | while read -r line; do
  case "$line" in
    rtl/*_pkg.sv | +* | -*) echo "$line" ;;
    rtl/*) ;;
    *) echo "$line" ;;
  esac
done > "$work/files.f"

GLS_UNIT=$unit GLS_NETLIST=$netlist GLS_SIM_NETLIST=$work/sim_netlist.v \
  GLS_CELL_LIBS="$(ls "$libs"/asap7sc7p5t_{AO,INVBUF,OA,SEQ,SIMPLE}_RVT_TT_nldm_*.lib*)" \
  GLS_MACRO_LIBS="${macro_libs[*]}" TMPDIR=/tmp \
  yosys -q -l "$work/sim_netlist.log" -c dv/gls/sim_netlist.tcl > /dev/null 2>&1 ||
  fail "yosys could not flatten the netlist (see $work/sim_netlist.log)"
{ echo "$work/sim_netlist.v"; printf '%s\n' "${macro_models[@]}"; } >> "$work/files.f"

# The netlist keeps no parameters, so a bench override of one is only reported. A port width
# that differs from the synthesized default stops the run, and any other value is the bench's
# to get right.
vflags=(--binary --assert --timing -Wno-fatal -Wno-lint -Wno-style -fno-dfg-peephole
        --x-assign unique --x-initial unique -O2 -CFLAGS -O1
        -Wwarn-PINNOTFOUND -Wwarn-WIDTHEXPAND -Wwarn-WIDTHTRUNC)
if ! verilator "${vflags[@]}" -j "${JOBS:-2}" -f "$work/files.f" --top-module "tb_$bench" \
     -Mdir "$work/vl" -o sim > "$work/unit.build.log" 2>&1; then
  grep -m 10 '%Error' "$work/unit.build.log"
  fail "unit bench does not build on the netlist (see $work/unit.build.log)"
fi
grep "PINNOTFOUND" "$work/unit.build.log"
if grep "port connection '" "$work/unit.build.log"; then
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
  timeout "${TEST_TIMEOUT:-1800}" "$work/vl/sim" $args > "$work/$test.log" 2>&1
  rc=$?
  if [ $rc -eq 0 ] && grep -q '^TEST PASSED' "$work/$test.log" &&
     ! grep -q '^TEST FAILED\|%Error' "$work/$test.log"; then
    echo "gls: $unit test $test PASS"
  else
    echo "gls: $unit test $test FAIL (see $work/$test.log)"
    status=1
  fi
done

[ $status -eq 0 ] && echo "GLS PASSED" || echo "GLS FAILED"
exit $status
