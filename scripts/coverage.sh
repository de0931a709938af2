#!/usr/bin/env bash
# line and branch coverage of rtl/ under Verilator, over the tests of dv/coverage/tests.txt
set -euo pipefail
cd "$(dirname "$0")/.."
out=${BUILD:-build}/coverage
jobs=${JOBS:-$(nproc)}
target=${COVERAGE_TARGET:-90}
tests=${COVERAGE_TESTS:-dv/coverage/tests.txt}
exclusions=dv/coverage/exclusions.txt

for tool in verilator verilator_coverage awk make /usr/bin/time; do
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
  local unit=$1 build_jobs=$2 top sources status=0
  if [ "$unit" = top ]; then
    top=tb_top
    sources="-F rtl/sht.f -F dv/tb/tb.f dv/model/sht_model.c"
  else
    top=tb_$unit
    sources="-F dv/unit/$unit/unit.f"
  fi

  # module inlining is off and the C++ is grouped, which keeps the full-size build near two minutes.
  # Substitution is off because Verilator 5.052 stops with an internal error in V3Subst on the
  # find() with clause of the multicast test package.
  /usr/bin/time -f "%e %U %S" -o "$out/time/build_$unit" \
    verilator --binary --timing --assert --coverage-line --coverage-user \
      --x-assign unique --x-initial unique -fno-inline -fno-subst --output-groups 4 --build-jobs "$build_jobs" \
      -Wno-fatal -Wno-lint -Wno-style -Wno-FUNCTIMECTL -MAKEFLAGS "-f $PWD/dv/coverage/build.mk" \
      --top-module "$top" $sources -Mdir "$out/obj/$unit" -o sim > "$out/log/build_$unit.log" 2>&1 \
    || status=$?
  if [ "$status" -eq 0 ]; then
    echo "built $unit"
  else
    echo "coverage: build of $unit failed (see $out/log/build_$unit.log)" >&2
  fi
  return "$status"
}

# runs, each in its own folder with its own coverage file
run_one() {
  local index=$1 unit=$2 test=$3 seed=$4
  shift 4
  local name="${index}_${unit}_${test}_${seed}"
  local dir="$out/run/$name"
  mkdir -p "$dir"
  local status=0
  (cd "$dir" && /usr/bin/time -f "%e %U %S" -o "../../time/run_$name" \
    "../../obj/$unit/sim" +verilator+rand+reset+2 +verilator+seed+"$seed" \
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
export -f build_one run_one
export out

# builds and runs share one pool of jobs, and each run starts in list order once its testbench is
# built. The list is kept longest run first, so the top-level build starts at once and the unit
# builds and runs fill the other jobs while it compiles.
mkdir -p "$out/time"
top_build_jobs=$((jobs > 4 ? 4 : jobs))
awk -v top_jobs="$top_build_jobs" '
  !/^[[:space:]]*(#|$)/ {
    line = $0
    sub(/^[[:space:]]+/, "", line)
    gsub(/'\''/, "", line)
    target = "run_" NR
    runs = runs " " target
    recipe[target] = "@run_one " NR " " line " >> $(out)/results"
    needs[target] = "$(out)/obj/" $1 "/sim"
    if (!($1 in units)) { units[$1] = 1; order[++count] = $1 }
  }
  END {
    print "SHELL := /bin/bash"
    print ".PHONY: all" runs
    print "all:" runs
    for (i = 1; i <= count; i++) {
      print "$(out)/obj/" order[i] "/sim:"
      print "\t@build_one " order[i] " " (order[i] == "top" ? top_jobs : 1)
    }
    for (i = 1; i <= NR; i++) {
      target = "run_" i
      if (target in recipe) {
        print target ": | " needs[target]
        print "\t" recipe[target]
      }
    }
  }' "$tests" > "$out/jobs.mk"
: > "$out/results"
make_status=0
make -k -j "$jobs" -f "$out/jobs.mk" out="$out" || make_status=$?
cat "$out/results"
all_seconds=$(($(date +%s) - start))

# wall and processor seconds of every build and run, longest first
# the time file starts with a status line when the command failed, so only its last line is read
for file in "$out"/time/*; do
  if [ -f "$file" ]; then
    awk -v name="${file##*/}" 'END { printf "%8.1f %8.1f  %s\n", $1, $2 + $3, name }' "$file"
  fi
done | sort -r -n > "$out/times.txt"
build_seconds=$(awk '$3 ~ /^build_/ && $1 > longest { longest = $1 } END { printf "%d", longest }' "$out/times.txt")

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
awk -v sources=dv/tb/sht_tb_pkg.sv -f dv/coverage/points.awk "$out/merged.dat" \
  >> "$out/summary.txt" 2> "$out/log/points.log" || points_failed=1
{
  echo
  echo "${all_seconds} s in all with $jobs jobs, longest build ${build_seconds} s (times in $out/times.txt)"
} >> "$out/summary.txt"
cat "$out/summary.txt"

# a run listed in the coverage known failures is reported and not counted
known_list=dv/coverage/known_failures.txt
known=0
while read -r _ unit test seed _; do
  if grep -q -E "^$unit $test $seed:" "$known_list" 2> /dev/null; then
    echo "coverage: KNOWN-FAIL $unit $test $seed (listed in $known_list)"
    known=$((known + 1))
  fi
done < <(grep "^FAIL" "$out/results")
failed=$(($(grep -c "^FAIL" "$out/results" || true) - known))
expected=$(awk '!/^[[:space:]]*(#|$)/' "$tests" | wc -l)
passed=$(grep -c "^PASS" "$out/results" || true)
if [ "$make_status" -ne 0 ] || [ $((failed + known + passed)) -ne "$expected" ]; then
  echo "coverage: a build failed or $((expected - failed - known - passed)) runs did not report" >&2
  exit 1
fi
if [ "$failed" -gt 0 ]; then
  echo "coverage: $failed test runs failed" >&2
  exit 1
fi
if [ "${points_failed:-0}" -ne 0 ]; then
  cat "$out/log/points.log" >&2
  echo "coverage: a cover point is missed or an ignore bin does not hold" >&2
  exit 1
fi
if [ "${summary_failed:-0}" -ne 0 ]; then
  echo "coverage: below the target of ${target}% or a report line not understood" >&2
  exit 1
fi
