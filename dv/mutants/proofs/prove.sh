#!/usr/bin/env bash
# proves one surviving mutant equivalent to the original with eqy
set -u
cd "$(dirname "$0")/../../.."
root=$(pwd)
row=${1:?usage: dv/mutants/proofs/prove.sh ROW}
config=$root/dv/mutants/proofs/row$row.eqy
[ -f "$config" ] || { echo "prove: no proof for row $row" >&2; exit 2; }
command -v eqy > /dev/null || { echo "prove: eqy is missing" >&2; exit 2; }

IFS=$'\t' read -r _ _ _ file line old new _ < <(grep -P "^$row\t" dv/mutants/table.tsv)
[ -n "${file:-}" ] || { echo "prove: row $row is not in the table" >&2; exit 2; }
if [ "$(sed -n "${line}p" "$file")" != "$old" ]; then
  echo "prove: $file:$line no longer holds the text of row $row" >&2
  exit 2
fi

build=${BUILD:-build}
mkdir -p "$build"
out=$(cd "$build" && pwd)/mutproof/row$row
rm -rf "$out"
mkdir -p "$out/gate/$(dirname "$file")"
ln -s "$root" "$out/gold"
NEW="$new" awk -v n="$line" 'FNR == n { print ENVIRON["NEW"]; next } { print }' \
  "$file" > "$out/gate/$file"

# gold/ is the repository and gate/ holds the mutated file, both read relative to $out
cd "$out"
timeout 170 eqy -j "$(nproc)" -f "$config" -d eqy > eqy.log 2>&1
status=$?
tail -n 3 eqy.log
if [ "$status" -ne 0 ] || [ ! -f eqy/PASS ]; then
  echo "prove: row $row NOT proved (exit $status, log $out/eqy.log)"
  exit 1
fi
echo "prove: row $row proved equivalent"
