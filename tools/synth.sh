#!/usr/bin/env bash
set -euo pipefail

usage() {
  echo "usage: $0 TOP BUILD OUT_DIR" >&2
  echo "  BUILD is full, min or reduced; run from the repository root" >&2
  echo "  environment: SYNTH_RAMS=macro|box|flops SYNTH_EFFORT=0..4 SYNTH_PATHS=N SYNTH_THREADS=N" >&2
  echo "               SYNTH_FILE_LIST=FILE SYNTH_SDC=FILE SYNTH_STAGES=0|1 SYNTH_GOAL=balanced|speed" >&2
  exit 2
}

[ $# -eq 3 ] || usage
top=$1
build=$2
out_dir=$3

rams=${SYNTH_RAMS:-macro}
stages=${SYNTH_STAGES:-0}
effort=${SYNTH_EFFORT:-2}
goal=${SYNTH_GOAL:-balanced}
path_count=${SYNTH_PATHS:-10}
threads=${SYNTH_THREADS:-$(nproc)}
file_list=${SYNTH_FILE_LIST:-rtl/dtau.f}
sdc=${SYNTH_SDC:-syn/dtau.sdc}

case "$build" in
  full) define="" ;;
  min) define=DTAU_BUILD_MIN ;;
  reduced) define=DTAU_BUILD_REDUCED ;;
  *) echo "unknown build '$build'" >&2; exit 2 ;;
esac
case "$goal" in
  balanced | speed) ;;
  *) echo "SYNTH_GOAL must be balanced or speed" >&2; exit 2 ;;
esac
case "$rams" in
  macro | box | flops) ;;
  *) echo "SYNTH_RAMS must be macro, box or flops" >&2; exit 2 ;;
esac

# PDK FILES
source "$(dirname "$0")/asap7_cells.sh"
lefs=(
  "$platform/lef/asap7_tech_1x_201209.lef"
  "$platform/lef/asap7sc7p5t_28_R_1x_220121a.lef"
)

# The macro Liberty files are in ns and pF, so they must come after the cells,
# whose first file sets the units. They have one corner only (TT, 0.7 V, 25 C).
ram_macros=(fakeram7_2048x39 fakeram7_256x256 fakeram7_256x32)
if [ "$rams" = macro ]; then
  for macro in "${ram_macros[@]}"; do
    libs+=("$platform/lib/NLDM/$macro.lib")
    lefs+=("$platform/lef/$macro.lef")
  done
fi
for file in "${libs[@]}" "${lefs[@]}" "$file_list" "$sdc"; do
  if [ ! -f "$file" ]; then
    echo "$file not found" >&2
    exit 2
  fi
done
for tool in gatesyn laypnr; do
  if ! command -v "$tool" >/dev/null; then
    echo "$tool not found" >&2
    exit 2
  fi
done

mkdir -p "$out_dir"
script=$out_dir/synth.tcl
log=$out_dir/synth.log
record=$out_dir/synth.run.json
rm -f "$record"

# RUN SCRIPT
# read_rtl has no -f, so the script expands the file list itself.
cat >"$script" <<'EOF'
lassign $argv top define rams effort path_count threads file_list sdc out_dir libs lefs stages goal

