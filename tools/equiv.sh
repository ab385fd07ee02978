#!/usr/bin/env bash
# Proves a netlist of tools/synth.tcl equal to its RTL with eqcheck (settings from tools.mk)
set -euo pipefail

cd "$KL_ROOT"
top=$KL_EQ_TOP
dir=$(realpath "$KL_EQ_DIR")
netlist=$dir/$top.v
if [[ ! -f $netlist || ! -d $dir/stages ]]; then
  echo "equivalence: no netlist of $top in $dir, synthesize it first" >&2
  exit 1
fi

args=()
for source in $KL_EQ_SOURCES; do
  if [[ $source == *.f ]]; then
    args+=(-f "$source")
  else
    args+=("$source")
  fi
done
for define in ${KL_EQ_DEFINES:-}; do
  args+=(-D "$define")
done
libs=()
for lib in $KL_EQ_LIBS; do
  libs+=(--lib "$lib")
done

# eqcheck refuses inputs in its working folder, so they go one folder below it
rm -rf "$dir/eq"
mkdir -p "$dir/eq"
gatesyn ref --top "$top" "${libs[@]}" "${args[@]}" -o "$dir/eq/ref.v" --findings "$dir/eq/ref.findings"
cp "$netlist" "$dir/eq/net.v"

# Under golden_x: free the netlist has to agree with every value an x of the reference can
# take. An x that reaches an output, such as a read past the end of an array, can leave the
# check without an answer, so we list the x findings in the log before the run.
if grep -q '^x ' "$dir/eq/ref.findings"; then
  echo "equivalence: the reference of $top has x at:" >&2
  grep -E '^(x|warning) ' "$dir/eq/ref.findings" | sed 's/^/  /' >&2
fi
touch "$dir/eq/ref.v.boxes"

lib_list=$(printf "'%s', " $KL_EQ_LIBS)
cat > "$dir/eq.yaml" <<JOB
input_paths:
  - ['eq/ref.v', 'eq/ref.v.boxes']
  - ['eq/net.v', 'eq/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${lib_list%, }]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk']
hints: ['stages']
budget_wall_s: 1800
report_json: 'eq/report.json'
log_file: 'eq/eqcheck.log'
JOB

cd "$dir"
eqcheck --config eq.yaml
