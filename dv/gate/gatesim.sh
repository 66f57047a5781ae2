#!/usr/bin/env bash
set -uo pipefail

netlist=${1:?usage: gatesim.sh NETLIST BUILD_DIR [TEST]}
build=${2:?usage: gatesim.sh NETLIST BUILD_DIR [TEST]}
test=${3:-random_everything_1}
root=$(cd "$(dirname "${BASH_SOURCE[0]}")/../.." && pwd)
cells=${FLOW_HOME:-}/platforms/asap7/verilog/stdcell
limit=${ZAM_GATE_TIMEOUT:-3600}
export TMPDIR=/tmp

fail() {
  echo "FAIL gatesim $test: $*"
  exit 1
}

# INPUTS
[ -n "${FLOW_HOME:-}" ] || fail "FLOW_HOME is not set"
[ -f "$netlist" ] || fail "no netlist at $netlist"
netlist=$(realpath "$netlist")

# Verilator runs the sequential UDPs of the platform's flop models as
# blocking updates, which race with every process that samples on the same
# edge. The flops come from the platform's own Verilator models in dff.v and
# from zam_gate_dff.v instead, and the combinational cells stay as they are.
cell_models=("$cells"/asap7sc7p5t_{AO,INVBUF,OA,SIMPLE}_RVT_*.v "$cells/dff.v" "$cells/empty.v"
  "$root/dv/gate/zam_gate_dff.v")
for model in "${cell_models[@]}"; do
  [ -f "$model" ] || fail "missing cell model $model"
done
seed=$(sed -e 's/#.*//' "$root/dv/tests/cases/tb_tests.txt" | awk -v name="$test" '$1 == name { print $2 }')
[ -n "$seed" ] || fail "not in dv/tests/cases/tb_tests.txt"

mkdir -p "$build"
build=$(cd "$build" && pwd)
cd "$root"

# BUILD
# The netlist takes the place of rtl/zam.f and the bound checkers. Only the
# package is kept, for the testbench types, and the cover points are dropped.
mapfile -t tb_files < <(sed -e 's/#.*//' dv/tb/tb.f | grep -v 'zam_tb_coverage\.sv' | grep .)
mapfile -t macro_files < <(sed -e 's/#.*//' dv/models/models.f | grep .)
if ! verilator --binary --timing --assert --x-initial unique --x-assign unique --timescale 1ns/1ps \
  -j 2 --top-module tb_top -Mdir "$build/obj" -Idv/tb \
  -CFLAGS "-I$root/dv/model -O0" \
  dv/gate/cells.vlt rtl/zam_pkg.sv "${macro_files[@]}" "$netlist" "${cell_models[@]}" \
  dv/gate/zam_tb_coverage.sv "${tb_files[@]}" \
  dv/model/zam_ref.c dv/model/zam_ref_dpi.c >"$build/build.log" 2>&1; then
  tail -n 30 "$build/build.log"
  fail "build failed, see $build/build.log"
fi

# RUN
log=$build/$test.log
timeout "$limit" "$build/obj/Vtb_top" +test="$test" +seed="$seed" +verilator+rand+reset+2 \
  +verilator+seed+"$seed" >"$log" 2>&1
rc=$?
result=$(grep -E "^(PASS|FAIL) $test( |$)" "$log" | tail -n 1)
if [ "$rc" -ne 0 ] || [ "${result%% *}" != PASS ]; then
  first=$(grep -m 1 -E '%Error|Assertion failed|^FAIL' "$log")
  [ "$rc" = 124 ] && first="timeout after ${limit}s"
  fail "exit $rc, ${first:-no result line}, see $log"
fi
echo "${result/PASS $test/PASS gatesim $test}"
