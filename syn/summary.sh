#!/usr/bin/env bash
# Table of synthesis results: summary.sh BUILD_DIR TOP UNIT..
set -euo pipefail

build=$1
top=$2
shift 2

field() {
  awk -v key="$2" '$1 == key { $1 = ""; print substr($0, 2) }' "$1"
}

results=()
for unit in "$@"; do
  results+=("$build/unit/$unit/result.txt")
done
results+=("$build/$top/result.txt")

echo "Synthesis at the slow corner, written $(date -u '+%Y-%m-%d %H:%M') UTC"
echo "Slacks in ps against the 2500 ps clock. 'worst' and 'internal' are timed with an ideal clock,"
echo "'estimate' adds the clock tree, port buffers and placed wires."
echo
printf '%-18s %7s %10s %9s %9s %9s  %s\n' top cells area_um2 worst internal estimate 'worst path'
for result in "${results[@]}"; do
  name=$(basename "$(dirname "$result")")
  if [[ -s $result ]]; then
    printf '%-18s %7s %10s %9s %9s %9s  %s\n' "$name" "$(field "$result" cells)" \
      "$(field "$result" area_um2)" "$(field "$result" worst_slack_ps)" \
      "$(field "$result" internal_slack_ps)" "$(field "$result" estimate_slack_ps)" \
      "$(field "$result" worst_path)"
  else
    printf '%-18s %s\n' "$name" 'no result, see its synth.log'
  fi
done

echo
echo "Misses, worst path of each group"
for result in "${results[@]}"; do
  [[ -s $result ]] || continue
  name=$(basename "$(dirname "$result")")
  for group in internal input output estimate; do
    slack=$(field "$result" "${group}_slack_ps")
    if [[ $slack == -* ]]; then
      printf '%-18s %-9s %9s  %s\n' "$name" "$group" "$slack" "$(field "$result" "${group}_path")"
    fi
  done
done

if [[ -s $build/$top/violations_by_instance.txt ]]; then
  echo
  echo "Failing endpoints of $top by instance (count, worst slack, path)"
  cat "$build/$top/violations_by_instance.txt"
fi
