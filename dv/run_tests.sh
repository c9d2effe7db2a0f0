#!/usr/bin/env bash
# Build every testbench once and run every listed test; the last line is the tally.
# Usage: dv/run_tests.sh [BUILD_DIR] [FILTER]
# Each test writes its line, branch and covergroup data to BUILD_DIR/dat/<bench>.<test>.dat, and
# with COVERAGE=1 the benches carry expression and toggle points as well. The user, system and
# wall seconds of every build and test go to BUILD_DIR/times.txt.
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
build=${1:-$root/build/test}
filter=${2:-}
jobs=${JOBS:-$(nproc)}
coverage=${COVERAGE:-0}
build_flags=(--lines)
mkdir -p "$build"
[ "$coverage" = 1 ] && build_flags=(--coverage)
cd "$root" || exit 2

for tool in verilator timeout; do
  command -v "$tool" > /dev/null || { echo "missing tool: $tool"; echo "0 passed, 1 failed"; exit 1; }
done

selected() { [ -z "$filter" ] || [ "$filter" = all ] || grep -q "^$1" <<< "$filter"; }

# benches, the slowest builds first so that two cores stay busy to the end
slow_first=(top sched timing rob prac)
declare -a benches=()
for name in "${slow_first[@]}" $(ls dv/unit); do
  [[ " ${benches[*]} " == *" $name:"* ]] && continue
  if [ "$name" = top ]; then
    flist=dv/tb/files.f list=dv/tests/tests.txt
  else
    flist=dv/unit/$name/files.f list=dv/unit/$name/tests.txt
  fi
  [ -e "$flist" ] && selected "$name" && benches+=("$name:$flist:tb_$name:$list")
done

# A filtered run replaces the coverage data of its own benches only
mkdir -p "$build/dat"
for b in "${benches[@]}"; do rm -f "$build/dat/${b%%:*}".*.dat; done

