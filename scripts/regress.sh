#!/usr/bin/env bash
# runs every line of the test lists, JOBS at a time; known failures are reported, not counted
set -u
cd "$(dirname "$0")/.."
build=${BUILD:-build}
jobs=${JOBS:-$(nproc)}
mkdir -p "$build/sim"
known=dv/tests/known_failures.txt
results=$build/sim/regress.results
rm -rf "$results"
mkdir -p "$results"

if [ ! -f dv/unit/list.txt ] || [ ! -f dv/tests/list.txt ]; then
  echo "regress: a test list is missing" >&2
  exit 1
fi

# one list line; writes pass or fail to its own result file
run_line() {
  local index=$1 unit=$2 test=$3 seed=$4
  shift 4
  local args="$*" tag log four_state= start=
  tag=${args:+_$(echo "$args" | tr -c 'A-Za-z0-9=\n' '_')}
  log="$build/sim/${unit}_${test}_${seed}${tag}.log"
  [[ " $args " == *" +FOUR_STATE "* ]] && four_state=1
  [[ " $args " =~ \ \+START=([0-9]+)\  ]] && start=${BASH_REMATCH[1]}
  if make --no-print-directory test UNIT="$unit" TEST="$test" SEED="$seed" SIM_ARGS="$args" \
      SIM_TAG="$tag" FOUR_STATE="$four_state" START="$start" > "$log.run" 2>&1 \
      && ! grep -q -E '^(FAIL|Error|%Error)' "$log.run"; then
    echo pass > "$results/$index"
  else
    echo fail > "$results/$index"
  fi
}
export -f run_line
export build results

lines=$build/sim/regress.lines
{
  cat dv/unit/list.txt
  sed -E '/^[[:space:]]*(#|$)/d; s/^/top /' dv/tests/list.txt
} | awk '$1 != "" && $1 !~ /^#/ { print NR, $0 }' > "$lines"

# the first line of each unit runs alone so that its build is made once
awk '!seen[$2]++' "$lines" | while read -r index unit test seed args; do
  run_line "$index" "$unit" "$test" "$seed" $args
done
awk 'seen[$2]++' "$lines" | xargs -P "$jobs" -L 1 bash -c 'run_line "$@"' _

passed=0
failed=0
known_failed=0
failures=()
while read -r index unit test seed args; do
  result=fail
  [ -f "$results/$index" ] && result=$(cat "$results/$index")
  log="$build/sim/${unit}_${test}_${seed}${args:+_$(echo "$args" | tr -c 'A-Za-z0-9=\n' '_')}.log.run"
  if grep -q -E "^$unit $test $seed([ :]|$)" "$known" 2>/dev/null; then
    if [ "$result" = fail ]; then
      known_failed=$((known_failed + 1))
      echo "KNOWN-FAIL $unit $test seed $seed"
      continue
    fi
    echo "UNEXPECTED-PASS $unit $test seed $seed (remove it from $known)"
  fi
  if [ "$result" = pass ]; then
    passed=$((passed + 1))
    echo "PASS $unit $test seed $seed"
  else
    failed=$((failed + 1))
    failures+=("$unit $test $seed")
    echo "FAIL $unit $test seed $seed (log $log)"
  fi
done < "$lines"

for entry in "${failures[@]}"; do
  echo "failed: $entry"
done
echo "known failures (listed in the README): $known_failed"
echo "$passed passed, $failed failed" | tee "$build/sim/regress.summary"
[ $failed -eq 0 ] && [ $passed -gt 0 ]
