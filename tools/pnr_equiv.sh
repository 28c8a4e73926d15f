#!/usr/bin/env bash
# =============================================================================
# pnr_equiv.sh  Equivalence of a routed unit with eqcheck
# =============================================================================

# Arguments: unit folder, unit name, then Liberty files. The exit code of
# eqcheck is written to equivalence.status, and only 0 is a pass.
set -uo pipefail
folder=$(realpath "$1")
unit=$2
shift 2
libraries=("$@")

work=$folder/equiv
status=$folder/equivalence.status
note=$folder/equivalence.note
netlist=$folder/results/asap7/$unit/base/6_final.v
rm -rf "$work" "$status" "$note"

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

# Unknown values
# Where the reference holds an x (a read past the end of an array, an undriven
# net), the RTL leaves that value free, so the netlist may take any value
# there. Elsewhere the netlist has to agree whatever an x holds.
golden_x=free
if grep -q -E '^(x|undriven|full_case|parallel_case) ' "$folder/synth/eq/ref.findings"; then
  golden_x=dont_care
  grep -E '^(x|undriven|full_case|parallel_case) ' "$folder/synth/eq/ref.findings" \
    | sed 's/^/x of the RTL taken as any value: /' > "$note"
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
golden_x: $golden_x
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
exit "$code"
