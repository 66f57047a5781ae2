#!/bin/bash
# Runs every proof in this folder, one per core, into the build folder given as $1.
set -u

build=${1:?usage: run.sh BUILD_DIR}
here=$(cd "$(dirname "$0")" && pwd)
limit=${ZAM_FORMAL_TIMEOUT:-420}
jobs=${ZAM_FORMAL_JOBS:-$(nproc)}
known=$here/known_failures.txt
mkdir -p "$build"
build=$(cd "$build" && pwd)
export TMPDIR=/tmp

# TOOLS
for tool in sby yosys yosys-abc yosys-smtbmc yices-smt2 bitwuzla; do
  if ! command -v "$tool" >/dev/null; then
    echo "FAIL formal: $tool not found"
    echo "0 passed, 1 failed"
    exit 1
  fi
done

# PROOFS
mapfile -t proofs < <(cd "$here" && ls *.sby | sed 's/\.sby$//')
if [ "${#proofs[@]}" -eq 0 ]; then
  echo "FAIL formal: no proofs found"
  echo "0 passed, 1 failed"
  exit 1
fi

# Start the longest proofs first, so that a short one finishes the run. The
# list only sets the order, and every other proof follows in name order.
longest=(fill_table fill_wait_line fill_path fill_block_lower fill_block_upper fill_line_entry fill_owed)
order=()
for name in "${longest[@]}"; do
  [ -f "$here/$name.sby" ] && order+=("$name")
done
for name in "${proofs[@]}"; do
  [[ " ${order[*]} " == *" $name "* ]] || order+=("$name")
done

if ! [[ $jobs =~ ^[1-9][0-9]*$ ]]; then
  echo "FAIL formal: job count '$jobs' is not a positive number"
  echo "0 passed, 1 failed"
  exit 1
fi
echo "formal: ${#order[@]} proofs, $jobs at a time"

run_one() {
  local name=$1
  cd "$here" && timeout "$limit" sby -f -d "$build/$name" "$name.sby" >"$build/$name.log" 2>&1
  echo $? >"$build/$name.rc"
}

running=0
for name in "${order[@]}"; do
  rm -f "$build/$name.rc"
  run_one "$name" &
  running=$((running + 1))
  if [ "$running" -ge "$jobs" ]; then
    wait -n
    running=$((running - 1))
  fi
done
wait
echo "formal: proofs done after $SECONDS s"

# REPORT
# Only a PASS from sby with exit 0 counts. A time-out, an error or an
# undecided proof is a failure.
report=$build/report.txt
passed=0
failed=0
printf '%-18s %-16s %-8s %-24s %s\n' proof engine result depth seconds >"$report"
for name in "${proofs[@]}"; do
  sby_file=$here/$name.sby
  engine=$(awk '/^\[engines\]/ {getline; print; exit}' "$sby_file")
  depth=$(awk '$1 == "depth" {print $2}' "$sby_file")
  rc=$(cat "$build/$name.rc" 2>/dev/null || echo missing)
  status=$(awk '{print $1; exit}' "$build/$name/status" 2>/dev/null || true)
  seconds=$(grep -oE 'Elapsed clock time \[H:MM:SS \(secs\)\]: [0-9:]+ \(([0-9]+)\)' "$build/$name.log" \
    | grep -oE '\([0-9]+\)' | tr -d '()' | tail -1)
  kind="no proof"
  if grep -q 'successful proof by k-induction' "$build/$name.log"; then
    kind="k-induction, k=$depth"
  elif grep -q 'successful proof by PDR' "$build/$name.log"; then
    kind=unbounded
  fi
  [ "$rc" = 124 ] && status=TIMEOUT
  [ -z "$status" ] && status=ERROR
  if [ "$rc" = 0 ] && [ "$status" = PASS ] && [ "$kind" != "no proof" ]; then
    passed=$((passed + 1))
    echo "PASS $name ($kind, ${seconds:-?} s)"
  elif grep -qE "^$name( |$)" "$known" 2>/dev/null; then
    echo "KNOWN $name: $status (exit $rc), see $build/$name.log"
  else
    failed=$((failed + 1))
    echo "FAIL $name: $status (exit $rc), see $build/$name.log"
    grep -E 'failed assertion|ERROR|error:' "$build/$name.log" | head -5
  fi
  printf '%-18s %-16s %-8s %-24s %s\n' "$name" "$engine" "$status" "$kind" "${seconds:-?}" >>"$report"
done

cat "$report"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
