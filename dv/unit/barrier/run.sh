#!/bin/bash
# Builds and runs the barrier engine testbench in the build folder given as $1.
set -euo pipefail

build=${1:?usage: run.sh BUILD_DIR}
root=$(cd "$(dirname "$0")/../../.." && pwd)
mkdir -p "$build/barrier"
build=$(cd "$build/barrier" && pwd)
export TMPDIR=/tmp
cd "$root"

verilator --binary --timing --assert -j 3 -Wno-fatal -Wno-lint -Wno-style \
  --x-initial unique --x-assign unique \
  --top-module tb_barrier -Mdir "$build/obj" \
  "$root/rtl/zam_pkg.sv" \
  "$root"/rtl/zam_*_if.sv \
  -f "$root/rtl/lib/zam_lib.f" \
  "$root"/dv/models/fakeregfile_*.sv \
  "$root/rtl/zam_barrier.sv" \
  "$root/rtl/zam_response_evt.sv" \
  -f "$root/rtl/lib/zam_lib_chk.f" \
  "$root/rtl/chk/zam_barrier_chk.sv" \
  "$root/dv/unit/barrier/tb_barrier.sv" >"$build/build.log" 2>&1 || {
  cat "$build/build.log"
  echo "0 passed, 1 failed"
  exit 1
}

status=0
total_passed=0
total_failed=0
for seed in 1 2 3; do
  log="$build/seed$seed.log"
  if ! "$build/obj/Vtb_barrier" +verilator+rand+reset+2 +verilator+seed+$seed +seed=$seed >"$log" 2>&1; then
    status=1
  fi
  line=$(grep -E '^[0-9]+ passed, [0-9]+ failed' "$log" | tail -1 || true)
  if [ -z "$line" ]; then
    tail -20 "$log"
    status=1
    total_failed=$((total_failed + 1))
    continue
  fi
  echo "seed $seed: $line"
  grep -E 'latency|arrivals:|window|FAIL|Assertion|%Error' "$log" | head -20 || true
  total_passed=$((total_passed + $(echo "$line" | cut -d' ' -f1)))
  total_failed=$((total_failed + $(echo "$line" | cut -d' ' -f3)))
  if grep -qE 'Assertion failed|%Error' "$log"; then
    status=1
    total_failed=$((total_failed + 1))
  fi
done

echo "$total_passed passed, $total_failed failed"
[ "$status" -eq 0 ] && [ "$total_failed" -eq 0 ]
