#!/usr/bin/env bash
set -euo pipefail

usage() {
  echo "usage: $0 BUILD NETLIST CASE OUT_DIR" >&2
  echo "  runs the top-level case CASE and the reset test on the synthesized netlist" >&2
  echo "  of dtau_top, from an unknown start; run from the repository root" >&2
  exit 2
}

[ $# -eq 4 ] || usage
build=$1
netlist=$2
case_name=$3
out_dir=$4
seed=${SEED:-1}
threads=${GATE_THREADS:-3}
timeout=${GATE_TIMEOUT:-7200}

case "$build" in
  full) defines=() ;;
  min) defines=(-D DTAU_BUILD_MIN) ;;
  reduced) defines=(-D DTAU_BUILD_REDUCED) ;;
  *) echo "unknown build '$build'" >&2; exit 2 ;;
esac

# CELL MODELS
# Functional models of the kit, timing checks and paths off.
platform=${PLATFORM_DIR:-${FLOW_HOME:-/opt/orfs/flow}/platforms/asap7}
model_dir=$platform/verilog/stdcell
models=("$model_dir"/asap7sc7p5t_*_RVT_TT_*.v "$model_dir/empty.v")
case_file=dv/tests/cases/$case_name.py
for file in "${models[@]}" "$netlist" "$case_file" dv/gate/dtau_top.sv dv/gate/dtau_fakeram_model.sv \
  dv/gate/fakeram7_2048x39.sv dv/gate/fakeram7_256x256.sv dv/gate/fakeram7_256x32.sv \
  dv/gate/dtau_gate_reset_tb.sv dv/tb/files.f; do
  if [ ! -f "$file" ]; then
    echo "$file not found" >&2
    exit 2
  fi
done
if ! command -v poppy >/dev/null; then
  echo "poppy not found" >&2
  exit 2
fi

# NETLIST AND FILE LIST
# The stand-in in dv/gate takes the name dtau_top, so the netlist's top is renamed.
mkdir -p "$out_dir"
sed 's/^module dtau_top(/module dtau_top_netlist(/' "$netlist" >"$out_dir/netlist.v"
if ! grep -q '^module dtau_top_netlist(' "$out_dir/netlist.v"; then
  echo "no module dtau_top in $netlist" >&2
  exit 2
fi
{
  echo rtl/dtau_pkg.sv
  echo rtl/dtau_cand_pkg.sv
  printf '%s\n' "${models[@]}"
  echo dv/gate/dtau_fakeram_model.sv
  echo dv/gate/fakeram7_2048x39.sv
  echo dv/gate/fakeram7_256x256.sv
  echo dv/gate/fakeram7_256x32.sv
  echo "$out_dir/netlist.v"
  echo dv/gate/dtau_top.sv
} >"$out_dir/gate.f"

sim() {
  local top=$1 log=$2
  shift 2
  local status=0
  timeout "$timeout" poppy sim -f "$out_dir/gate.f" "$@" --top "$top" -nospecify \
    "${defines[@]}" --seed "$seed" --threads "$threads" >"$log" 2>&1 || status=$?
  if [ $status -eq 0 ] && ! grep -q '^TEST PASSED' "$log"; then
    status=1
  fi
  return $status
}

# RESET FROM AN UNKNOWN START
result=0
start=$(date +%s)
if sim dtau_gate_reset_tb "$out_dir/reset.log" dv/gate/dtau_gate_reset_tb.sv; then
  echo "PASS gate reset ($(($(date +%s) - start)) s)"
else
  echo "FAIL gate reset ($out_dir/reset.log)"
  result=1
fi

# TOP-LEVEL CASE
start=$(date +%s)
case_dir=$out_dir/$case_name
mkdir -p "$case_dir"
if ! python3 dv/model/gen_case.py "$case_file" --build "$build" --seed "$seed" --out "$case_dir" \
  >"$case_dir/gen.log" 2>&1; then
  echo "FAIL gate $case_name: case generation ($case_dir/gen.log)"
  exit 1
fi
if sim dtau_tb "$case_dir/run.log" -D DTAU_GATE -f dv/tb/files.f \
  "+drive=$case_dir/drive.txt" "+expect=$case_dir/expect.txt" "+seed=$seed"; then
  echo "PASS gate $case_name ($(($(date +%s) - start)) s)"
else
  echo "FAIL gate $case_name ($case_dir/run.log)"
  result=1
fi
exit $result
