#!/usr/bin/env bash
# Mutants of one unit, each against its test
set -u

# A copy that does not build, or a run stopped by the wall clock rather than the cycle watchdog,
# is an error and never a kill.
unit=$1
root=$(cd "$(dirname "$0")/../.." && pwd)
table="$root/dv/mutants/mutants.tsv"
waivers="$root/dv/mutants/waivers.tsv"
build=${BUILD:-build}
case $build in
  /*) ;;
  *) build="$root/$build" ;;
esac
work="$build/mutants/$unit"
rm -rf "$work"
mkdir -p "$work"

rows=$(awk -F'\t' -v unit="$unit" 'NR > 1 && $2 == unit' "$table")
if [ -z "$rows" ]; then
  echo "no mutants for $unit"
  exit 1
fi

survivors=0 errors=0 killed=0 equivalent=0
while IFS=$'\t' read -r id _ file line klass old new test; do
  copy="$work/m$id"
  mkdir -p "$copy"
  (cd "$root" && git ls-files -z | tar cf - --null -T -) | (cd "$copy" && tar xf -)
  actual=$(sed -n "${line}p" "$copy/$file" | sed 's/^[[:space:]]*//;s/[[:space:]]*$//')
  if [ "$actual" != "$old" ]; then
    # edits elsewhere in the file move lines, so take the drawn text where it now stands, the
    # nearest occurrence to the drawn line
    moved=$(awk -v old="$old" -v drawn="$line" '
      {text = $0; gsub(/^[ \t]+|[ \t]+$/, "", text)}
      text == old {distance = NR - drawn; if (distance < 0) distance = -distance;
                   if (best == "" || distance < best) {best = distance; found = NR}}
      END {if (found != "") print found}' "$copy/$file")
    if [ -z "$moved" ]; then
      echo "ERROR    m$id $file:$line no longer holds the drawn text"
      errors=$((errors + 1))
      continue
    fi
    line=$moved
  fi
  python3 - "$copy/$file" "$line" "$old" "$new" <<'PY'
import sys
path, line, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split("\n")
lines[line - 1] = lines[line - 1].replace(old, new, 1)
open(path, "w").write("\n".join(lines))
PY
  log="$copy/run.log"
  # a row whose test is "equivalence" is a fault that no test can see, proved so here
  if [ "$test" = equivalence ]; then
    if bash "$root/dv/mutants/equiv.sh" "$root" "$copy" "$file" >"$log" 2>&1; then
      echo "EQUIVAL  m$id $klass $file:$line: $(tail -n 1 "$log")"
      equivalent=$((equivalent + 1))
    else
      echo "SURVIVED m$id $klass $file:$line: $(tail -n 1 "$log")"
      survivors=$((survivors + 1))
    fi
    continue
  fi
  if ! (cd "$copy" && make -n "$test" BUILD="$copy/build" && slang -q --top af_t2t_top -f rtl/af_t2t_top.f) \
    >"$copy/build.log" 2>&1; then
    echo "ERROR    m$id does not build: $file:$line"
    errors=$((errors + 1))
    continue
  fi
  (cd "$copy" && timeout 900 make -s "$test" BUILD="$copy/build") >"$log" 2>&1
  status=$?
  if [ "$status" -eq 124 ]; then
    echo "ERROR    m$id timed out on the wall clock: $file:$line"
    errors=$((errors + 1))
  elif [ "$status" -eq 0 ]; then
    if grep -q -P "^$id\t" "$waivers" 2>/dev/null; then
      echo "WAIVED   m$id $klass $file:$line"
    else
      echo "SURVIVED m$id $klass $file:$line: $old -> $new"
      survivors=$((survivors + 1))
    fi
  else
    echo "KILLED   m$id $klass $file:$line by $test"
    killed=$((killed + 1))
  fi
done <<<"$rows"

echo "mutants $unit: $killed killed, $equivalent proved equivalent, $survivors survived, $errors errors"
[ "$survivors" -eq 0 ] && [ "$errors" -eq 0 ]
