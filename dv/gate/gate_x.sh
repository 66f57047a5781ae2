#!/usr/bin/env bash
set -uo pipefail

netlist=${1:?usage: gate_x.sh NETLIST BUILD_DIR}
build=${2:?usage: gate_x.sh NETLIST BUILD_DIR}
root=$(cd "$(dirname "${BASH_SOURCE[0]}")/../.." && pwd)
cells=${FLOW_HOME:-}/platforms/asap7/verilog/stdcell
limit=${ZAM_GATE_TIMEOUT:-3600}

fail() {
  echo "FAIL gate_x: $*"
  exit 1
}

# INPUTS
[ -n "${FLOW_HOME:-}" ] || fail "FLOW_HOME is not set"
[ -f "$netlist" ] || fail "no netlist at $netlist"
netlist=$(realpath "$netlist")
cell_models=("$cells"/*RVT*.v "$cells/empty.v")
for model in "${cell_models[@]}"; do
  [ -f "$model" ] || fail "missing cell model $model"
done

mkdir -p "$build"
build=$(cd "$build" && pwd)
cd "$root"

# BUILD
# Icarus takes a default timescale only from a command file. The cell
# models have no initial state, so every flop starts at X.
{
  echo "+timescale+1ns/1ps"
  echo "+incdir+dv/gate"
  echo rtl/zam_pkg.sv
  sed -e 's/#.*//' dv/models/models.f | grep .
  echo dv/gate/zam_gate_x_tb.sv
  echo "$netlist"
  printf '%s\n' "${cell_models[@]}"
} >"$build/files.f"
if ! iverilog -g2012 -o "$build/gate_x.vvp" -s zam_gate_x_tb -c "$build/files.f" >"$build/build.log" 2>&1; then
  grep -v 'sorry: ifnone with an edge-sensitive path' "$build/build.log" | tail -n 30
  fail "build failed, see $build/build.log"
fi

# RUN
# A reset of one cycle is enough for the unit. The longer one also checks the
# outputs while rst_ni is held low after the first edge.
failed=0
for cycles in 1 4; do
  log=$build/reset_$cycles.log
  timeout "$limit" vvp -n "$build/gate_x.vvp" +reset_cycles=$cycles >"$log" 2>&1
  rc=$?
  result=$(grep -E '^(PASS|FAIL) gate_x' "$log" | head -n 1)
  if [ "$rc" -ne 0 ] || [ "${result%% *}" != PASS ] || grep -q '^FAIL' "$log"; then
    [ "$rc" = 124 ] && result="timeout after ${limit}s"
    echo "FAIL gate_x reset_cycles=$cycles: ${result:-exit $rc, no result line}, see $log"
    failed=1
  else
    echo "$result"
  fi
done
exit $failed
