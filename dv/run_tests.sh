#!/usr/bin/env bash
# Builds the top-level testbench once and runs every test of
# dv/tests/cases/tb_tests.txt with its own seed, in parallel. Test names after
# the build folder restrict the run to those tests of the list.
set -u

build=${1:?usage: run_tests.sh BUILD_DIR [TEST...]}
shift
root=$(cd "$(dirname "${BASH_SOURCE[0]}")/.." && pwd)
export TMPDIR=/tmp
jobs=${ZAM_TEST_JOBS:-8}
optimisation=${ZAM_TEST_OPT:--Og}
limit=${ZAM_TEST_TIMEOUT:-900}
list=$root/dv/tests/cases/tb_tests.txt
known=$root/dv/known_failures.txt
source "$root/dv/coverage/flags.sh"

mkdir -p "$build/logs"
build=$(cd "$build" && pwd)
cd "$root"

# SELECTION
tests=$(sed -e 's/#.*//' "$list" | awk 'NF >= 2 { print $1 " " $2 }')
if [ "$#" -gt 0 ]; then
  for name in "$@"; do
    if ! awk -v name="$name" '$1 == name { found = 1 } END { exit !found }' <<<"$tests"; then
      echo "FAIL $name: not in $list"
      echo "0 passed, 1 failed"
      exit 1
    fi
  done
  tests=$(awk -v names="$*" 'BEGIN { n = split(names, list, " "); for (i = 1; i <= n; i++) wanted[list[i]] = 1 }
    $1 in wanted' <<<"$tests")
fi

# BUILD
# Random initial state comes from --x-initial unique at build time and
# +verilator+rand+reset+2 with a per-test seed at run time. Only the code that
# runs every cycle is optimised (ZAM_TEST_OPT), because the rest runs once and
# is a third of the C++. At -Og the build and the runs together take less time
# than at -O1, and at -O0 the runs take seven times as long.
# The reference model's header sits beside its sources, so no include path is
# given. Any extra compiler flag would keep this build from sharing the
# Verilator run-time objects of the unit builds.
if ! verilator --binary --timing --assert --x-initial unique --x-assign unique --timescale 1ns/1ps \
  "${coverage_build[@]}" \
  -j "$jobs" --top-module tb_top -Mdir "$build/obj" -Idv/tb \
  -MAKEFLAGS "OPT_FAST=$optimisation" \
  -f rtl/zam.f -f dv/models/models.f -f rtl/zam_chk.f -f dv/tb/tb.f \
  dv/model/zam_ref.c dv/model/zam_ref_dpi.c >"$build/build.log" 2>&1; then
  tail -n 30 "$build/build.log"
  echo "FAIL build see $build/build.log"
  echo "0 passed, 1 failed"
  exit 1
fi

# RUN
run_one() {
  local name=$1 seed=$2 log=$3/logs/$1.log
  timeout "$4" "$3/obj/Vtb_top" +test="$name" +seed="$seed" +verilator+rand+reset+2 \
    +verilator+seed+"$seed" ${ZAM_COVERAGE_DIR:+"+verilator+coverage+file+$ZAM_COVERAGE_DIR/top-$name.dat"} \
    >"$log" 2>&1
  echo $? >"$3/logs/$name.rc"
}
export -f run_one
echo "$tests" | xargs -P "$jobs" -L 1 bash -c 'run_one "$0" "$1" "'"$build"'" "'"$limit"'"'

# REPORT
passed=0
failed=0
while read -r name seed; do
  log=$build/logs/$name.log
  rc=$(cat "$build/logs/$name.rc" 2>/dev/null || echo missing)
  result=$(grep -E "^(PASS|FAIL) $name( |$)" "$log" 2>/dev/null | tail -n 1)
  reason=
  if [ "$rc" = 0 ] && [ "${result%% *}" = PASS ]; then
    figure=${result#PASS "$name"}
    if grep -qE "^$name( |$)" "$known" 2>/dev/null; then
      figure="$figure (listed as a known failure)"
    fi
    echo "PASS $name${figure}"
    passed=$((passed + 1))
    continue
  fi
  if [ "${result%% *}" = FAIL ]; then
    reason=${result#FAIL "$name" }
  fi
  first=$(grep -m 1 -E '%Error|Assertion failed' "$log" 2>/dev/null | sed -e 's/^\[[0-9]*\] //')
  if [ -n "$first" ] && ! grep -q 'Verilog \$stop' <<<"$first"; then
    reason="${reason:+$reason; }$first"
  fi
  [ "$rc" = 124 ] && reason="${reason:+$reason; }timeout after ${limit}s"
  [ -z "$reason" ] && reason="exit $rc, no result line"
  if grep -qE "^$name( |$)" "$known" 2>/dev/null; then
    echo "KNOWN $name $reason"
  else
    echo "FAIL $name $reason"
    failed=$((failed + 1))
  fi
done <<<"$tests"

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
