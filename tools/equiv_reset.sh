#!/usr/bin/env bash
set -euo pipefail

usage() {
  echo "usage: $0 TOP BUILD GOLD_LIST GATE_LIST OUT_DIR" >&2
  echo "  proves GATE_LIST equivalent to GOLD_LIST at the ports of TOP from a reset" >&2
  echo "  exit 0 equivalent, 1 not equivalent, 2 or more no answer" >&2
  echo "  environment: EQUIV_THREADS=N EQUIV_WALL=SECONDS" >&2
  exit 2
}

[ $# -eq 5 ] || usage
top=$1
build=$2
gold_list=$3
gate_list=$4
out_dir=$5
threads=${EQUIV_THREADS:-2}
wall=${EQUIV_WALL:-900}

case "$build" in
  full) defines=() ;;
  min) defines=(-D DTAU_BUILD_MIN) ;;
  reduced) defines=(-D DTAU_BUILD_REDUCED) ;;
  *) echo "unknown build '$build'" >&2; exit 2 ;;
esac

source "$(dirname "$0")/asap7_cells.sh"
for file in "${libs[@]}" "$gold_list" "$gate_list"; do
  if [ ! -f "$file" ]; then
    echo "$file not found" >&2
    exit 2
  fi
done
gold_list=$(realpath "$gold_list")
gate_list=$(realpath "$gate_list")
for tool in gatesyn eqcheck; do
  if ! command -v $tool >/dev/null; then
    echo "$tool not found" >&2
    exit 2
  fi
done

# eqcheck refuses inputs in its working folder, so they go one folder below.
rm -rf "$out_dir"
mkdir -p "$out_dir/in"
cd "$out_dir"
lib_flags=()
for lib in "${libs[@]}"; do
  lib_flags+=(--lib "$lib")
done

# REFERENCE AND CANDIDATE
# The golden RTL is read as word-level cells. eqcheck refuses word-level
# cells in the candidate, so the mutant is synthesized.
status=0
gatesyn --run-record ref.run.json ref --top "$top" --ignore-assertions "${defines[@]}" \
  -o in/gold.v --findings gold.findings -f "$gold_list" >ref.log 2>&1 || status=$?
if [ $status -ne 0 ]; then
  echo "reference of $top: exit $status ($out_dir/ref.log)"
  exit 2
fi
gatesyn --run-record synth.run.json --top "$top" "${lib_flags[@]}" --ignore-assertions \
  --reset rst_ni --same-polarity --threads "$threads" "${defines[@]}" \
  -o in/gate.v -f "$gate_list" >synth.log 2>&1 || status=$?
if [ $status -ne 0 ]; then
  echo "synthesis of the mutant $top: exit $status ($out_dir/synth.log)"
  exit 2
fi

# CHECK FROM RESET
quoted_libs=$(printf "'%s', " "${libs[@]}")
cat >job.yaml <<JOB
input_paths:
  - ['in/gold.v', 'in/gold.v.boxes']
  - ['in/gate.v']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${quoted_libs%, }]
coarse_cells: true
golden_x: free
registers: free
mode: reset
clock: ['clk_i']
reset: {rst_ni: 0}
reset_cycles: 1
report_json: report.json
log_file: check.log
threads: $threads
budget_wall_s: $wall
JOB
eqcheck --config job.yaml >check.out 2>&1 || status=$?
verdict=$(grep -o 'Verdict: .*' check.out | tail -1 || true)
echo "$top from reset: exit $status, ${verdict:-no verdict} ($out_dir/check.out)"
exit $status