set sources {}
set list_file [open $file_list]
foreach line [split [read $list_file] "\n"] {
  regsub {//.*$} $line {} line
  regsub {#.*$} $line {} line
  set line [string trim $line]
  if {$line ne ""} {
    lappend sources $line
  }
}
close $list_file

foreach lib $libs {
  read_liberty $lib
}
read_lef $lefs
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set_thread_count $threads

set rtl_options [list -top $top -ignore_assertions]
if {$define ne ""} {
  lappend rtl_options -define $define
}
# A box without a timing model has its outputs valid at 0.4 of the cycle and
# its inputs due at 0.6, which is slower than any PDK RAM macro.
switch $rams {
  box {
    lappend rtl_options -blackbox dtau_ram_1p
  }
  macro {
    lappend rtl_options -define DTAU_RAM_MACROS
  }
  flops {
    set_memory_limit 1000000
  }
}
read_rtl {*}$rtl_options $sources

# Registers keep the polarity of the RTL, so an equivalence check can pair them.
set_reset_inputs rst_ni
set_design_rules -same_polarity
read_sdc $sdc
if {$stages} {
  synthesize -effort $effort -goal $goal -stages $out_dir/stages
} else {
  synthesize -effort $effort -goal $goal
}

report_results > $out_dir/results.txt
report_checks -path_count $path_count > $out_dir/paths.txt
report_checks -path_count 200 -format end > $out_dir/ends.txt
report_checks -from [all_registers -clock_pins] -to [all_registers -data_pins] \
  -path_count $path_count > $out_dir/internal.txt
report_estimate -path_count 4 > $out_dir/estimate.txt
report_checks -to [all_registers -async_pins] -path_count 5 > $out_dir/recovery.txt
if {$rams eq "macro"} {
  set macros [get_cells -hierarchical *u_macro]
  report_checks -from $macros -path_count $path_count > $out_dir/macro_out.txt
  report_checks -to $macros -path_count $path_count > $out_dir/macro_in.txt
}
# The framers hand their next words to the output stages without a register,
# so the paths into the output stage registers are written apart.
set stage_inputs [get_pins -quiet -hierarchical {*u_out_stage.link_o*/D
  *u_out_stage.replaced_o*/D *u_out_stage.waiting_q*/D}]
if {[llength $stage_inputs] > 0} {
  report_checks -to $stage_inputs -path_count $path_count > $out_dir/out_stage.txt
}
# The status word of the di-tau link takes the lane checks of the same cycle,
# from the exchange input taps and the lane CRC through the frame class and
# the output stage of link 7.
set framer [get_pins -quiet -hierarchical {*gen_out_stage?7?.u_out_stage.link_o*/D}]
if {[llength $framer] > 0} {
  set lane_inputs [get_cells -quiet -hierarchical {*u_exchange.gen_lane*.u_lane.tap_q*
    *u_exchange.gen_lane*.u_lane.crc_q*}]
  if {[llength $lane_inputs] > 0} {
    report_checks -from $lane_inputs -to $framer -path_count $path_count > $out_dir/exchange_status.txt
  } else {
    set report [open $out_dir/exchange_status.txt w]
    puts $report "no exchange lane tap or CRC registers found, path not timed"
    close $report
  }
}
report_cell_usage > $out_dir/cells.txt
report_memories > $out_dir/memories.txt
write_netlist $out_dir/$top.v
EOF

# SYNTHESIS
start=$(date +%s)
status=0
gatesyn --run-record "$record" "$script" \
  "$top" "$define" "$rams" "$effort" "$path_count" "$threads" \
  "$file_list" "$sdc" "$out_dir" "${libs[*]}" "${lefs[*]}" "$stages" "$goal" \
  >"$log" 2>&1 || status=$?
seconds=$(($(date +%s) - start))

# REMOVAL
# gatesyn times no early paths, so laypnr times the removal at every clear
# and set pin of the written netlist, with the same libraries and
# constraints, ideal clocks and pin loads alone.
removal_script=$out_dir/removal.tcl
removal_log=$out_dir/removal.log
{
  printf 'set %s {%s}\n' top "$top" libs "${libs[*]}" netlist "$out_dir/$top.v" sdc "$sdc" \
    path_count "$path_count" report_file "$out_dir/removal.txt"
  cat <<'EOF'

foreach lib $libs {
  read_liberty $lib
}
read_verilog $netlist
link_design $top
read_sdc $sdc

# A design without such pins says so, since find_timing_paths refuses an
# empty list.
set clear_pins [all_registers -async_pins]
set report [open $report_file w]
if {[llength $clear_pins] == 0} {
  puts $report "no clear or set pin, so no recovery or removal check"
  close $report
} else {
  set ends [find_timing_paths -path_delay min -to $clear_pins -group_path_count 1 -sort_by_slack]
  if {[llength $ends] == 0} {
    puts $report "no removal check"
  } else {
    set worst [lindex $ends 0]
    puts $report "worst removal slack [get_property $worst slack] ps at [get_full_name [get_property $worst endpoint]]"
  }
  close $report
  report_checks -path_delay min -to $clear_pins -group_path_count $path_count \
    -fields {fanout cap slew} -digits 1 >> $report_file
}
EOF
} >"$removal_script"
if [ $status -eq 0 ]; then
  removal_start=$(date +%s)
  laypnr -no_init -exit "$removal_script" >"$removal_log" 2>&1 || status=$?
  seconds=$((seconds + $(date +%s) - removal_start))
fi

# SUMMARY
grep -E '^(ERROR|Warning)' "$log" | sort | uniq -c | sort -rn | head -20 || true
grep -E '\[FLOW-04[0-2]\]' "$log" || true
if [ $status -eq 0 ] && grep -q '^no clear or set pin' "$out_dir/removal.txt"; then
  head -1 "$out_dir/removal.txt"
elif [ $status -eq 0 ]; then
  recovery=$(sed -n '1s/^Endpoint \(.*\), slack \(.*\)$/\2 ps at \1/p' "$out_dir/recovery.txt")
  echo "worst recovery slack ${recovery:-none} (recovery.txt)"
  head -1 "$out_dir/removal.txt"
fi
echo "synth $top ($build, RAMs $rams): exit $status after ${seconds} s, log $log"
exit $status
