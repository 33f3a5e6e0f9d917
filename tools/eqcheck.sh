#!/usr/bin/env bash
# usage: tools/eqcheck.sh FILE_LIST SYNTH_DIR TOP WORK_DIR [NETLIST [NAME=VALUE..]]
# Proves the netlist (by default SYNTH_DIR/TOP.v) equal to the RTL of TOP, with the macros as black boxes
# compared at their pins. SYNTH_DIR holds the stages and the library list of the synthesis run.
# Only exit 0 of eqcheck passes; no answer (2), a time-out or a missing verdict fails.
set -euo pipefail

file_list=$1
synth_dir=$(realpath "$2")
top=$3
work=$4
netlist=${5:-$synth_dir/$top.v}
shift 5 2> /dev/null || shift $#
parameters=("$@")
threads=${EQ_THREADS:-4}
label="$top${parameters[*]:+ ${parameters[*]}}"
budget=${EQ_BUDGET_S:-3000}

for needed in "$netlist" "$synth_dir/stages" "$synth_dir/libraries.txt"; do
  if [ ! -e "$needed" ]; then
    echo "FAIL $label: $needed is missing" >&2
    exit 1
  fi
done

# eqcheck refuses inputs in its working folder and paths through links: copy them one folder below
rm -rf "$work"
mkdir -p "$work/in"
work=$(realpath "$work")
cp "$(realpath "$netlist")" "$work/in/net.v"
cp -r "$(realpath "$synth_dir/stages")" "$work/in/stages"
mapfile -t libraries < "$synth_dir/libraries.txt"

lib_options=()
for library in "${libraries[@]}"; do
  lib_options+=(--lib "$library")
done
param_options=()
for parameter in "${parameters[@]}"; do
  param_options+=(-G "$parameter")
done

# the reference: the RTL as read, one flat module of word-level cells, macros as boxes
gatesyn ref --top "$top" "${lib_options[@]}" "${param_options[@]}" -D BK_ASAP7_MACROS --threads "$threads" \
  -f "$file_list" -o "$work/in/ref.v" --findings "$work/in/findings.txt" > "$work/ref.log" 2>&1 || {
  tail -n 20 "$work/ref.log" >&2
  echo "FAIL $label: the reference was not written" >&2
  exit 1
}

library_list=$(printf "'%s', " "${libraries[@]}")
cat > "$work/job.yaml" << EOF
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${library_list%, }]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk']
hints: ['in/stages']
report_json: 'report.json'
log_file: 'eqcheck.log'
threads: $threads
budget_wall_s: $budget
EOF

started=$(date +%s)
status=0
(cd "$work" && eqcheck --config job.yaml > run.log 2>&1) || status=$?
elapsed=$(($(date +%s) - started))

if [ "$status" -eq 0 ] && grep -q 'Verdict: EQUIVALENT' "$work/eqcheck.log"; then
  echo "PASS $label: equivalent, ${elapsed} s"
  exit 0
fi
case $status in
  1) reason="not equivalent" ;;
  2) reason="no answer" ;;
  0) reason="exit 0 without a verdict of equivalence" ;;
  *) reason="refused or could not run (exit $status)" ;;
esac
tail -n 20 "$work/run.log" >&2
echo "FAIL $label: $reason, ${elapsed} s ($work/eqcheck.log)" >&2
exit 1
