#!/bin/bash
# Runs the fill engine harness on copies of the RTL with planted faults, into the build folder given as $1.
set -u

build=${1:?usage: planted.sh BUILD_DIR}
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
limit=${ZAM_PLANTED_TIMEOUT:-900}
mkdir -p "$build"
build=$(cd "$build" && pwd)
export TMPDIR=/tmp

for tool in sby yosys yosys-smtbmc bitwuzla; do
  if ! command -v "$tool" >/dev/null; then
    echo "FAIL planted: $tool not found"
    exit 1
  fi
done

# FAULTS
# Each row holds the fault name, the file, the original text, the planted
# text, the sby mode and depth, the harness parameters and the check that
# must fail, separated by @. The original text must occur exactly once.
faults=(
  "table_not_blocking@zam_fill_table.sv@assign commit_blocked_o = commit_hit;@assign commit_blocked_o = 1'b0;@prove 1@-G STEP=5 -G GROUP=0@h_table"
  "pick_keeps_pending@zam_fill_mshr.sv@pending_q[pick_slot] <= 1'b0;@pending_q[pick_slot] <= 1'b1;@bmc 8@-G CHECK_ALL=1@h_pending"
  "move_keeps_candidate@zam_fill_mshr.sv@end else if (move || candidate_recalled) begin@end else if (candidate_recalled) begin@bmc 8@-G CHECK_ALL=1@h_candidate"
)

sources=(
  zam_pkg.sv lib/zam_prio_arb.sv lib/zam_find_first.sv lib/zam_rr_arb.sv lib/zam_fifo.sv
  zam_fill_victim.sv zam_fill_match.sv zam_fill_table.sv zam_fill_mshr.sv
)

run_fault() {
  local name=$1 file=$2 original=$3 planted=$4 mode=$5 parameters=$6 check=$7
  local dir=$build/$name
  rm -rf "$dir"
  mkdir -p "$dir/rtl/lib"
  for source in "${sources[@]}"; do
    cp "$root/rtl/$source" "$dir/rtl/$source"
  done

  # PLANT
  local count
  count=$(grep -cF -- "$original" "$dir/rtl/$file")
  if [ "$count" -ne 1 ]; then
    echo "FAIL $name: the original text occurs $count times in $file"
    return 1
  fi
  ORIGINAL=$original PLANTED=$planted perl -pi -e 's/\Q$ENV{ORIGINAL}\E/$ENV{PLANTED}/' "$dir/rtl/$file"
  if ! grep -qF -- "$planted" "$dir/rtl/$file"; then
    echo "FAIL $name: fault not planted in $file"
    return 1
  fi

  # RUN
  # A bounded run asserts every check of the harness from reset, so the
  # checks that fail first name the rule that the fault breaks. A proof run
  # is the run of the helper that the fault breaks.
  {
    printf '[options]\nmode %s\ndepth %s\n\n[engines]\nsmtbmc bitwuzla\n\n[script]\n' $mode
    printf 'read_slang --no-implicit-memories %s --top zam_fill_fv %s zam_fill_fv.sv\n' \
      "$parameters" "$(printf '%s ' "${sources[@]##*/}")"
    printf 'prep -top zam_fill_fv\n\n[files]\n'
    for source in "${sources[@]}"; do
      echo "$dir/rtl/$source"
    done
    echo "$here/zam_fill_fv.sv"
  } >"$dir/planted.sby"

  (cd "$dir" && timeout "$limit" sby -f -d "$dir/run" "$dir/planted.sby" >"$dir/run.log" 2>&1)
  local rc=$?
  local status
  status=$(awk '{print $1; exit}' "$dir/run/status" 2>/dev/null || true)
  local failures
  failures=$(grep -E 'Assert failed in zam_fill_fv|failed assertion' "$dir/run.log")
  local step
  step=$(grep -oE 'Checking assertions in step [0-9]+' "$dir/run.log" | tail -1 | awk '{print $NF}')
  if [ "$rc" = 124 ]; then
    echo "FAIL $name: time-out after $limit s, see $dir/run.log"
    return 1
  fi
  # A failed induction step leaves a proof run UNKNOWN rather than FAIL.
  local caught=0
  case "${mode% *}:$status" in
    bmc:FAIL | prove:FAIL | prove:UNKNOWN) caught=1 ;;
  esac
  if [ "$caught" -eq 0 ] || [ -z "$failures" ]; then
    echo "FAIL $name: the fault was not caught (${status:-no status}), see $dir/run.log"
    return 1
  fi
  if ! grep -qw -- "$check" <<<"$failures"; then
    echo "FAIL $name: $check did not fail, see $dir/run.log"
    grep -oE 'Assert failed in zam_fill_fv: .*' <<<"$failures" | sort -u
    return 1
  fi
  if [ "${mode% *}" = bmc ]; then
    echo "PASS $name: $check fails at step ${step:-?} of a trace from reset"
  else
    echo "PASS $name: $check fails in the induction step"
  fi
}

passed=0
failed=0
for row in "${faults[@]}"; do
  IFS=@ read -r name file original planted mode parameters check <<<"$row"
  if run_fault "$name" "$file" "$original" "$planted" "$mode" "$parameters" "$check"; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
  fi
done

echo "$passed caught, $failed missed"
[ "$failed" -eq 0 ]
