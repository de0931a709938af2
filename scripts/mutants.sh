#!/usr/bin/env bash
# draw: adds rows to the mutant table; run: applies each enabled row to a copy and runs its test
set -u
cd "$(dirname "$0")/.."
table=dv/mutants/table.tsv
enabled=dv/mutants/enabled.txt
waived=dv/mutants/waived.txt
removed=dv/mutants/removed.tsv
build=${BUILD:-build}/mutants
units=(ingress admit cellbuf qm sched deq regs spill refill dram stats mcast ram)
shares=(4 5 5 4 4 4 4 3 3 3 2 3 2)

# fixed operator list, first match wins
operators=('==|!=' '!=|==' '&&|||' '|||&&' ' + | - ' ' - | + ' ' < | <= ' ' > | >= ' ' >= | > ' "1'b1|1'b0" "1'b0|1'b1" ' & | | ' ' | | & ')

mutate() {
  local text=$1 pair from to
  for pair in "${operators[@]}"; do
    from=${pair%%|*}
    to=${pair#*|}
    [ "$pair" = '&&|||' ] && { from='&&'; to='||'; }
    [ "$pair" = '|||&&' ] && { from='||'; to='&&'; }
    if [[ "$text" == *"$from"* ]]; then
      printf '%s' "${text/"$from"/"$to"}"
      return 0
    fi
  done
  return 1
}

candidates() {
  local kind=$1
  shift
  awk -v kind="$kind" '
    FNR == 1 { skip = 0 }
    /`ifndef SYNTHESIS/ { skip = 1 }
    /`endif/ { skip = 0; next }
    skip { next }
    /^[ \t]*\/\// { next }
    /^[ \t]*(logic|localparam|parameter|input|output|typedef|import|module|function|endfunction)/ { next }
    /(==|!=|&&|\|\||[^<=!] [-+<>] |>=|1.b[01]| [&|] )/ {
      control = ($0 ~ /(if \(|case|state|\? |&&|\|\|)/)
      if ((kind == "control") == control) print FILENAME ":" FNR
    }' "$@"
}

draw() {
  local wanted=" ${*:-${units[*]}} "
  mkdir -p dv/mutants
  [ -f "$table" ] || printf 'id\tunit\tkind\tfile\tline\told\tnew\ttest\n' > "$table"
  local next index unit share files kind count pick file line old new
  next=$(awk -F'\t' 'FNR > 1 && $1 > max { max = $1 } END { print max + 1 }' "$table" "$removed" 2> /dev/null)
  for index in "${!units[@]}"; do
    unit=${units[$index]}
    share=${shares[$index]}
    [[ "$wanted" == *" $unit "* ]] || continue
    grep -q -P "^[0-9]+\t$unit\t" "$table" && continue
    files=(rtl/"$unit"/*.sv)
    [ -e "${files[0]}" ] || { echo "mutants: no RTL for $unit" >&2; return 1; }
    for kind in control data; do
      if [ "$kind" = control ]; then count=$(((share + 1) / 2)); else count=$((share / 2)); fi
      while read -r pick; do
        file=${pick%%:*}
        line=${pick##*:}
        old=$(sed -n "${line}p" "$file")
        new=$(mutate "$old") || continue
        printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$next" "$unit" "$kind" "$file" "$line" \
          "$old" "$new" "$(default_test "$unit" "$file")" >> "$table"
        next=$((next + 1))
      done < <(candidates "$kind" "${files[@]}" | shuf --random-source=<(yes "$unit") -n "$count")
    done
  done
}

# a line whose text left the table with a row is not drawn again
retired() {
  awk -F'\t' -v file="$1" -v old="$2" '$4 == file && $6 == old { found = 1 } END { exit !found }' "$removed"
}

# one row in each module file that holds none; FILE:FIRST-LAST draws from those lines only.
# Without arguments every module of the units is taken. The kind that has fewer rows in this
# draw is tried first, so about half are control.
draw_files() {
  local next targets target file range first last unit kind order count status=0 pick line old new
  local -A drawn=([control]=0 [data]=0)
  [ -f "$table" ] || printf 'id\tunit\tkind\tfile\tline\told\tnew\ttest\n' > "$table"
  next=$(awk -F'\t' 'FNR > 1 && $1 > max { max = $1 } END { print max + 1 }' "$table" "$removed" 2> /dev/null)
  if [ $# -gt 0 ]; then
    targets=("$@")
  else
    targets=()
    for unit in "${units[@]}"; do
      for file in rtl/"$unit"/*.sv; do
        [[ "$file" == *_pkg.sv ]] || targets+=("$file")
      done
    done
  fi
  for target in "${targets[@]}"; do
    file=${target%%:*}
    range=
    [ "$file" != "$target" ] && range=${target#*:}
    first=${range%-*}
    last=${range#*-}
    unit=$(basename "$(dirname "$file")")
    [ -f "$file" ] || { echo "mutants: no file $file" >&2; status=1; continue; }
    [[ " ${units[*]} " == *" $unit "* ]] || { echo "mutants: $file is in no unit" >&2; status=1; continue; }
    cut -f4 "$table" | grep -q -x -F "$file" && continue
    if [ "${drawn[data]}" -lt "${drawn[control]}" ]; then order=(data control); else order=(control data); fi
    pick=
    for kind in "${order[@]}"; do
      pick=$(candidates "$kind" "$file" \
        | awk -F: -v first="${first:-0}" -v last="${last:-0}" '!first || ($2 >= first && $2 <= last)' \
        | while IFS=: read -r _ line; do
          retired "$file" "$(sed -n "${line}p" "$file")" || echo "$file:$line"
        done \
        | shuf --random-source=<(yes "$file:$next") -n 1)
      [ -n "$pick" ] && break
    done
    if [ -z "$pick" ]; then
      echo "mutants: no line of $target holds an operator of the list" >&2
      status=1
      continue
    fi
    line=${pick##*:}
    old=$(sed -n "${line}p" "$file")
    new=$(mutate "$old")
    printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$next" "$unit" "$kind" "$file" "$line" \
      "$old" "$new" "$(default_test "$unit" "$file")" >> "$table"
    drawn[$kind]=$((drawn[$kind] + 1))
    next=$((next + 1))
  done
  return $status
}

# the broadest unit test of each unit
default_test() {
  case "$1" in
    ingress) echo "ingress:length_errors:1" ;;
    qm) echo "qm:random:1" ;;
    spill) echo "spill:multi_queue:1" ;;
    refill) echo "refill:ooo_random:1" ;;
    ram) echo "ram:random:1" ;;
    dram) [[ "$2" == *arb* ]] && echo "dram_arb:random:1" || echo "dram_blk:random:1" ;;
    mcast) [[ "$2" == *count* ]] && echo "mcast_count:random:1" || echo "mcast:random:1" ;;
    *) echo "$1:random:1" ;;
  esac
}

# one row: applies its fault to a copy, runs its test, and prints one result line
run_row() {
  local id=$1 unit=$2 kind=$3 file=$4 line=$5 old=$6 new=$7 test=$8
  local copy=$build/$id current tunit ttest tseed
  rm -rf "$copy"
  mkdir -p "$copy"
  tar -c --exclude=./build --exclude=./.git . | tar -x -C "$copy"
  current=$(sed -n "${line}p" "$copy/$file")
  if [ "$current" != "$old" ]; then
    echo "error MUTANT $id: line $file:$line no longer holds its old text"
    return
  fi
  NEW="$new" awk -v n="$line" 'FNR == n { print ENVIRON["NEW"]; next } { print }' \
    "$copy/$file" > "$copy/$file.new" && mv "$copy/$file.new" "$copy/$file"
  IFS=: read -r tunit ttest tseed <<< "$test"
  if ! make -s -C "$copy" sim-elab UNIT="$tunit" BUILD=build > /dev/null 2>&1; then
    echo "error MUTANT $id: does not build ($file:$line)"
    return
  fi
  if make -s -C "$copy" test UNIT="$tunit" TEST="$ttest" SEED="$tseed" BUILD=build \
      > "$copy/test.log" 2>&1 && ! grep -q -E '^(FAIL|Error|%Error)' "$copy/test.log"; then
    if [ -f "dv/mutants/proofs/row$id.eqy" ] && dv/mutants/proofs/prove.sh "$id" > "$copy/prove.log" 2>&1; then
      echo "proved MUTANT $id: survived, proved equivalent (dv/mutants/proofs/row$id.eqy)"
    elif grep -q -x "$id" <(cut -f1 "$waived" 2> /dev/null); then
      echo "waived MUTANT $id: survived, waived ($(grep -P "^$id\t" "$waived" | cut -f2))"
    else
      echo "survived MUTANT $id: SURVIVED $file:$line against $test"
    fi
  else
    echo "killed MUTANT $id: killed by $test"
  fi
}

# rows of enabled units, or the rows given by id, run JOBS at a time, proofs one at a time after them
run() {
  [ -f "$table" ] || { echo "mutants: $table is missing" >&2; return 1; }
  [ -f "$enabled" ] || { echo "mutants: $enabled is missing" >&2; return 1; }
  local jobs=${JOBS:-$(nproc)} rows=$build/rows.tsv results=$build/results.txt
  mkdir -p "$build"
  if [ $# -gt 0 ]; then
    awk -F'\t' -v ids=" $* " 'FNR > 1 && index(ids, " " $1 " ")' "$table" > "$rows"
    [ "$(wc -l < "$rows")" -eq $# ] || { echo "mutants: a row of $* is not in $table" >&2; return 1; }
  else
    awk -F'\t' 'NR == FNR { on[$1] = 1; next } FNR > 1 && on[$2]' "$enabled" "$table" > "$rows"
  fi
  export -f run_row
  export build waived
  # a proof runs eqy on every core, so rows with a proof run after the others
  grep -v -P "^($(ls dv/mutants/proofs/ | sed -n 's/^row\([0-9]*\)\.eqy$/\1/p' | paste -sd'|'))\t" "$rows" \
    | tr '\n' '\0' | xargs -0 -P "$jobs" -I{} bash -c 'IFS=$'"'"'\t'"'"' read -r -a f <<< "$1"; run_row "${f[@]}"' _ {} > "$results"
  grep -P "^($(ls dv/mutants/proofs/ | sed -n 's/^row\([0-9]*\)\.eqy$/\1/p' | paste -sd'|'))\t" "$rows" \
    | while IFS=$'\t' read -r -a f; do run_row "${f[@]}"; done >> "$results"
  sort -k3 -n "$results" | cut -d' ' -f2-
  local killed survived errors proved skipped
  killed=$(grep -c '^killed' "$results")
  survived=$(grep -c '^survived' "$results")
  errors=$(grep -c '^error' "$results")
  proved=$(grep -c '^proved' "$results")
  skipped=$(($(tail -n +2 "$table" | wc -l) - $(wc -l < "$rows")))
  if [ $# -gt 0 ]; then
    echo "mutants: $killed killed, $proved proved equivalent, $survived survived, $errors errors, $skipped not selected"
  else
    echo "mutants: $killed killed, $proved proved equivalent, $survived survived, $errors errors, $skipped not enabled"
  fi
  [ "$(wc -l < "$results")" -eq "$(wc -l < "$rows")" ] && [ "$survived" -eq 0 ] && [ "$errors" -eq 0 ] && [ "$killed" -gt 0 ]
}

# moves each row to the line that now holds its old text: the same line when it still
# does, else the only such line, else the nearest one; a row whose text is gone is reported
relocate() {
  [ -f "$table" ] || { echo "mutants: $table is missing" >&2; return 1; }
  local out=$table.new status=0 id unit kind file line old new test found
  : > "$out"
  while IFS=$'\t' read -r id unit kind file line old new test; do
    if [ "$id" != id ]; then
      found=$(awk -v want="$old" -v at="$line" '
        $0 == want { d = FNR - at; if (d < 0) d = -d; if (best == "" || d < dist) { best = FNR; dist = d } }
        END { print best }' "$file" 2> /dev/null)
      if [ -z "$found" ]; then
        echo "MUTANT $id: old text of $file:$line is gone"
        status=1
      elif [ "$found" != "$line" ]; then
        echo "MUTANT $id: $file line $line moved to $found"
        line=$found
      fi
    fi
    printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$unit" "$kind" "$file" "$line" "$old" "$new" "$test" >> "$out"
  done < "$table"
  mv "$out" "$table"
  return $status
}

case "${1:-}" in
  relocate) relocate ;;
  draw)
    shift
    draw "$@"
    ;;
  draw-files)
    shift
    draw_files "$@"
    ;;
  run)
    shift
    run "$@"
    ;;
  *) echo "usage: $0 draw [UNIT...]|draw-files [FILE[:FIRST-LAST]...]|run [ID...]|relocate" >&2; exit 2 ;;
esac
