#!/usr/bin/env bash
# Verilator runs of test targets: run.sh plain|cov [TARGET...]
set -u
kind=${1:?kind plain or cov}
shift
cov_build=${COV_BUILD:?}
jobs=${COV_JOBS:-8}
make_cmd=${MAKE:-make}
cov_abs=$(realpath -m "$cov_build")
runs="$cov_build/$kind/runs"
logs="$runs/logs"
mkdir -p "$logs"
rm -f "$logs"/*.result

# without targets, every listed test that is not an expected failure
targets=("$@")
if [ "${#targets[@]}" -eq 0 ]; then
  for list in dv/tb/tests.list $(find dv/unit -name tests.list | sort); do
    while IFS= read -r line; do
      line=${line%%#*}
      [ -z "${line// /}" ] && continue
      target=$(awk '{print $1}' <<<"$line")
      if [ "$(awk '{print $2}' <<<"$line")" = xfail ]; then
        echo "SKIP  $target (expected to fail in the simulator)"
        continue
      fi
      if [ "$target" = test-top-selftest ] && [ "$kind" = cov ]; then
        echo "SKIP  $target (runs a loopback in place of the RTL)"
        continue
      fi
      targets+=("$target")
    done <"$list"
  done
fi
if [ "${#targets[@]}" -eq 0 ]; then
  echo "no tests to run"
  exit 1
fi

# testbench binaries, from the commands that each target would run
binaries=()
for target in "${targets[@]}"; do
  commands=$($make_cmd -n -s --no-print-directory "$target" COV_KIND="$kind" BUILD="$runs" \
    COV_BUILD="$cov_build" TB_DEPS= 2>&1) || { echo "$target: $commands"; exit 1; }
  found=$(grep -o "$cov_abs/$kind/[^ ]*/V[A-Za-z0-9_]*" <<<"$commands" | sort -u)
  if [ -z "$found" ]; then
    echo "$target runs no Verilator testbench"
    exit 1
  fi
  while read -r binary; do binaries+=("$cov_build/${binary#"$cov_abs"/}"); done <<<"$found"
done
mapfile -t binaries < <(printf '%s\n' "${binaries[@]}" | sort -u)

start=$(date +%s)
if ! $make_cmd -s --no-print-directory -j "$jobs" "${binaries[@]}"; then
  echo "Verilator build failed"
  exit 1
fi
echo "built ${#binaries[@]} testbenches in $(($(date +%s) - start)) s"

run_one() {
  local target=$1 status
  if timeout 1800 $make_cmd -s --no-print-directory "$target" COV_KIND="$kind" BUILD="$runs" \
    COV_BUILD="$cov_build" TB_DEPS= >"$logs/$target.log" 2>&1; then
    status=pass
  else
    status=fail
  fi
  echo "$status" >"$logs/$target.result"
}
export -f run_one
export kind runs cov_build logs make_cmd

start=$(date +%s)
printf '%s\n' "${targets[@]}" | xargs -P "$jobs" -I{} bash -c 'run_one "$@"' _ {}

pass=0 fail=0
for target in "${targets[@]}"; do
  if [ ! -f "$logs/$target.result" ]; then
    echo "FAIL  $target (no result)"
    fail=$((fail + 1))
  elif [ "$(cat "$logs/$target.result")" = pass ]; then
    echo "PASS  $target"
    pass=$((pass + 1))
  else
    echo "FAIL  $target (log: $logs/$target.log)"
    tail -8 "$logs/$target.log"
    fail=$((fail + 1))
  fi
done
echo "Verilator $kind: $pass passed, $fail failed in $(($(date +%s) - start)) s"
[ "$fail" -eq 0 ] && [ "$pass" -gt 0 ]
