#!/usr/bin/env bash
# Random top-level tests at drawn seeds: regress.sh BUILD_DIR SEEDS [seed ...]
# FILTER, an extended regular expression, keeps only the tests whose names it matches.
# REUSE=1 runs the bench already built in BUILD_DIR/top instead of building it again.
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
build=${1:-$root/build/regress}
count=${2:-20}
shift 2 2> /dev/null
jobs=${JOBS:-3}
timeout_s=${TEST_TIMEOUT:-1800}
filter=${FILTER:-}
cd "$root" || exit 2
mkdir -p "$build/logs"

for tool in verilator timeout python3; do
  command -v "$tool" > /dev/null || { echo "missing tool: $tool"; echo "0 passed, 1 failed"; exit 1; }
done

# Seeds given on the command line are rerun as they are; otherwise draw COUNT distinct ones
seeds=("$@")
if [ ${#seeds[@]} -eq 0 ]; then
  mapfile -t seeds < <(python3 -c "import random; print(*random.SystemRandom().sample(range(1, 1 << 30), $count), sep='\n')")
fi
echo "seeds: ${seeds[*]}"

# Every random test is a tests.txt line with a fixed seed
mapfile -t lines < <(grep -v '^\s*#' dv/tests/tests.txt | grep -- '+verilator+seed+' |
  awk -v filter="$filter" 'filter == "" || $1 ~ filter')
if [ ${#lines[@]} -eq 0 ]; then
  echo "no random test in dv/tests/tests.txt${filter:+ matches $filter}"
  echo "0 passed, 1 failed"
  exit 1
fi

if [ "${REUSE:-0}" = 1 ]; then
  echo "reuse $build/top/sim"
  if [ ! -x "$build/top/sim" ]; then
    echo "no bench in $build/top"
    echo "0 passed, 1 failed"
    exit 1
  fi
else
  echo "build tb_top"
  if ! dv/build_bench.sh dv/tb/files.f tb_top "$build/top" "$jobs" > "$build/top.build.log" 2>&1; then
    echo "BUILD FAILED (see $build/top.build.log)"
    echo "0 passed, 1 failed"
    exit 1
  fi
fi

results=$build/results.txt
: > "$results"

run_one() {
  local test=$1 seed=$2 args=$3
  local log=$build/logs/$test.$seed.log
  # shellcheck disable=SC2086
  timeout "$timeout_s" "$build/top/sim" $args > "$log" 2>&1
  local rc=$? status=FAIL
  if [ $rc -eq 0 ] && grep -q '^TEST PASSED' "$log" && ! grep -q '^TEST FAILED\|%Error' "$log"; then
    status=PASS
  elif [ $rc -eq 124 ]; then
    status=TIMEOUT
  fi
  echo "$test $seed $status" >> "$results"
}

running=0
for seed in "${seeds[@]}"; do
  for line in "${lines[@]}"; do
    test=${line%% *}
    args=$(sed -E "s/\+verilator\+seed\+[0-9]+/+verilator+seed+$seed/" <<< "${line#* }")
    run_one "$test" "$seed" "$args" &
    running=$((running + 1))
    if [ $running -ge "$jobs" ]; then
      wait -n
      running=$((running - 1))
    fi
  done
done
wait

# Failures, each with the command that reruns it. A failure is marked as a known issue only
# if its test (or test@seed) is listed and its one TEST FAILED message matches the listed
# expression, with no other error in its log.
declare -A known=()
if [ -e dv/known_issues.txt ]; then
  while read -r line; do
    case "$line" in '' | \#*) continue ;; esac
    [[ $line =~ ^([^[:space:]]+)[[:space:]]+\"([^\"]+)\" ]] && known[${BASH_REMATCH[1]}]=${BASH_REMATCH[2]}
  done < dv/known_issues.txt
fi
expected_failure() {
  local pattern=$1 log=$2 message
  [ -f "$log" ] || return 1
  [ "$(grep -c '^TEST FAILED' "$log")" -eq 1 ] || return 1
  message=$(grep '^TEST FAILED: ' "$log")
  message=${message#TEST FAILED: }
  [[ $message =~ $pattern ]] || return 1
  [ "$(grep -c ' ERROR ' "$log")" -le 1 ] || return 1
  ! grep -v 'tmc_tb_log.svh' "$log" | grep -q '%Error\|%Fatal\|%Warning\|Assertion failed\|Segmentation\|Aborted'
}
pass=0
fail=0
while read -r test seed status; do
  if [ "$status" = PASS ]; then
    pass=$((pass + 1))
    continue
  fi
  fail=$((fail + 1))
  note=
  for k in "top/$test" "top/$test@$seed"; do
    [ -n "${known[$k]+set}" ] && [ "$status" = FAIL ] &&
      expected_failure "${known[$k]}" "$build/logs/$test.$seed.log" && note=" (known issue)"
  done
  line=$(grep -- "^$test " dv/tests/tests.txt)
  args=$(sed -E "s/\+verilator\+seed\+[0-9]+/+verilator+seed+$seed/" <<< "${line#* }")
  echo "FAIL $test seed $seed $status$note: $build/top/sim $args"
  grep -m 3 '^TEST FAILED\|%Error\|ERROR' "$build/logs/$test.$seed.log" | sed 's/^/    /'
done < <(sort -k1,1 -k2,2n "$results")

# Spread of every METRIC figure over the passed runs of this regression. A failed or timed-out
# run may stop early or measure a broken case, so its figures get a table of their own below
# the spread. Logs left in the folder by earlier regressions are not read.
python3 - "$build/logs" "$results" << 'EOF'
import collections, pathlib, re, statistics, sys
logs = pathlib.Path(sys.argv[1])
runs = {True: [], False: []}
for line in open(sys.argv[2]):
    fields = line.split()
    if len(fields) == 3:
        runs[fields[2] == 'PASS'].append(logs / f'{fields[0]}.{fields[1]}.log')

def spread(paths, heading):
    values = collections.defaultdict(list)
    for log in sorted(paths):
        for line in log.read_text(errors='replace').splitlines():
            m = re.match(r'METRIC (\S+) (-?[0-9.]+)', line)
            if m:
                values[m.group(1)].append(float(m.group(2)))
    if not values:
        return
    print(heading)
    print(f"{'metric':40} {'runs':>5} {'min':>9} {'median':>9} {'max':>9}")
    for name, v in sorted(values.items()):
        print(f"{name:40} {len(v):5} {min(v):9.3f} {statistics.median(v):9.3f} {max(v):9.3f}")

def count(n, what):
    return f"{n} {what}" + ("" if n == 1 else "s")

spread(runs[True], f"METRIC spread over {count(len(runs[True]), 'passed run')}")
spread(runs[False], f"METRIC figures of {count(len(runs[False]), 'failed run')}, left out of the spread")
EOF

total=$((${#seeds[@]} * ${#lines[@]}))
if [ $((pass + fail)) -ne $total ]; then
  echo "$((total - pass - fail)) runs left no result"
  fail=$((total - pass))
fi
echo "$pass passed, $fail failed"
[ $fail -eq 0 ]
