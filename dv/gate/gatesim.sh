#!/usr/bin/env bash
set -uo pipefail

netlist=${1:?usage: gatesim.sh NETLIST BUILD_DIR [TEST]}
build=${2:?usage: gatesim.sh NETLIST BUILD_DIR [TEST]}
test=${3:-directed_int}
root=$(cd "$(dirname "${BASH_SOURCE[0]}")/../.." && pwd)
cells=${FLOW_HOME:-}/platforms/asap7/verilog/stdcell
limit=${ZAM_GATE_TIMEOUT:-3600}
export TMPDIR=/tmp

fail() {
  echo "FAIL gatesim $test: $*"
  exit 1
}

# Runs the testbench binary of one build on the test and checks its result.
run_test() {
  local name=$1 log=$build/$1.log
  shift
  timeout "$limit" "$build/$name/Vtb_top" +test="$test" +seed="$seed" +verilator+rand+reset+2 \
    +verilator+seed+"$seed" "$@" >"$log" 2>&1
  local rc=$?
  local result
  result=$(grep -E "^(PASS|FAIL) $test( |$)" "$log" | tail -n 1)
  if [ "$rc" -ne 0 ] || [ "${result%% *}" != PASS ]; then
    local first
    first=$(grep -m 1 -E '%Error|%Fatal|Assertion failed|^FAIL' "$log")
    [ "$rc" = 124 ] && first="timeout after ${limit}s"
    fail "$name run: exit $rc, ${first:-no result line}, see $log"
  fi
  echo "$name: $result"
}

# Builds the testbench with the given design files in place of the RTL.
build_tb() {
  local name=$1
  shift
  if ! verilator --binary --timing --assert --x-initial unique --x-assign unique --timescale 1ns/1ps \
    -j 2 --top-module tb_top -Mdir "$build/$name" -Idv/tb -Idv/gate \
    -CFLAGS "-I$root/dv/model -O1" "$@" \
    dv/model/zam_ref.c dv/model/zam_ref_dpi.c >"$build/$name.build.log" 2>&1; then
    tail -n 30 "$build/$name.build.log"
    fail "$name build failed, see $build/$name.build.log"
  fi
}

# INPUTS
[ -n "${FLOW_HOME:-}" ] || fail "FLOW_HOME is not set"
[ -f "$netlist" ] || fail "no netlist at $netlist"
netlist=$(realpath "$netlist")
cell_models=("$cells"/*RVT*.v "$cells/empty.v")
for model in "${cell_models[@]}"; do
  [ -f "$model" ] || fail "missing cell model $model"
done
seed=$(sed -e 's/#.*//' "$root/dv/tests/cases/tb_tests.txt" | awk -v name="$test" '$1 == name { print $2 }')
[ -n "$seed" ] || fail "not in dv/tests/cases/tb_tests.txt"

mkdir -p "$build"
build=$(cd "$build" && pwd)
cd "$root"
mapfile -t tb_files < <(sed -e 's/#.*//' dv/tb/tb.f | grep .)
mapfile -t macro_files < <(sed -e 's/#.*//' dv/models/models.f | grep .)
inputs=$build/inputs.hex
outputs=$build/outputs.hex
rm -f "$inputs" "$outputs"

# REFERENCE RUN
# The RTL runs the test against the reference model and the inputs it
# receives are recorded. Nothing else is taken from this run.
build_tb rtl -f rtl/zam.f -f dv/models/models.f -f rtl/zam_chk.f dv/gate/zam_gate_recorder.sv \
  dv/gate/zam_gate_bind.sv "${tb_files[@]}"
run_test rtl +gate_inputs="$inputs"

# NETLIST RUN
# Icarus takes a default timescale only from a command file. The platform's
# cell models are used as they are, so every flop starts at X.
{
  echo "+timescale+1ns/1ps"
  echo "+incdir+dv/gate"
  echo rtl/zam_pkg.sv
  printf '%s\n' "${macro_files[@]}"
  echo dv/gate/zam_gate_replay_tb.sv
  echo "$netlist"
  printf '%s\n' "${cell_models[@]}"
} >"$build/netlist.f"
if ! iverilog -g2012 -o "$build/netlist.vvp" -s zam_gate_replay_tb -c "$build/netlist.f" \
  >"$build/netlist.build.log" 2>&1; then
  grep -v 'sorry: ifnone with an edge-sensitive path' "$build/netlist.build.log" | tail -n 30
  fail "netlist build failed, see $build/netlist.build.log"
fi
timeout "$limit" vvp -n "$build/netlist.vvp" +gate_inputs="$inputs" +gate_outputs="$outputs" \
  >"$build/netlist.log" 2>&1
rc=$?
result=$(grep -E '^(PASS|FAIL) gate_replay' "$build/netlist.log" | tail -n 1)
if [ "$rc" -ne 0 ] || [ "${result%% *}" != PASS ]; then
  [ "$rc" = 124 ] && result="timeout after ${limit}s"
  fail "netlist run: ${result:-exit $rc, no result line}, see $build/netlist.log"
fi
echo "netlist: $result"

# CHECKED RUN
# The testbench and the reference model run the test again against the
# netlist outputs. The bound checkers and the cover points name RTL signals,
# so they are left out.
mapfile -t playback_tb < <(printf '%s\n' "${tb_files[@]}" | grep -v 'zam_tb_coverage\.sv')
build_tb netlist_check rtl/zam_pkg.sv dv/gate/zam_gate_playback.sv dv/gate/zam_tb_coverage.sv \
  "${playback_tb[@]}"
run_test netlist_check +gate_inputs="$inputs" +gate_outputs="$outputs"
echo "PASS gatesim $test"
