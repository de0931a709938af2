#!/usr/bin/env bash
# line and branch coverage of rtl/ under Verilator, over the tests of dv/coverage/tests.txt
set -euo pipefail
cd "$(dirname "$0")/.."
out=${BUILD:-build}/coverage
jobs=${JOBS:-$(nproc)}
target=${COVERAGE_TARGET:-90}
tests=dv/coverage/tests.txt
exclusions=dv/coverage/exclusions.txt

for tool in verilator verilator_coverage awk xargs; do
  command -v "$tool" > /dev/null || { echo "coverage: missing tool: $tool" >&2; exit 1; }
done
for file in "$tests" "$exclusions"; do
  [ -f "$file" ] || { echo "coverage: missing file: $file" >&2; exit 1; }
done

rm -rf "$out"
mkdir -p "$out/obj" "$out/run" "$out/log"
start=$(date +%s)

# every exclusion needs a kind, a pattern and a reason
if ! awk '!/^[[:space:]]*(#|$)/ && (NF < 3 || $1 !~ /^(file|module|lines)$/) { bad = 1; print "coverage: bad exclusion line " NR ": " $0 > "/dev/stderr" } END { exit bad }' "$exclusions"; then
  exit 1
fi

# builds, one per testbench
build_one() {
  local unit=$1 build_jobs=$2 top sources
  if [ "$unit" = top ]; then
    top=tb_top
    sources="-F rtl/sht.f -F dv/tb/tb.f dv/model/sht_model.c"
  else
    top=tb_$unit
    sources="-F dv/unit/$unit/unit.f"
  fi

  # module inlining is off and the C++ is grouped, which keeps the full-size build near two minutes
  if verilator --binary --timing --assert --coverage-line --coverage-user \
      --x-assign unique --x-initial unique -fno-inline --output-groups 4 --build-jobs "$build_jobs" \
      -Wno-fatal -Wno-lint -Wno-style -Wno-FUNCTIMECTL -MAKEFLAGS "-f $PWD/dv/coverage/build.mk" \
      --top-module "$top" $sources -Mdir "$out/obj/$unit" -o sim > "$out/log/build_$unit.log" 2>&1; then
    echo "built $unit"
  else
    echo "coverage: build of $unit failed (see $out/log/build_$unit.log)" >&2
    return 1
  fi
}
export -f build_one
export out

# the top-level build alone takes every job, the unit builds one job each
awk '!/^[[:space:]]*(#|$)/ { print $1 }' "$tests" | sort -u > "$out/units"
if grep -q -x top "$out/units"; then
  build_one top "$jobs"
fi
grep -v -x top "$out/units" | xargs -r -P "$jobs" -I {} bash -c "build_one {} 1"
build_seconds=$(($(date +%s) - start))

# runs, each in its own folder with its own coverage file
run_one() {
  local index=$1 unit=$2 test=$3 seed=$4
  shift 4
  local dir="$out/run/${index}_${unit}_${test}_${seed}"
  mkdir -p "$dir"
  local status=0
  (cd "$dir" && "../../obj/$unit/sim" +verilator+rand+reset+2 +verilator+seed+"$seed" \
    +TEST="$test" +SEED="$seed" "$@" > sim.log 2>&1) || status=$?

  # the testbenches print PASS, TEST PASSED or "tb_<unit>: PASS" at the end of a good run
  if [ "$status" -eq 0 ] && grep -q -E "^((tb_[a-z_]+: )?PASS|TEST PASSED)" "$dir/sim.log" \
      && ! grep -q -E "^(FAIL|TEST FAILED|%Error|%Fatal)|: FAIL" "$dir/sim.log" \
      && [ -s "$dir/coverage.dat" ]; then
    echo "PASS $unit $test $seed $*"
  else
    echo "FAIL $unit $test $seed $* (log $dir/sim.log)"
  fi
}
export -f run_one

awk '!/^[[:space:]]*(#|$)/ { print NR, $0 }' "$tests" \
  | xargs -P "$jobs" -L 1 bash -c 'run_one "$@"' _ | tee "$out/results"
run_seconds=$(($(date +%s) - start - build_seconds))

# merge, then keep the points of rtl/ that no exclusion names
dat_files=$(find "$out/run" -name coverage.dat | sort)
[ -n "$dat_files" ] || { echo "coverage: no coverage data written" >&2; exit 1; }
verilator_coverage --write "$out/merged.dat" $dat_files
awk -v exclusions="$exclusions" -f dv/coverage/filter.awk "$out/merged.dat" > "$out/rtl.dat"
verilator_coverage --write-info "$out/rtl.info" "$out/rtl.dat"
verilator_coverage --annotate-all --annotate "$out/annotated" "$out/rtl.dat" > "$out/log/annotate.log"

# figures per file and in total
awk -v target="$target" -f dv/coverage/summary.awk "$out/rtl.info" > "$out/summary.txt" \
  || summary_failed=1
awk -f dv/coverage/points.awk "$out/merged.dat" >> "$out/summary.txt" || summary_failed=1
{
  echo
  echo "build ${build_seconds} s, runs ${run_seconds} s, $jobs jobs"
} >> "$out/summary.txt"
cat "$out/summary.txt"

failed=$(grep -c "^FAIL" "$out/results" || true)
if [ "$failed" -gt 0 ]; then
  echo "coverage: $failed test runs failed" >&2
  exit 1
fi
if [ "${summary_failed:-0}" -ne 0 ]; then
  echo "coverage: below the target of ${target}% or a report line not understood" >&2
  exit 1
fi
