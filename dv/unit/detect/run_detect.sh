#!/usr/bin/env bash
# Build the detection unit testbench and run every case
set -euo pipefail

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
build=${DETECT_BUILD:-${TMPDIR:-/tmp}/apv_detect_unit}
seed=${DETECT_SEED:-11}
mkdir -p "$build"

echo "detect unit: writing cases to $build/cases"
python3 "$here/detect_cases.py" --out "$build/cases" "$@"

echo "detect unit: building testbench in $build/obj"
verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  --x-assign unique --x-initial unique \
  -Mdir "$build/obj" --top-module tb_detect -o tb_detect \
  "$root/rtl/common/apv_pkg.sv" \
  "$root/rtl/ingest/apv_ingest_pkg.sv" \
  "$root/rtl/detect/apv_detect_pkg.sv" \
  "$root/rtl/common/apv_fifo.sv" \
  "$root/rtl/common/apv_ram_1r1w.sv" \
  "$root/rtl/ingest/apv_ingest.sv" \
  "$root/rtl/detect/apv_detect_prime.sv" \
  "$root/rtl/detect/apv_detect_window.sv" \
  "$root/rtl/detect/apv_detect_line.sv" \
  "$root/rtl/detect/apv_detect_thresh.sv" \
  "$root/rtl/detect/apv_detect_queue.sv" \
  "$root/rtl/detect/apv_detect.sv" \
  "$here/tb_detect.sv" > "$build/build.log" 2>&1 || { cat "$build/build.log"; exit 1; }

failed=0
for stim in "$build"/cases/*.stim; do
  name=$(basename "$stim" .stim)
  [ $# -gt 0 ] && [[ " $* " != *" $name "* ]] && continue
  echo "detect unit: running $name"
  log="$build/$name.log"
  if "$build/obj/tb_detect" +stim="$stim" +expect="$build/cases/$name.exp" \
      +verilator+rand+reset+2 +verilator+seed+"$seed" > "$log" 2>&1 \
      && grep -q "tb_detect: PASS" "$log" && ! grep -q "%Error\|%Warning" "$log"; then
    echo "detect unit: $name passed ($(grep 'tb_detect: PASS' "$log" | sed 's/.*PASS //'))"
  else
    echo "detect unit: $name FAILED, see $log"
    grep -m 5 "Error\|FAIL" "$log" || tail -5 "$log"
    failed=$((failed + 1))
  fi
done

if [ "$failed" -ne 0 ]; then
  echo "detect unit: $failed case(s) failed"
  exit 1
fi
echo "detect unit: all cases passed"
