#!/usr/bin/env bash
set -euo pipefail

if [ $# -ne 4 ]; then
  echo "usage: $0 TOP FILE_LIST OUT_DIR BUILD" >&2
  exit 2
fi

top=$1
file_list=$2
out_dir=$3
build=$4

case "$build" in
  full) defines=() ;;
  min) defines=(-D DTAU_BUILD_MIN) ;;
  reduced) defines=(-D DTAU_BUILD_REDUCED) ;;
  *) echo "unknown build '$build'" >&2; exit 2 ;;
esac

if ! command -v gatesyn >/dev/null; then
  echo "gatesyn not found" >&2
  exit 2
fi
if [ ! -f "$file_list" ]; then
  echo "$file_list not found" >&2
  exit 2
fi

mkdir -p "$out_dir"
record="$out_dir/lint.run.json"
log="$out_dir/lint.log"
rm -f "$record"

# --portable also reads logic that no output depends on, without it a loop
# or a second driver in dead logic passes. A clock gate, once there is one,
# must be named by --blackbox.
status=0
gatesyn --run-record "$record" lint \
  --top "$top" \
  --rules chip \
  --no-latches \
  --portable \
  --threads "$(nproc)" \
  "${defines[@]}" \
  -f "$file_list" >"$log" 2>&1 || status=$?

grep -E '^(ERROR|Warning)' "$log" || true
case $status in
  0) echo "elab $build: clean ($log)" ;;
  1) echo "elab $build: refused by the lint rules ($log)" ;;
  *) echo "elab $build: no verdict, exit status $status ($log)" ;;
esac
exit $status
