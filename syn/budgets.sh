#!/usr/bin/env bash
set -euo pipefail

if [[ $# -ne 2 ]]; then
  echo "usage: $0 SYNTH_HIER_DIR WORK_DIR" >&2
  exit 2
fi
: "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow scripts}"
export TMPDIR=/tmp
unset ZAM_BUDGET_SDC

results="$(cd "$1" && pwd)/results/asap7/zam_top/base"
mkdir -p "$2"
work=$(cd "$2" && pwd)
root=$(cd "$(dirname "$0")/.." && pwd)
netlist="$results/1_2_yosys.v"
rtlil="$results/1_1_yosys_canonicalize.rtlil"
for file in "$netlist" "$rtlil"; do
  if [[ ! -s "$file" ]]; then
    echo "budgets: $file is missing, run make synth-hier first" >&2
    exit 1
  fi
done

# SOURCE
# The netlist must be of the RTL of this tree. Its own tree must have the
# same rtl/ at HEAD and no RTL file newer than the netlist, and this tree must
# have no change in rtl/ since HEAD.
tree=$(git -C "$results" rev-parse --show-toplevel)
commit=$(git -C "$tree" rev-parse --short HEAD)
if [[ "$(git -C "$tree" rev-parse HEAD:rtl)" != "$(git -C "$root" rev-parse HEAD:rtl)" ]]; then
  echo "budgets: the netlist is from $tree at $commit, whose rtl/ differs from this tree" >&2
  exit 1
fi
if [[ -n "$(find "$tree/rtl" -newer "$netlist" -print -quit)" ]]; then
  echo "budgets: $tree/rtl has files newer than $netlist, run make synth-hier again" >&2
  exit 1
fi
if ! git -C "$root" diff --quiet HEAD -- rtl; then
  echo "budgets: rtl/ of this tree has uncommitted changes" >&2
  exit 1
fi
cp "$netlist" "$rtlil" "$work/"

# BUDGETS
libs=$(make -C "$work" -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" -s print-WC_LIB_FILES |
  sed -n 's/^WC_LIB_FILES: //p')
rm -rf "$work/out"
ZAM_LIBS="$libs" \
  ZAM_NETLIST="$work/1_2_yosys.v" \
  ZAM_RTLIL="$work/1_1_yosys_canonicalize.rtlil" \
  ZAM_SDC="$root/syn/constraints.sdc" \
  ZAM_UNITS="$root/syn/budget_units.txt" \
  ZAM_SOURCE="$commit" \
  ZAM_WORK="$work" \
  ZAM_OUT="$work/out" \
  sta -no_init -no_splash -exit "$root/syn/budgets.tcl" >"$work/budgets.log" 2>&1 || {
  grep -v '^Warning' "$work/budgets.log" | tail -n 20 >&2
  echo "budgets: failed, see $work/budgets.log" >&2
  exit 1
}
if grep -q '^Error' "$work/budgets.log"; then
  echo "budgets: STA reported an error, see $work/budgets.log" >&2
  exit 1
fi

# Files of units that left the list go as well.
mkdir -p "$root/syn/budgets"
rm -f "$root/syn/budgets/"*.sdc
cp "$work/out/"*.sdc "$root/syn/budgets/"
grep '^budget' "$work/budgets.log"
