#!/usr/bin/env bash
set -euo pipefail

usage() {
  echo "usage: $0 TOP BUILD NETLIST STAGES_DIR OUT_DIR" >&2
  echo "  proves NETLIST (synthesized or routed) equal to the RTL of TOP in BUILD;" >&2
  echo "  STAGES_DIR is the stages folder of the synthesis run; run from the repository root" >&2
  echo "  environment: EQUIV_MODE=replace|reset EQUIV_WALL_S=N EQUIV_THREADS=N EQUIV_FILE_LIST=FILE" >&2
  echo "               EQUIV_UNSET_FREE=0|1 (reset mode: registers without reset may start as serves)" >&2
  echo "               EQUIV_X_ANY=0|1 (an x of the RTL may be any value that serves)" >&2
  exit 2
}

[ $# -eq 5 ] || usage
top=$1
build=$2
netlist=$3
stages=$4
out_dir=$5
file_list=${EQUIV_FILE_LIST:-rtl/dtau.f}
wall=${EQUIV_WALL_S:-1800}
threads=${EQUIV_THREADS:-4}
mode=${EQUIV_MODE:-replace}

case "$mode" in
  replace) mode_keys="mode: replace" ;;
  reset) mode_keys=$'mode: reset\nreset: {rst_ni: 0}\nreset_cycles: 3' ;;
  *) echo "EQUIV_MODE must be replace or reset" >&2; exit 2 ;;
esac

# Registers that the reset leaves unset power up fixed unless this is set,
# and then they may take whatever value serves once the reset ends.
case "${EQUIV_UNSET_FREE:-0}" in
  0) ;;
  1)
    if [ "$mode" != reset ]; then
      echo "EQUIV_UNSET_FREE needs EQUIV_MODE=reset" >&2
      exit 2
    fi
    mode_keys+=$'\nunset_registers: chosen_after_reset'
    ;;
  *) echo "EQUIV_UNSET_FREE must be 0 or 1" >&2; exit 2 ;;
esac

# An x of the reference, such as a read past the end of an array, is a free
# value unless this is set, and then it may be whatever value serves.
case "${EQUIV_X_ANY:-0}" in
  0) golden_x=free ;;
  1) golden_x=dont_care ;;
  *) echo "EQUIV_X_ANY must be 0 or 1" >&2; exit 2 ;;
esac

case "$build" in
  full) defines=(-D DTAU_RAM_MACROS) ;;
  min) defines=(-D DTAU_RAM_MACROS -D DTAU_BUILD_MIN) ;;
  reduced) defines=(-D DTAU_RAM_MACROS -D DTAU_BUILD_REDUCED) ;;
  *) echo "unknown build '$build'" >&2; exit 2 ;;
esac

# PDK FILES
# The slow corner serves, as only the functions of the cells are read.
source "$(dirname "$0")/asap7_cells.sh"
libs+=(
  "$lib_dir/fakeram7_2048x39.lib"
  "$lib_dir/fakeram7_256x256.lib"
  "$lib_dir/fakeram7_256x32.lib"
)
for file in "${libs[@]}" "$file_list" "$netlist"; do
  if [ ! -f "$file" ]; then
    echo "$file not found" >&2
    exit 2
  fi
done
if [ ! -d "$stages" ]; then
  echo "$stages not found" >&2
  exit 2
fi
for tool in gatesyn eqcheck; do
  if ! command -v "$tool" >/dev/null; then
    echo "$tool not found" >&2
    exit 2
  fi
done

# INPUTS
# The checker refuses inputs in its working folder and paths through links,
# so the inputs are copied one folder below a real path.
root=$(pwd -P)
mkdir -p "$out_dir"
out_dir=$(cd "$out_dir" && pwd -P)
rm -rf "$out_dir/in"
mkdir -p "$out_dir/in"
cp "$netlist" "$out_dir/in/net.v"
cp -r "$stages" "$out_dir/in/stages"

lib_args=()
for lib in "${libs[@]}"; do
  lib_args+=(--lib "$lib")
done
status=0
gatesyn ref --top "$top" "${lib_args[@]}" --ignore-assertions --threads "$threads" \
  --findings "$out_dir/in/findings.txt" -o "$out_dir/in/ref.v" \
  "${defines[@]}" -f "$root/$file_list" >"$out_dir/ref.log" 2>&1 || status=$?
if [ $status -ne 0 ]; then
  echo "equiv $top: reference failed, exit $status ($out_dir/ref.log)" >&2
  exit 2
fi

# JOB
# The pulse rule on clears finds no partner in the reference for the last
# flop of the reset synchronizer, even on a netlist of that block alone. It
# is replaced by controls: plain, which requires every clock to pass buffers
# alone and every clear to come from one input or a synchronizer.
lib_list=$(printf "'%s', " "${libs[@]}")
cat >"$out_dir/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${lib_list%, }]
$mode_keys
golden_x: $golden_x
coarse_cells: true
clock: ['clk_i']
control_rule: off
controls: plain
hints: ['in/stages']
threads: $threads
budget_wall_s: $wall
report_json: 'report.json'
log_file: 'eqcheck.log'
JOB

# PROOF
# Only exit 0 is a proof. 1 is a difference, 2 no answer and 3 to 5 a
# refused input or a tool that could not run.
start=$(date +%s)
status=0
(cd "$out_dir" && eqcheck --config job.yaml >run.log 2>&1) || status=$?
seconds=$(($(date +%s) - start))
tail -5 "$out_dir/run.log"
case $status in
  0) echo "equiv $top ($build, mode $mode): equivalent after ${seconds} s ($out_dir)" ;;
  1) echo "equiv $top ($build): NOT equivalent ($out_dir)" ;;
  *) echo "equiv $top ($build): no proof, exit $status after ${seconds} s ($out_dir)" ;;
esac
exit $status
