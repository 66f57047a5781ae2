#!/bin/bash
# Builds one unit testbench and runs it on three seeds.
# Usage: run_unit.sh BUILD_DIR UNIT TOP_MODULE SUMMARY_PATTERN FILE...
# The FILEs are the unit's own RTL, its checkers and its testbench, given
# relative to the repository root.
set -euo pipefail

build=${1:?usage: run_unit.sh BUILD_DIR UNIT TOP_MODULE SUMMARY_PATTERN FILE...}
unit=${2:?unit name}
top=${3:?top module}
summary=${4:?summary pattern}
shift 4
root=$(cd "$(dirname "$0")/../.." && pwd)
mkdir -p "$build/$unit"
build=$(cd "$build/$unit" && pwd)
export TMPDIR=/tmp
cd "$root"
source "$root/dv/coverage/flags.sh"

# The seeds run for seconds, so the build is what costs. The generated C++ is
# compiled at -Og, which gives the cheapest build and run together, and as a
# single file, which spares the precompiled headers and the start-up of each
# compile.
verilator --binary --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style \
  -MAKEFLAGS OPT_FAST=-Og -MAKEFLAGS VM_PARALLEL_BUILDS=0 \
  --x-initial unique --x-assign unique "${coverage_build[@]}" \
  --top-module "$top" -Mdir "$build/obj" \
  "$root/rtl/zam_pkg.sv" \
  "$root"/rtl/zam_*_if.sv \
  -f "$root/rtl/lib/zam_lib.f" \
  "$root"/dv/models/fakeregfile_*.sv \
  -f "$root/rtl/lib/zam_lib_chk.f" \
  "${@/#/$root/}" >"$build/build.log" 2>&1 || {
  cat "$build/build.log"
  echo "0 passed, 1 failed"
  exit 1
}

status=0
total_passed=0
total_failed=0
for seed in 1 2 3; do
  log="$build/seed$seed.log"
  if ! "$build/obj/V$top" +verilator+rand+reset+2 +verilator+seed+$seed +seed=$seed $(coverage_file "$unit-seed$seed") >"$log" 2>&1; then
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
  grep -E "$summary|FAIL|Assertion|%Error" "$log" | head -20 || true
  total_passed=$((total_passed + $(echo "$line" | cut -d' ' -f1)))
  total_failed=$((total_failed + $(echo "$line" | cut -d' ' -f3)))
  if grep -qE 'Assertion failed|%Error' "$log"; then
    status=1
    total_failed=$((total_failed + 1))
  fi
done

echo "$total_passed passed, $total_failed failed"
[ "$status" -eq 0 ] && [ "$total_failed" -eq 0 ]
