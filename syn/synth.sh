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
flow=(make -C "$work" -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" "$@")

flow_var() {
  "${flow[@]}" -s "print-$1" | sed -n "s/^$1: //p"
}

# SYNTHESIS
"${flow[@]}" synth

# STATIC TIMING AT WC
results=$(cd "$work" && realpath "$(flow_var RESULTS_DIR)")
report="$work/synth_report.txt"
rm -f "$report"
ZAM_LIBS=$(flow_var WC_LIB_FILES) \
  ZAM_NETLIST="$results/1_2_yosys.v" \
  ZAM_TOP=$(flow_var DESIGN_NAME) \
  ZAM_SDC="$root/syn/constraints.sdc" \
  ZAM_REPORT="$report" \
  sta -no_init -no_splash -exit "$root/syn/sta.tcl" >"$work/sta.log" 2>&1

# REPORT SECTIONS
if grep -q '^Error' "$work/sta.log"; then
  echo "synth: STA reported an error" >&2
  exit 1
fi
if ! grep -q '^CHECK_SETUP=clean$' "$report"; then
  echo "synth: check_setup found unconstrained or unclocked paths, see $work/sta.log" >&2
  exit 1
fi
for key in CELLS FLOPS MACROS AREA_UM2 WNS_WC_PS TNS_WC_PS; do
  if ! grep -q "^$key=-\?[0-9]" "$report"; then
    echo "synth: report lacks $key" >&2
    exit 1
  fi
done
for key in REG2REG IN2REG REG2OUT IN2OUT; do
  if ! grep -q "^WNS_${key}_PS=\(-\?[0-9]\|none\)" "$report"; then
    echo "synth: report lacks WNS_${key}_PS" >&2
    exit 1
  fi
done

# A block without registers has empty lists for register endpoints.
empty_ok=""
if grep -q '^WNS_REG2REG_PS=none$' "$report"; then
  empty_ok="REG2REG"
  if grep -q '^WNS_IN2REG_PS=none$' "$report"; then
    empty_ok="REG2REG UNITS"
  fi
fi
for section in PATHS REGISTERS REG2REG UNITS UNIT_CELLS; do
  if ! grep -q "^END_$section\$" "$report"; then
    echo "synth: report lacks section $section" >&2
    exit 1
  fi
  rows=$(sed -n "/^\(WORST_\)\?$section\$/,/^END_$section\$/p" "$report" |
    grep -vc '^WORST_\|^END_\|^UNIT_CELLS$\|^rank \|^unit ' || true)
  if [[ $rows -eq 0 && " $empty_ok " != *" $section "* ]]; then
    echo "synth: WORST_$section is empty" >&2
    exit 1
  fi
done

echo "synth: report in $report"
cat "$report"
