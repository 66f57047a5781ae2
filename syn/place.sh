#!/usr/bin/env bash
set -euo pipefail

if [[ $# -lt 1 ]]; then
  echo "usage: $0 WORK_DIR [VARIABLE=VALUE ...]" >&2
  exit 2
fi
: "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow scripts}"
export TMPDIR=/tmp

mkdir -p "$1"
work=$(cd "$1" && pwd)
shift
root=$(cd "$(dirname "$0")/.." && pwd)

# The core is sized for 40 % utilization, as in most unit layouts, so that
# wire lengths compare with theirs and the resizer has room for its buffers.
# Timing-driven and routability-driven global placement are turned off to save
# time and memory on the whole block, because they run the resizer and the
# global router again inside the placement loop. Cells are then placed for
# wire length only.
#
# abc buffers every net of high fanout as a chain of BUFx2 with ten loads
# each, which is 13 buffers deep on a net of 130 loads and deeper on the reset.
# Timing-driven placement would remove those buffers first. Without it they are
# removed at the floorplan (REMOVE_ABC_BUFFERS), so that the resizer's repair
# after global placement builds buffer trees that follow the placed loads.
#
# The resize step after global placement buffers every net over the fan-out
# limit of syn/place_fanout.tcl as a tree. Setup is then repaired with
# placement parasitics and an ideal clock (syn/place_repair.tcl), and the
# block is timed after the buffering and again after the repair.
flow=(make -C "$work" -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk"
  CORE_UTILIZATION=40 GPL_TIMING_DRIVEN=0 GPL_ROUTABILITY_DRIVEN=0 REMOVE_ABC_BUFFERS=1
  PRE_RESIZE_TCL="$root/syn/place_fanout.tcl" "$@")

flow_var() {
  "${flow[@]}" -s "print-$1" | sed -n "s/^$1: //p"
}

# FLOORPLAN AND PLACEMENT
# The flow synthesizes again only when the RTL, the libraries or the SDC are
# newer than its netlist. Variables such as VERILOG_TOP_PARAMS are no
# dependency, so they must match those of the synthesis run.
results=$(cd "$work" && realpath -m "$(flow_var RESULTS_DIR)")
logs=$(cd "$work" && realpath -m "$(flow_var LOG_DIR)")
netlist_before=$(stat -c %Y "$results/1_2_yosys.v" 2>/dev/null || echo none)
if ! "${flow[@]}" place >"$work/place.log" 2>&1; then
  tail -n 20 "$work/place.log" >&2
  echo "place: flow failed, see $work/place.log" >&2
  exit 1
fi
if [[ "$(stat -c %Y "$results/1_2_yosys.v")" != "$netlist_before" ]]; then
  echo "place: the flow synthesized the design again, see $work/place.log"
fi

# TIMING AT WC
# report_of ODB REPORT writes the figures of one placed database.
report_of() {
  local odb=$1 report=$2 stem
  stem=$(basename "$report" .txt)
  rm -f "$report"
  if ! ZAM_PLACE_ODB=$odb "${flow[@]}" run RUN_SCRIPT="$root/syn/place_report.tcl" \
    RUN_LOG_NAME_STEM="$stem" >"$work/$stem.log" 2>&1; then
    tail -n 20 "$work/$stem.log" >&2
    echo "place: timing report failed, see $work/$stem.log" >&2
    exit 1
  fi
  grep -E '^ZAM_[A-Z0-9_]+=' "$work/$stem.log" | sed 's/^ZAM_//' >"$report"
  sed -n '/^WORST_REG2REG$/,/^END_REG2REG$/p' "$work/$stem.log" >>"$report"
  sed -n '/^FAILING_BY_UNITS$/,/^END_FAILING_BY_UNITS$/p' "$work/$stem.log" >>"$report"
}

buffered="$work/place_report_buffered.txt"
report="$work/place_report.txt"
report_of 3_place.odb "$buffered"
echo "place: timing after buffering in $buffered"
sed -n '/^SETUP_/p' "$buffered"

# SETUP REPAIR
# GNU time gives the step's elapsed time and the peak memory of its largest
# process, as the flow's own steps do.
if ! /usr/bin/time -f 'Elapsed time: %E[h:]min:sec. Peak memory: %MKB.' -o "$logs/3_6_place_repair.time" \
  "${flow[@]}" run RUN_SCRIPT="$root/syn/place_repair.tcl" RUN_LOG_NAME_STEM=3_6_place_repair \
  >"$work/place_repair.log" 2>&1; then
  tail -n 20 "$work/place_repair.log" >&2
  echo "place: setup repair failed, see $work/place_repair.log" >&2
  exit 1
fi
cat "$logs/3_6_place_repair.time" >>"$logs/3_6_place_repair.log"
report_of 3_place_repaired.odb "$report"

# RUN TIME AND MEMORY PER STEP
# GNU time ends every step log with its elapsed time as [h:]min:sec and its
# peak resident memory in KB.
missing=0
steps=(1_1_yosys_canonicalize 1_2_yosys 1_synth 2_1_floorplan 2_2_floorplan_macro
  2_3_floorplan_tapcell 2_4_floorplan_pdn 3_1_place_gp_skip_io 3_2_place_iop
  3_3_place_gp 3_4_place_resized 3_5_place_dp 3_6_place_repair)
for step in "${steps[@]}"; do
  line=$(grep -E '^Elapsed time: [0-9:.]+\[h:\]min:sec\..*Peak memory: [0-9]+KB\.' \
    "$logs/$step.log" 2>/dev/null | tail -n 1 || true)
  if [[ -z "$line" ]]; then
    echo "place: no run time in $logs/$step.log" >&2
    missing=1
    continue
  fi
  awk -v step="$step" '{
    split($3, part, "[[]")
    count = split(part[1], field, ":")
    seconds = 0
    for (i = 1; i <= count; i++) {
      seconds = seconds * 60 + field[i]
    }
    memory = $0
    sub(/.*Peak memory: /, "", memory)
    sub(/KB\..*/, "", memory)
    printf "ELAPSED_S_%s=%.1f\nPEAK_MB_%s=%.0f\n", step, seconds, step, memory / 1024
  }' <<<"$line" >>"$report"
done

# CHECKS
for file in "$buffered" "$report"; do
  for key in CELLS SETUP_WS_WC SETUP_TNS_WC SETUP_FAILING_WC; do
    if ! grep -qE "^$key=-?[0-9]+(\.[0-9]+)?\$" "$file"; then
      echo "place: $file lacks $key" >&2
      missing=1
    fi
  done
  rows=$(sed -n '/^WORST_REG2REG$/,/^END_REG2REG$/p' "$file" | grep -cE '^[0-9]+ ' || true)
  if [[ $rows -eq 0 ]] || ! grep -q '^END_REG2REG$' "$file"; then
    echo "place: $file lacks the register paths" >&2
    missing=1
  fi
  if ! grep -q '^END_FAILING_BY_UNITS$' "$file"; then
    echo "place: $file lacks the failing endpoints by units" >&2
    missing=1
  fi
done

echo "place: report in $report"
cat "$report"
if [[ $missing -ne 0 ]]; then
  exit 1
fi
if grep -q '^SETUP_WS_WC=-' "$report"; then
  echo "place: negative setup slack at WC" >&2
  exit 1
fi
