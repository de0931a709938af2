#!/usr/bin/env bash
# runs every line of the test lists, JOBS at a time; known failures are reported, not counted
set -u
cd "$(dirname "$0")/.."
build=${BUILD:-build}
jobs=${JOBS:-$(nproc)}
mkdir -p "$build/sim"
known=dv/tests/known_failures.txt
durations=dv/tests/durations.txt
results=$build/sim/regress.results
rm -rf "$results"
mkdir -p "$results"

if [ ! -f dv/unit/list.txt ] || [ ! -f dv/tests/list.txt ]; then
  echo "regress: a test list is missing" >&2
  exit 1
fi

# one list line; writes pass or fail and its wall seconds to its own result files
run_line() {
  local index=$1 unit=$2 test=$3 seed=$4
  shift 4
  local args="$*" tag log four_state= start= began
  tag=${args:+_$(echo "$args" | tr -c 'A-Za-z0-9=\n' '_')}
  log="$build/sim/${unit}_${test}_${seed}${tag}.log"
  [[ " $args " == *" +FOUR_STATE "* ]] && four_state=1
  [[ " $args " =~ \ \+START=([0-9]+)\  ]] && start=${BASH_REMATCH[1]}
  began=$(date +%s)
  if make --no-print-directory test UNIT="$unit" TEST="$test" SEED="$seed" SIM_ARGS="$args" \
      SIM_TAG="$tag" FOUR_STATE="$four_state" START="$start" > "$log.run" 2>&1 \
      && ! grep -q -E '^(FAIL|Error|%Error)' "$log.run"; then
    echo pass > "$results/$index"
  else
    echo fail > "$results/$index"
  fi
  echo "$(($(date +%s) - began))" > "$results/$index.seconds"
}
export -f run_line
export build results

lines=$build/sim/regress.lines
{
  cat dv/unit/list.txt
  sed -E '/^[[:space:]]*(#|$)/d; s/^/top /' dv/tests/list.txt
} | awk '$1 != "" && $1 !~ /^#/ { print NR, $0 }' > "$lines"

# the first line of each unit builds its testbench; those run side by side, one per build, so
# that no two runs compile the same build at once
awk '!seen[$2]++' "$lines" | xargs -P "$jobs" -L 1 bash -c 'run_line "$@"' _

# the other lines run longest first, by the seconds of an earlier run where the durations file
# has the line, so that the longest runs do not start last
awk -v durations="$durations" '
  BEGIN {
    while ((getline entry < durations) > 0) {
      if (entry ~ /^#/) continue
      split(entry, field, " ")
      key = entry
      gsub(/[[:space:]]+/, " ", key)
      sub(/^[0-9]+ /, "", key)
      seconds[key] = field[1]
    }
  }
  seen[$2]++ {
    key = $0
    gsub(/[[:space:]]+/, " ", key)
    sub(/^[0-9]+ /, "", key)
    print (key in seconds ? seconds[key] : 0), $0
  }' "$lines" | sort -s -k1,1nr | cut -d' ' -f2- | xargs -P "$jobs" -L 1 bash -c 'run_line "$@"' _

passed=0
failed=0
known_failed=0
failures=()
: > "$build/sim/durations.txt"
while read -r index unit test seed args; do
  result=fail
  [ -f "$results/$index" ] && result=$(cat "$results/$index")
  [ -f "$results/$index.seconds" ] \
    && echo "$(cat "$results/$index.seconds") $unit $test $seed${args:+ $args}" >> "$build/sim/durations.txt"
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
sort -s -k1,1nr -o "$build/sim/durations.txt" "$build/sim/durations.txt"

for entry in "${failures[@]}"; do
  echo "failed: $entry"
done
echo "known failures (listed in the README): $known_failed"
echo "$passed passed, $failed failed" | tee "$build/sim/regress.summary"
[ $failed -eq 0 ] && [ $passed -gt 0 ]
