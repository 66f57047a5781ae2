#!/usr/bin/env bash
# Places and routes each unit of syn/pnr_units.txt and checks the sign-off limits.
set -uo pipefail

if [[ $# -lt 1 ]]; then
  echo "usage: $0 WORK_DIR [UNIT ...]" >&2
  exit 2
fi
: "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow scripts}"
export TMPDIR=/tmp

mkdir -p "$1"
work=$(cd "$1" && pwd)
shift
root=$(cd "$(dirname "$0")/.." && pwd)
cores=${NUM_CORES:-$(nproc)}
parallel=${PNR_JOBS:-1}
summary="$work/pnr_report.txt"
: >"$summary"
failed=0

# ONE UNIT
# Writes the unit's summary line to its own file and returns non-zero on a
# failed limit, a failed flow or a missing figure. The caller keeps the
# status in the unit's folder for the summary.
run_unit() {
  local name=$1 module=$2 utilization=$3 pin_tracks=$4 parameters=$5
  local dir="$work/$name"
  local line_file="$dir/summary.txt"
  mkdir -p "$dir"
  : >"$line_file"
  local flow=(make -C "$dir" -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk"
    DESIGN_NAME="$module" CORE_UTILIZATION="$utilization" NUM_CORES="$cores")
  if [[ "$pin_tracks" != "-" ]]; then
    flow+=(ZAM_PIN_TRACKS="$pin_tracks")
  fi
  if [[ -n "$parameters" ]]; then
    flow+=(VERILOG_TOP_PARAMS="${parameters//[=,]/ }")
  fi

  # LAYOUT
  if ! "${flow[@]}" finish >"$dir/flow.log" 2>&1; then
    echo "$name: flow failed, see $dir/flow.log" >"$line_file"
    return 1
  fi

  # FIGURES
  "${flow[@]}" run RUN_SCRIPT="$root/syn/pnr_report.tcl" >"$dir/report.log" 2>&1
  local route_json="$dir/logs/asap7/$module/base/5_2_route.json"
  local drc figures line key value status=0
  drc=$(python3 -c "import json,sys; print(json.load(open(sys.argv[1]))['detailedroute__route__drc_errors'])" \
    "$route_json" 2>/dev/null)
  figures=$(grep -E '^ZAM_[A-Z_]+=' "$dir/report.log" | sed 's/^ZAM_//')
  line="$name"
  for key in CELLS UNROUTED_NETS SETUP_WS_WC HOLD_WS_WC SETUP_WS_BC HOLD_WS_BC; do
    value=$(sed -n "s/^$key=//p" <<<"$figures")
    if ! [[ "$value" =~ ^-?[0-9]+(\.[0-9]+)?$ ]]; then
      echo "$name: report lacks $key, see $dir/report.log" >"$line_file"
      return 1
    fi
    line="$line $key=$value"
    case $key in
      UNROUTED_NETS) [[ "$value" == 0 ]] || status=1 ;;
      SETUP_WS_* | HOLD_WS_*) [[ "$value" != -* ]] || status=1 ;;
    esac
  done
  if ! [[ "$drc" =~ ^[0-9]+$ ]]; then
    echo "$name: route report lacks the DRC count, see $route_json" >"$line_file"
    return 1
  fi
  [[ "$drc" == 0 ]] || status=1
  echo "$line ROUTE_DRC=$drc" >"$line_file"
  return "$status"
}

# UNITS
# PNR_JOBS units run at once, each with NUM_CORES threads.
names=()
while read -r name module utilization pin_tracks parameters; do
  [[ -z "$name" || "$name" == \#* ]] && continue
  if [[ $# -gt 0 && " $* " != *" $name "* ]]; then
    continue
  fi
  while [[ $(jobs -rp | wc -l) -ge $parallel ]]; do
    wait -n
  done
  names+=("$name")
  mkdir -p "$work/$name"
  rm -f "$work/$name/status"
  (
    run_unit "$name" "$module" "$utilization" "$pin_tracks" "$parameters"
    echo $? >"$work/$name/status"
  ) &
done <"$root/syn/pnr_units.txt"
wait

# SUMMARY
for name in "${names[@]}"; do
  line=$(cat "$work/$name/summary.txt" 2>/dev/null)
  if [[ -z "$line" ]]; then
    line="$name: no summary, see $work/$name"
  fi
  echo "$line" | tee -a "$summary"
  [[ "$(cat "$work/$name/status" 2>/dev/null)" == 0 ]] || failed=1
done

if [[ ! -s "$summary" ]]; then
  echo "pnr: no unit was run" | tee -a "$summary"
  failed=1
fi
echo "pnr: summary in $summary"
exit "$failed"
