#!/usr/bin/env bash
# Builds the tracker and combiner testbench once and runs every test on a fixed seed.
set -u
build=${1:?build folder}
root=$(cd "$(dirname "$0")/../../.." && pwd)
mkdir -p "$build"
export TMPDIR=/tmp
source "$root/dv/coverage/flags.sh"

files=(
  "$root/rtl/zam_pkg.sv"
  "$root"/rtl/zam_*_if.sv
  $(sed -e 's/#.*//' "$root/rtl/lib/zam_lib.f" | sed -e "s#^rtl#$root/rtl#")
  $(sed -e 's/#.*//' "$root/rtl/lib/zam_lib_chk.f" | sed -e "s#^rtl#$root/rtl#")
  "$root/dv/models/fakeregfile_64x64.sv"
  "$root/dv/models/fakeregfile_128x64.sv"
  "$root/rtl/zam_tracker_chain.sv"
  "$root/rtl/zam_tracker_issue.sv"
  "$root/rtl/zam_tracker_refill.sv"
  "$root/rtl/zam_tracker.sv"
  "$root/rtl/zam_combiner_merge.sv"
  "$root/rtl/zam_combiner_split.sv"
  "$root/rtl/zam_combiner.sv"
  "$root/rtl/chk/zam_tracker_chk.sv"
  "$root/rtl/chk/zam_tracker_order_chk.sv"
  "$root/rtl/chk/zam_combiner_chk.sv"
  "$root/dv/unit/tracker/tb_tracker.sv"
)

# The C++ is compiled at -Og and as a single file. Against the default -Os
# this takes a third less time for the build and runs together, and at -O0
# the runs would take longer than the build saves.
if ! verilator --binary --timing --assert -j 3 --top-module tb_tracker \
    --x-initial unique --x-assign unique -Wno-fatal -Wno-lint -Wno-style \
    "${coverage_build[@]}" -O2 -MAKEFLAGS OPT_FAST=-Og -MAKEFLAGS VM_PARALLEL_BUILDS=0 --Mdir "$build/obj" -o tb_tracker "${files[@]}" > "$build/build.log" 2>&1; then
  tail -n 30 "$build/build.log"
  echo "0 passed, 1 failed"
  exit 1
fi

tests=(order fp_gap hold recall hot_off hot_on backlog scattered append
       random:11 random:12 random:13 random:14 random:15 random:16 random:17 random:18)
passed=0
failed=0
for item in "${tests[@]}"; do
  name=${item%%:*}
  seed=1
  [ "$name" != "$item" ] && seed=${item#*:}
  log="$build/$name-$seed.log"
  "$build/obj/tb_tracker" +TEST="$name" +verilator+seed+"$seed" +verilator+rand+reset+2 $(coverage_file tracker-$name-$seed) \
      > "$log" 2>&1
  status=$?
  if [ $status -eq 0 ] && grep -q "^PASS $name" "$log"; then
    echo "PASS $name seed $seed"
    passed=$((passed + 1))
  else
    echo "FAIL $name seed $seed (exit $status), see $log"
    grep -E "ERROR|Assertion|%Error" "$log" | head -n 5
    failed=$((failed + 1))
  fi
done
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
