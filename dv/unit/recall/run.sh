#!/usr/bin/env bash
# Builds the recall engine testbench once and runs every test on fixed seeds.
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
  "$root/rtl/zam_recall_drain.sv"
  "$root/rtl/zam_recall_engine.sv"
  "$root/rtl/chk/zam_recall_block_chk.sv"
  "$root/rtl/chk/zam_recall_engine_chk.sv"
  "$root/rtl/chk/zam_recall_answer_chk.sv"
  "$root/dv/unit/recall/tb_recall.sv"
)

# Every test runs for a second or two, so the build is what costs. The C++ is
# compiled at -Og, which gives the cheapest build and run together, and as a
# single file, which spares the precompiled headers and the start-up of each
# compile.
if ! verilator --binary --timing --assert -j 4 --top-module tb_recall \
    --x-initial unique --x-assign unique -Wno-fatal -Wno-lint -Wno-style \
    "${coverage_build[@]}" -MAKEFLAGS OPT_FAST=-Og -MAKEFLAGS VM_PARALLEL_BUILDS=0 --Mdir "$build/obj" -o tb_recall "${files[@]}" > "$build/build.log" 2>&1; then
  tail -n 30 "$build/build.log"
  echo "0 passed, 1 failed"
  exit 1
fi

tests=(basic owed forced table race full latency
       random:11 random:12 random:13 random:14 random:15 random:16 random:17 random:18)
passed=0
failed=0
for item in "${tests[@]}"; do
  name=${item%%:*}
  seed=1
  [ "$name" != "$item" ] && seed=${item#*:}
  log="$build/$name-$seed.log"
  "$build/obj/tb_recall" +TEST="$name" +SEED="$seed" +verilator+seed+"$seed" \
      +verilator+rand+reset+2 $(coverage_file recall-$name-$seed) > "$log" 2>&1
  status=$?
  if [ $status -eq 0 ] && grep -q "^PASS $name" "$log"; then
    echo "PASS $name seed $seed: $(grep -E '^handoff latency' "$log" | head -n 1)"
    passed=$((passed + 1))
  else
    echo "FAIL $name seed $seed (exit $status), see $log"
    grep -E "ERROR|Assertion|%Error" "$log" | head -n 5
    failed=$((failed + 1))
  fi
done
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
