#!/usr/bin/env bash
# Proves a surviving mutant equivalent to the design with the Yosys equivalence passes.
# Usage: equiv.sh ID TOP FILE... (the unit's sources in dependency order, the mutated file among them)
set -eu
id=$1 top=$2
shift 2
root=$(cd "$(dirname "$0")/../.." && pwd)
table="$root/dv/mutants/mutants.tsv"
work="$root/${BUILD:-build}/mutants/equiv-m$id"
rm -rf "$work"
mkdir -p "$work/gate"

row=$(awk -F'\t' -v id="$id" 'NR > 1 && $1 == id' "$table")
[ -n "$row" ] || { echo "no mutant $id"; exit 1; }
IFS=$'\t' read -r _ _ file line _ old new _ <<<"$row"

gate_files=()
for source in "$@"; do
  if [ "$source" = "$file" ]; then
    cp "$root/$source" "$work/gate/"
    python3 - "$work/gate/$(basename "$source")" "$line" "$old" "$new" <<'PY'
import sys
path, line, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split("\n")
hits = [index for index, text in enumerate(lines) if text.strip() == old]
if lines[line - 1].strip() == old:
    hits = [line - 1]
if len(hits) != 1:
    sys.exit("drawn text not found exactly once")
lines[hits[0]] = lines[hits[0]].replace(old, new, 1)
open(path, "w").write("\n".join(lines))
PY
    gate_files+=("$work/gate/$(basename "$source")")
  else
    gate_files+=("$root/$source")
  fi
done
gold_files=()
for source in "$@"; do gold_files+=("$root/$source"); done

# assertions are left out, so logic that only feeds them drops away
cat >"$work/equiv.ys" <<YS
read_slang --ignore-assertions --top $top ${gold_files[*]}
prep -flatten -top $top
memory_map
async2sync
opt -full
rename $top gold
design -stash gold
read_slang --ignore-assertions --top $top ${gate_files[*]}
prep -flatten -top $top
memory_map
async2sync
opt -full
rename $top gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple -seq 5
equiv_induct -seq 5
equiv_status -assert
YS
if yosys -q -l "$work/equiv.log" "$work/equiv.ys" >/dev/null 2>&1; then
  echo "EQUIVALENT m$id ($file:$line)"
else
  grep -E "unproven|ERROR" "$work/equiv.log" | head -5
  echo "NOT PROVEN m$id"
  exit 1
fi
