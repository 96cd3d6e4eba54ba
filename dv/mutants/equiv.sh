#!/usr/bin/env bash
# Netlist comparison of a mutated module with the original
set -u

# usage: equiv.sh ORIGINAL_ROOT MUTANT_ROOT FILE
original=$1
mutant=$2
file=$3
module=$(basename "$file" .sv)
for tool in yosys cmp; do
  command -v "$tool" >/dev/null || { echo "missing tool: $tool"; exit 1; }
done

# the RAM wrappers stay black boxes unless they are the mutated module
boxes=$(printf '%s\n' af_ram_sp af_ram_1r1w | grep -vx "$module" | tr '\n' ' ')

netlist() {
  local root=$1 out=$2
  (cd "$root" && yosys -q -l "$out.log" -p "
    read_slang --ignore-assertions --top $module -f rtl/af_t2t_top.f
    hierarchy -top $module
    ${boxes:+blackbox $boxes}
    hierarchy -top $module
    proc
    flatten
    opt_clean
    memory
    opt -full
    opt_clean -purge
    rename -enumerate
    write_verilog -noattr $out") >/dev/null 2>&1
}

work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT
netlist "$original" "$work/original.v" || { echo "elaboration of the original failed"; exit 1; }
netlist "$mutant" "$work/mutant.v" || { echo "elaboration of the mutant failed"; exit 1; }
if cmp -s "$work/original.v" "$work/mutant.v"; then
  echo "equivalent: $module elaborates to the same netlist"
  exit 0
fi
echo "not proven: $module netlists differ"
exit 1
