#!/usr/bin/env bash
# runs every line of the test lists; known failures are reported, not counted
set -u
cd "$(dirname "$0")/.."
build=${BUILD:-build}
mkdir -p "$build/sim"
known=dv/tests/known_failures.txt
passed=0
failed=0
known_failed=0
failures=()

if [ ! -f dv/unit/list.txt ] || [ ! -f dv/tests/list.txt ]; then
  echo "regress: a test list is missing" >&2
  exit 1
fi

while read -r unit test seed args; do
  case "$unit" in ''|'#'*) continue ;; esac
  tag=${args:+_$(echo "$args" | tr -c 'A-Za-z0-9=\n' '_')}
  log="$build/sim/${unit}_${test}_${seed}${tag}.log"
  four_state=
  [[ " $args " == *" +FOUR_STATE "* ]] && four_state=1
  if make --no-print-directory test UNIT="$unit" TEST="$test" SEED="$seed" SIM_ARGS="$args" \
      SIM_TAG="$tag" FOUR_STATE="$four_state" > "$log.run" 2>&1 \
      && ! grep -q -E '^(FAIL|Error|%Error)' "$log.run"; then
    result=pass
  else
    result=fail
  fi
  if grep -q -E "^$unit $test $seed([ :]|$)" "$known" 2>/dev/null; then
    if [ $result = fail ]; then
      known_failed=$((known_failed + 1))
      echo "KNOWN-FAIL $unit $test seed $seed"
      continue
    fi
    echo "UNEXPECTED-PASS $unit $test seed $seed (remove it from $known)"
  fi
  if [ $result = pass ]; then
    passed=$((passed + 1))
    echo "PASS $unit $test seed $seed"
  else
    failed=$((failed + 1))
    failures+=("$unit $test $seed")
    echo "FAIL $unit $test seed $seed (log $log.run)"
  fi
done < <(
  [ -f dv/unit/list.txt ] && cat dv/unit/list.txt
  [ -f dv/tests/list.txt ] && sed -E '/^[[:space:]]*(#|$)/d; s/^/top /' dv/tests/list.txt
)

for entry in "${failures[@]}"; do
  echo "failed: $entry"
done
echo "known failures (listed in the README): $known_failed"
echo "$passed passed, $failed failed" | tee "$build/sim/regress.summary"
[ $failed -eq 0 ] && [ $passed -gt 0 ]