# Known issues: test id and the extended regular expression that its failure message matches
declare -A known=()
if [ -e dv/known_issues.txt ]; then
  while read -r line; do
    case "$line" in '' | \#*) continue ;; esac
    if [[ $line =~ ^([^[:space:]]+)[[:space:]]+\"([^\"]+)\" ]]; then
      known[${BASH_REMATCH[1]}]=${BASH_REMATCH[2]}
    else
      echo "dv/known_issues.txt: no expected failure in: $line"
      known_bad=1
    fi
  done < dv/known_issues.txt
fi
is_known() { [ -n "${known[$1]+set}" ]; }

# A listed test fails as expected only with its one TEST FAILED line matching the listed
# message and no other error in its log: no second failure, assertion or crash.
expected_failure() {
  local log=$2 message
  [ -f "$log" ] || return 1
  grep -q '^TEST PASSED' "$log" && return 1
  [ "$(grep -c '^TEST FAILED' "$log")" -eq 1 ] || return 1
  message=$(grep '^TEST FAILED: ' "$log")
  message=${message#TEST FAILED: }
  [[ $message =~ ${known[$1]} ]] || return 1
  [ "$(grep -c ' ERROR ' "$log")" -le 1 ] || return 1
  ! grep -v 'tmc_tb_log.svh' "$log" | grep -q '%Error\|%Fatal\|%Warning\|Assertion failed\|Segmentation\|Aborted'
}

results=$build/results.txt
: > "$results"
mkdir -p "$build/times"
: > "$build/times.txt"

# A build takes one core, except the top level, which compiles with all of them
build_bench() {
  local name=$1 flist=$2 top=$3 threads=1
  [ "$name" = top ] && threads=$jobs
  echo "build $name"
  if ! dv/build_bench.sh "${build_flags[@]}" "$flist" "$top" "$build/$name" "$threads" > "$build/$name.build.log" 2>&1; then
    echo "BUILD FAILED $name (see $build/$name.build.log)"
    tail -20 "$build/$name.build.log"
    return 1
  fi
}

run_test() {
  local id=$1 dir=$2
  shift 2
  local log="$dir/${id#*/}.log"
  set -- "$@" "+verilator+coverage+file+$build/dat/${id/\//.}.dat"
  # coverage builds run at -O0 and take a few times longer
  local limit=${TEST_TIMEOUT:-900}
  [ "$coverage" = 1 ] && limit=${TEST_TIMEOUT:-3600}
  timeout "$limit" "$dir/sim" "$@" > "$log" 2>&1
  local rc=$?
  if [ $rc -eq 0 ] && grep -q '^TEST PASSED' "$log" && ! grep -q '^TEST FAILED\|%Error' "$log"; then
    echo "$id PASS $log" >> "$results"
  elif [ $rc -eq 124 ]; then
    echo "$id TIMEOUT $log" >> "$results"
  else
    echo "$id FAIL $log" >> "$results"
  fi
}

run_script() {
  local id=$1 cmd=$2
  if bash -c "$cmd" > "$build/${id/\//.}.log" 2>&1; then
    echo "$id PASS $build/${id/\//.}.log" >> "$results"
  else
    echo "$id FAIL $build/${id/\//.}.log" >> "$results"
  fi
}

# Work queue. Each entry is a tab-separated command line, and a finished build queues its
# tests, so unit tests run while the top level still compiles.
declare -a queue=()
declare -A running=()
for b in "${benches[@]}"; do
  queue+=("build"$'\t'"$b")
done
for list in dv/unit/*/scripts.txt; do
  [ -e "$list" ] || continue
  name=$(basename "$(dirname "$list")")
  selected "$name" || continue
  while read -r test cmd; do
    [ -z "$test" ] && continue
    case "$test" in \#*) continue ;; esac
    queue+=("script"$'\t'"$name/$test"$'\t'"$cmd")
  done < "$list"
done

queue_tests() {
  local name=$1 list=$2 line test
  if [ ! -e "$list" ]; then
    echo "$name/list MISSING" >> "$results"
    return
  fi
  while read -r line; do
    [ -z "${line// /}" ] && continue
    case "$line" in \#*) continue ;; esac
    test=${line%% *}
    [ "$test" = "$line" ] && line="$test "
    queue+=("test"$'\t'"$name/$test"$'\t'"$build/$name"$'\t'"${line#* }")
  done < "$list"
}

start() {
  local kind rest
  IFS=$'\t' read -r kind rest <<< "$1"
  # user, system and wall seconds of every item
  local TIMEFORMAT="%U %S %R" label=${rest%%[:$'\t']*} spent rc
  local record=$build/times/$BASHPID
  [ "$kind" = build ] && label="$label/build"
  { time start_item "$kind" "$rest" 2>&3; } 3>&2 2> "$record"
  rc=$?
  spent=$(tail -1 "$record")
  rm -f "$record"
  echo "$label $spent" >> "$build/times.txt"
  return $rc
}

start_item() {
  local kind=$1 rest=$2
  case "$kind" in
    build)
      IFS=: read -r name flist top list <<< "$rest"
      build_bench "$name" "$flist" "$top"
      ;;
    test)
      IFS=$'\t' read -r id dir args <<< "$rest"
      # shellcheck disable=SC2086
      run_test "$id" "$dir" $args
      ;;
    script)
      IFS=$'\t' read -r id cmd <<< "$rest"
      run_script "$id" "$cmd"
      ;;
  esac
}

while [ ${#queue[@]} -gt 0 ] || [ ${#running[@]} -gt 0 ]; do
  while [ ${#running[@]} -lt "$jobs" ] && [ ${#queue[@]} -gt 0 ]; do
    start "${queue[0]}" &
    running[$!]=${queue[0]}
    queue=("${queue[@]:1}")
  done
  wait -n -p done_pid
  rc=$?
  item=${running[$done_pid]}
  unset "running[$done_pid]"
  if [ "${item%%$'\t'*}" = build ]; then
    IFS=: read -r name flist top list <<< "${item#*$'\t'}"
    if [ $rc -eq 0 ]; then
      queue_tests "$name" "$list"
    elif [ -e "$list" ]; then
      grep -v '^\s*#' "$list" | awk -v n="$name" 'NF {print n"/"$1" BUILD"}' >> "$results"
    else
      echo "$name/build BUILD" >> "$results"
    fi
  fi
done

pass=0; fail=0; xfail=0; xpass=0
while read -r id status log; do
  if is_known "$id" && [ "$status" = PASS ]; then
    echo "XPASS $id (listed as a known issue)"; xpass=$((xpass+1)); pass=$((pass+1))
  elif is_known "$id" && [ "$status" = FAIL ] && expected_failure "$id" "$log"; then
    echo "KNOWN $id $status"; xfail=$((xfail+1))
  elif is_known "$id"; then
    echo "FAIL  $id $status, not the failure listed in dv/known_issues.txt"; fail=$((fail+1))
  elif [ "$status" = PASS ]; then echo "PASS  $id"; pass=$((pass+1))
  else echo "FAIL  $id $status"; fail=$((fail+1)); fi
done < <(sort "$results")
if [ "${known_bad:-0}" = 1 ]; then
  echo "dv/known_issues.txt has a line without its expected failure"
  fail=$((fail+1))
fi
if [ ${#benches[@]} -eq 0 ]; then
  echo "no testbench selected"
  fail=$((fail+1))
fi
echo "known issues: $xfail failing as listed in dv/known_issues.txt, $xpass listed but passing"
echo "$pass passed, $fail failed"
[ $fail -eq 0 ]
