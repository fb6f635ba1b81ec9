#!/usr/bin/env bash
# Proves a routed netlist equal to its RTL.
# Usage: equiv.sh TOP NETLIST STAGES DIR FILE_LIST MACRO_MODEL_LIST CELL_LIB "MACROS" THREADS [RESET]
# The macros are read from their simulation models and kept as boxes, compared at their pins.
# With RESET (an active-low reset port) both designs start from reset, and registers without a
# reset start alike where they pair. Exit 0 only on a proof.
set -euo pipefail

top=$1
netlist=$2
stages=$3
dir=$4
file_list=$5
model_list=$6
cell_lib=$7
macros=($8)
threads=$9
reset=${10:-}

for input in "$netlist" "$stages" "$file_list" "$model_list" "$cell_lib"; do
  if [[ ! -e $input ]]; then
    echo "equiv.sh: missing $input" >&2
    exit 5
  fi
done

# eqcheck refuses links and inputs in its own folder, so they are copied one folder below.
rm -rf "$dir"
mkdir -p "$dir/in"
cp "$netlist" "$dir/in/net.v"
cp -r "$stages" "$dir/in/stages"

# reference from the RTL
box_options=()
for macro in "${macros[@]}"; do
  box_options+=(--blackbox "$macro")
done
gatesyn ref --top "$top" --lib "$cell_lib" "${box_options[@]}" -o "$dir/in/ref.v" \
  --findings "$dir/in/ref.found" -f "$file_list" -f "$model_list" > "$dir/ref.log" 2>&1

# An x of the reference must not be filled in with a value that helps the netlist.
if [[ -n $reset ]]; then
  strictness="mode: reset
reset: {$reset: 0}
reset_cycles: 2
unset_registers: coupled"
else
  strictness="mode: replace"
fi
cat > "$dir/job.yaml" << JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: ['$(realpath "$cell_lib")']
$strictness
golden_x: free
coarse_cells: true
clock: ['clk_i']
hints: ['in/stages']
threads: $threads
budget_wall_s: 3600
report_json: 'report.json'
log_file: 'eqcheck.log'
JOB

cd "$dir"
status=0
eqcheck --config job.yaml > run.log 2>&1 || status=$?
grep -h "Verdict" run.log || true
exit $status
