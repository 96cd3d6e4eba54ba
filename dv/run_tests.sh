#!/usr/bin/env bash
# Runs the tests of the given lists, one result line each
set -u
build=${BUILD:-build}
jobs=${JOBS:-4}
logs="$build/test-logs"
mkdir -p "$logs"
rm -f "$logs"/*.result

default_lists="dv/model/tests.list dv/unit/*/tests.list dv/tb/tests.list"
mapfile -t lists < <(for list in ${LISTS:-$default_lists}; do [ -f "$list" ] && echo "$list"; done)
if [ "${#lists[@]}" -eq 0 ]; then
  echo "no test lists found"
  exit 1
fi

# A list line is a make target, or a target, xfail and the reason. An expected failure is reported
# but does not fail the run, and a listed test that cannot run counts as failed.
entries=()
for list in "${lists[@]}"; do
  while IFS= read -r line; do
    line=${line%%#*}
    [ -z "${line// /}" ] && continue
    entries+=("$line")
  done < "$list"
done
if [ "${#entries[@]}" -eq 0 ]; then
  echo "no tests listed"
  exit 1
fi

run_one() {
  local line=$1 target kind reason status
  target=$(awk '{print $1}' <<<"$line")
  kind=$(awk '{print $2}' <<<"$line")
  reason=$(cut -d' ' -f3- <<<"$line")
  if timeout 1800 make -s "$target" >"$logs/$target.log" 2>&1; then
    status=pass
  else
    status=fail
  fi
  if [ "$kind" = xfail ]; then
    if [ "$status" = pass ]; then status=xpass; else status=xfail; fi
  fi
  echo "$status $target ${reason:-}" >"$logs/$target.result"
}
export -f run_one
export logs

printf '%s\n' "${entries[@]}" | xargs -P "$jobs" -I{} bash -c 'run_one "$@"' _ {}

pass=0 fail=0 xfail=0 xpass=0
for line in "${entries[@]}"; do
  target=$(awk '{print $1}' <<<"$line")
  if [ ! -f "$logs/$target.result" ]; then
    echo "FAIL  $target (no result)"
    fail=$((fail + 1))
    continue
  fi
  read -r status rest <"$logs/$target.result"
  case $status in
    pass) echo "PASS  $target"; pass=$((pass + 1)) ;;
    xfail) echo "XFAIL $target (known issue: ${rest#* })"; xfail=$((xfail + 1)) ;;
    xpass) echo "XPASS $target (listed as a known issue but passed)"; xpass=$((xpass + 1)) ;;
    *) echo "FAIL  $target (log: $logs/$target.log)"; tail -20 "$logs/$target.log"; fail=$((fail + 1)) ;;
  esac
done
echo "tests: $pass passed, $fail failed, $xfail expected failures, $xpass unexpected passes"
[ "$fail" -eq 0 ] && [ "$pass" -gt 0 ]
