#!/usr/bin/env bash
# =============================================================================
# pnr_equiv.sh  Equivalence of a routed unit with eqcheck
# =============================================================================

# Arguments: unit folder, unit name, then Liberty files. The exit code of
# eqcheck is written to equivalence.status, and only 0 is a pass. The open
# values that synthesis found in the reference are written to
# equivalence.findings, and any one of them fails the unit.
set -uo pipefail
folder=$(realpath "$1")
unit=$2
shift 2
libraries=("$@")

work=$folder/equiv
status=$folder/equivalence.status
findings=$folder/equivalence.findings
netlist=$folder/results/asap7/$unit/base/6_final.v
rm -rf "$work" "$status" "$findings"

# Inputs
# eqcheck refuses inputs in its working folder and paths through links, so
# the inputs are copied one folder below a real working folder.
mkdir -p "$work/in"
for file in "$folder/synth/eq/ref.v" "$folder/synth/eq/ref.v.boxes" "$netlist"; do
  if [ ! -f "$file" ]; then
    echo "equivalence: $file is missing"
    echo "missing $file" > "$status"
    exit 1
  fi
done
cp "$folder/synth/eq/ref.v" "$folder/synth/eq/ref.v.boxes" "$work/in/"
cp "$netlist" "$work/in/net.v"
cp -r "$folder/synth/eq/stages" "$work/in/stages"

# Open values
# An x of the reference (a read past the end of an array, an undriven net, a
# case left incomplete) leaves the netlist free there. The proof runs with
# golden_x free, so it never takes an x as the value that suits the netlist,
# and the findings fail the unit on their own.
if [ ! -f "$folder/synth/eq/ref.findings" ]; then
  echo "equivalence: $folder/synth/eq/ref.findings is missing"
  echo "missing $folder/synth/eq/ref.findings" > "$status"
  exit 1
fi
grep -E '^(x|undriven|full_case|parallel_case) ' "$folder/synth/eq/ref.findings" > "$findings"
open_values=$(wc -l < "$findings")
if [ "$open_values" -gt 0 ]; then
  echo "equivalence: $open_values open values in the reference of $unit"
  sed 's/^/  /' "$findings"
fi

# Job
list=$(printf "'%s', " "${libraries[@]}")
cat > "$work/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$unit'
verilog_design2_top: '$unit'
liberty_files: [${list%, }]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk']
hints: ['in/stages']
budget_wall_s: ${EQUIV_WALL_S:-1800}
threads: ${EQUIV_THREADS:-2}
report_json: 'report.json'
log_file: 'eqcheck.log'
JOB

# Proof
cd "$work"
eqcheck --config job.yaml > run.log 2>&1
code=$?
echo "$code" > "$status"
grep -m1 "Verdict:" run.log | sed 's/^.*\] //'
if [ "$code" -eq 0 ] && [ "$open_values" -gt 0 ]; then
  exit 1
fi
exit "$code"
