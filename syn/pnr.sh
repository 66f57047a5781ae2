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
summary="$work/pnr_report.txt"
: >"$summary"
failed=0

while read -r name module utilization parameters; do
  [[ -z "$name" || "$name" == \#* ]] && continue
  if [[ $# -gt 0 && " $* " != *" $name "* ]]; then
    continue
  fi
  dir="$work/$name"
  mkdir -p "$dir"
  flow=(make -C "$dir" -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk"
    DESIGN_NAME="$module" CORE_UTILIZATION="$utilization" NUM_CORES="$cores")
  if [[ -n "$parameters" ]]; then
    flow+=(VERILOG_TOP_PARAMS="${parameters//[=,]/ }")
  fi

  # LAYOUT
  if ! "${flow[@]}" finish >"$dir/flow.log" 2>&1; then
    echo "$name: flow failed, see $dir/flow.log" | tee -a "$summary"
    failed=1
    continue
  fi

  # FIGURES
  "${flow[@]}" run RUN_SCRIPT="$root/syn/pnr_report.tcl" >"$dir/report.log" 2>&1
  route_json="$dir/logs/asap7/$module/base/5_2_route.json"
  drc=$(python3 -c "import json,sys; print(json.load(open(sys.argv[1]))['detailedroute__route__drc_errors'])" \
    "$route_json" 2>/dev/null)
  figures=$(grep -E '^ZAM_[A-Z_]+=' "$dir/report.log" | sed 's/^ZAM_//')
  line="$name"
  for key in CELLS UNROUTED_NETS SETUP_WS_WC HOLD_WS_WC SETUP_WS_BC HOLD_WS_BC; do
    value=$(sed -n "s/^$key=//p" <<<"$figures")
    if ! [[ "$value" =~ ^-?[0-9]+(\.[0-9]+)?$ ]]; then
      echo "$name: report lacks $key, see $dir/report.log" | tee -a "$summary"
      failed=1
      continue 2
    fi
    line="$line $key=$value"
    case $key in
      UNROUTED_NETS) [[ "$value" == 0 ]] || failed=1 ;;
      SETUP_WS_* | HOLD_WS_*) [[ "$value" != -* ]] || failed=1 ;;
    esac
  done
  if ! [[ "$drc" =~ ^[0-9]+$ ]]; then
    echo "$name: route report lacks the DRC count, see $route_json" | tee -a "$summary"
    failed=1
    continue
  fi
  [[ "$drc" == 0 ]] || failed=1
  echo "$line ROUTE_DRC=$drc" | tee -a "$summary"
done <"$root/syn/pnr_units.txt"

if [[ ! -s "$summary" ]]; then
  echo "pnr: no unit was run" | tee -a "$summary"
  failed=1
fi
echo "pnr: summary in $summary"
exit "$failed"
