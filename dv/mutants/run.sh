#!/usr/bin/env bash
# Runs each mutant against its test in a copy of the tree (dv/mutants/run.sh [build_dir] [unit...]).
set -uo pipefail

ROOT=$(cd "$(dirname "${BASH_SOURCE[0]}")/../.." && pwd)
TABLE=$ROOT/dv/mutants/mutants.tsv
WAIVERS=$ROOT/dv/mutants/waivers.tsv
SEARCH=40
export TMPDIR=${TMPDIR:-/tmp}
export MUTANT_TIMEOUT=${MUTANT_TIMEOUT:-1200}
jobs=${MUTANT_JOBS:-4}
((jobs > 4)) && jobs=4

# Copy of the tree without build output or git data
copy_tree() {
  local target=$1
  rm -rf "$target"
  mkdir -p "$target"
  if git -C "$ROOT" rev-parse --is-inside-work-tree >/dev/null 2>&1; then
    (cd "$ROOT" && git ls-files -z --cached --others --exclude-standard |
      while IFS= read -r -d '' path; do [ -e "$path" ] && printf '%s\0' "$path"; done |
      tar --null -T - -cf - | tar -xf - -C "$target")
  else
    (cd "$ROOT" && tar --exclude=./build --exclude=./.git -cf - . | tar -xf - -C "$target")
  fi
}

# A line of a test script's own output that only a failing run prints
FAILURE='(^|[^0-9])[1-9][0-9]* failed|^(seed [0-9]+: )?FAIL|Assertion failed|%Error|%Fatal'
# A test script shows the tail of its build log when the build fails. A build
# that fails after the changed module has elaborated, for example one stopped
# by the out-of-memory killer, is no kill.
BUILD_FAILURE='Verilator threw signal|Killed signal terminated program|%Error: Exiting due to|^make(\[[0-9]+\])?: \*\*\*'

# Folder of a script's output in the test run, as dv/run_all.sh names it
base_folder() {
  local name
  name=$(basename "$(dirname "$1")")
  [ "$name" = "dv" ] && name=top
  echo "${MUTANT_BASE:-}/$name"
}

# Runs a test in a copy, with a build folder inside the copy. The test is a
# script, optionally followed by its arguments (top-level test names).
# Prints "pass", "fail", "build error" or "timeout" and leaves the log in $3.
# A mutant run stops at the first failure line, which saves the later seeds
# of a unit, but only for a script whose passing output in the test run of
# this tree has no such line.
run_test() {
  local tree=$1 test=$2 log=$3 status script arguments pid early=0 base_log
  read -r script arguments <<<"$test"
  base_log=$(base_folder "$script")/run.log
  if [ "${4:-}" = stop ] && passed_in_test_run "$script" && [ -f "$base_log" ] &&
    ! grep -qE "$FAILURE" "$base_log"; then
    early=1
  fi
  # shellcheck disable=SC2086
  (cd "$tree" && exec setsid timeout -k 30 "$MUTANT_TIMEOUT" bash "$tree/$script" "$tree/build/test" $arguments) >"$log" 2>&1 &
  pid=$!
  while [ "$early" = 1 ] && kill -0 "$pid" 2>/dev/null; do
    if grep -qsE "$FAILURE" "$log"; then
      kill -- -"$pid" 2>/dev/null
      wait "$pid"
      echo "stopped at the first failure" >>"$log"
      if grep -qE "$BUILD_FAILURE" "$log"; then
        echo "build error"
      else
        echo fail
      fi
      return
    fi
    sleep 2
  done
  wait "$pid"
  status=$?
  if [ "$status" -eq 124 ] || [ "$status" -eq 137 ]; then
    echo timeout
  elif grep -qE "$BUILD_FAILURE" "$log"; then
    echo "build error"
  elif [ "$status" -eq 0 ] &&
    grep -E '^[0-9]+ passed, [0-9]+ failed$' "$log" | tail -n 1 | grep -q ' 0 failed$'; then
    echo pass
  else
    echo fail
  fi
}

# The module of the file elaborates with default warnings, its submodules
# found by file name.
elaborates() {
  local tree=$1 file=$2 scratch=$3
  mkdir -p "$scratch"
  verilator --lint-only --top-module "$(basename "$file" .sv)" --Mdir "$scratch" \
    -y "$tree/rtl" -y "$tree/rtl/lib" -y "$tree/dv/models" +libext+.sv \
    "$tree/rtl/zam_pkg.sv" "$tree/rtl/lib/zam_secded_pkg.sv" "$tree/$file" >"$scratch/lint.log" 2>&1
}

# A script that passed in the test run of this same tree (results.tsv in
# MUTANT_BASE, written by dv/run_all.sh) need not run again unchanged. A
# subset of the top-level tests passes when the whole list did.
passed_in_test_run() {
  local results=${MUTANT_BASE:-}/results.tsv
  [ -n "${MUTANT_BASE:-}" ] && [ -f "$results" ] || return 1
  awk -F'\t' -v script="$1" -v digest="$TREE_DIGEST" \
    '$1 == script && $2 == "pass" && $3 == digest { found = 1 } END { exit !found }' "$results"
}

# First line of a test log that says what failed
failure_note() {
  grep -m1 -E '^(seed [0-9]+: )?FAIL|Assertion failed|%Error|[1-9][0-9]* failed|ERROR|[Ww]atchdog|[Tt]imeout' "$1" |
    cut -c1-100
}

# ONE JOB
# "base TEST" runs a test on an unchanged copy, "row ID" runs one mutant. Each
# job writes "status<TAB>note" to its result file. A row is killed when its
# test fails, which includes a testbench cycle watchdog, and survives when it
# passes. A wall-clock timeout is no kill. A row whose changed module does not
# elaborate (no build) leaves the table, and so does a row whose old text is
# not found within 40 lines of its line number. When the unchanged module does
# not elaborate either, the tree is at fault and the row stays.
job() {
  local build=$1 what=$2 key=$3
  local work result
  if [ "$what" = base ]; then
    work=$build/base_$(echo "$key" | tr '/. ' '___')
    result=$work.result
    if [ ! -f "$ROOT/${key%% *}" ]; then
      printf 'fail\tmissing\n' >"$result"
      return
    fi
    if passed_in_test_run "${key%% *}"; then
      printf 'pass\tpassed in %s on this tree\n' "$MUTANT_BASE" >"$result"
      return
    fi
    copy_tree "$work"
    printf '%s\t\n' "$(run_test "$work" "$key" "$work.log")" >"$result"
    [ "${MUTANT_KEEP:-0}" = 1 ] || rm -rf "$work"
    return
  fi

  local id unit file line kind old new test
  IFS=$'\t' read -r id unit file line kind old new test < <(awk -F'\t' -v id="$key" '$1 == id' "$TABLE")
  work=$build/$id
  result=$work.result
  copy_tree "$work"

  local found=""
  if [ -f "$work/$file" ]; then
    found=$(OLD="$old" awk -v at="$line" -v span="$SEARCH" '
      function trim(text) { sub(/^[ \t]+/, "", text); sub(/[ \t\r]+$/, "", text); return text }
      NR >= at - span && NR <= at + span && trim($0) == ENVIRON["OLD"] {
        distance = NR > at ? NR - at : at - NR
        if (best == "" || distance < best_distance) { best = NR; best_distance = distance }
      }
      END { print best }' "$work/$file")
  fi
  if [ -z "$found" ]; then
    printf 'line gone\tno "%s" within %s lines\n' "$(cut -c1-40 <<<"$old")" "$SEARCH" >"$result"
    rm -rf "$work"
    return
  fi

  if ! elaborates "$work" "$file" "$work.lint"; then
    printf 'tree does not build\t%s unchanged\n' "$file" >"$result"
    rm -rf "$work"
    return
  fi
  rm -rf "$work.lint"
  NEW="$new" awk -v at="$found" '
    NR == at { match($0, /^[ \t]*/); print substr($0, 1, RLENGTH) ENVIRON["NEW"]; next }
    { print }' "$work/$file" >"$work/$file.changed" && mv "$work/$file.changed" "$work/$file"
  if ! elaborates "$work" "$file" "$work.lint"; then
    printf 'no build\t%s\n' "$(grep -m1 '%' "$work.lint/lint.log" | cut -c1-100)" >"$result"
    rm -rf "$work"
    return
  fi
  rm -rf "$work.lint"

  if [ ! -f "$work/${test%% *}" ]; then
    printf 'no test\t%s missing\n' "${test%% *}" >"$result"
    rm -rf "$work"
    return
  fi
  local moved=""
  [ "$found" -ne "$line" ] && moved="now line $found, "
  case $(run_test "$work" "$test" "$work.log" stop) in
    pass) printf 'survived\t%s\n' "${moved%, }" >"$result" ;;
    fail) printf 'killed\t%s%s\n' "$moved" "$(failure_note "$work.log")" >"$result" ;;
    "build error") printf 'build error\t%s%s\n' "$moved" "$(grep -m1 -E "$BUILD_FAILURE" "$work.log" | cut -c1-100)" >"$result" ;;
    *) printf 'timeout\t%safter %ss\n' "$moved" "$MUTANT_TIMEOUT" >"$result" ;;
  esac
  [ "${MUTANT_KEEP:-0}" = 1 ] || rm -rf "$work"
}

# Mutant builds compile the Verilator output without optimisation, because
# the build takes longer than the runs after it. MAKEFLAGS carries this into
# the make that Verilator starts, and a script that sets its own level keeps it.
if [ "${1:-}" = --job ]; then
  export MAKEFLAGS="${MAKEFLAGS:+$MAKEFLAGS }OPT_FAST=-O0"
  export ZAM_TEST_OPT=${ZAM_TEST_OPT:--O0}
  TREE_DIGEST=${TREE_DIGEST:-$(bash "$ROOT/dv/mutants/digest.sh" "$ROOT")}
  job "$2" "$3" "${*:4}"
  exit 0
fi

# SELECTION
build=${1:-$ROOT/build/mutants}
shift || true
mkdir -p "$build"
build=$(cd "$build" && pwd)
rm -f "$build"/*.result

if [ ! -f "$TABLE" ]; then
  echo "missing $TABLE"
  echo "0 passed, 1 failed"
  exit 1
fi
selected=$(awk -F'\t' -v units="$*" '
  BEGIN { n = split(units, list, " "); for (i = 1; i <= n; i++) wanted[list[i]] = 1 }
  $1 ~ /^M[0-9]+$/ && (n == 0 || ($2 in wanted)) { print $1 "\t" $8 }' "$TABLE")
for unit in "$@"; do
  awk -F'\t' -v unit="$unit" '$2 == unit { found = 1 } END { exit !found }' "$TABLE" ||
    echo "note: unit $unit has no rows"
done
if [ -z "$selected" ]; then
  echo "no rows selected"
  echo "0 passed, 1 failed"
  exit 1
fi

# Waivers: at most two, each with a reason
broken=0
waived=$(awk -F'\t' 'NR > 1 && $1 != "" && $1 !~ /^#/ { print $1 }' "$WAIVERS" 2>/dev/null)
if [ ! -f "$WAIVERS" ]; then
  echo "missing $WAIVERS"
  broken=1
elif [ "$(echo -n "$waived" | grep -c .)" -gt 2 ] ||
  awk -F'\t' 'NR > 1 && $1 != "" && $1 !~ /^#/ && $2 == "" { bad = 1 } END { exit !bad }' "$WAIVERS"; then
  echo "waivers.tsv: more than two waivers, or a waiver without a reason"
  broken=1
fi

# RUN
TREE_DIGEST=$(bash "$ROOT/dv/mutants/digest.sh" "$ROOT")
export TREE_DIGEST MUTANT_BASE
# Compiled objects and lib binaries are kept by content, so the test run's
# store serves here too.
export ZAM_OBJ_CACHE=${ZAM_OBJ_CACHE:-${MUTANT_BASE:-$build}/objcache}
export OBJCACHE="bash $ROOT/dv/objcache.sh"
# Rows whose test took longest in the test run start first, so that no long
# job is left alone at the end.
rows=$(while IFS=$'\t' read -r id test; do
  seconds=$(cat "$(base_folder "${test%% *}")/seconds" 2>/dev/null || echo 0)
  printf '%s\t%s\n' "$seconds" "$id"
done <<<"$selected" | sort -s -t$'\t' -k1,1nr | cut -f2)
# One unchanged run per script, with every top-level test that a row names
tests=$(cut -f2 <<<"$selected" | awk '
  { script = $1; if (!(script in seen)) { seen[script] = 1; order[++n] = script }
    for (i = 2; i <= NF; i++) if (!((script, $i) in named)) { named[script, $i] = 1; names[script] = names[script] " " $i } }
  END { for (i = 1; i <= n; i++) print order[i] names[order[i]] }' | sort)
echo "$(grep -c . <<<"$rows") mutants and $(grep -c . <<<"$tests") unchanged runs, $jobs at a time"
{
  sed 's/^/base /' <<<"$tests"
  sed 's/^/row /' <<<"$rows"
} | xargs -P "$jobs" -L 1 bash "${BASH_SOURCE[0]}" --job "$build"

# REPORT
# A row in waivers.tsv counts as passed whatever its result. A kill by a test
# that also fails on the unchanged tree is no kill.
passed=0
failed=$broken
gone=()
while IFS= read -r test; do
  base=$build/base_$(echo "$test" | tr '/. ' '___').result
  IFS=$'\t' read -r status note 2>/dev/null <"$base" || status=
  if [ "$status" = pass ]; then
    echo "unchanged $test: pass${note:+, $note}"
  else
    echo "unchanged $test: ${status:-no result}"
  fi
done <<<"$tests"
while IFS=$'\t' read -r id test; do
  IFS=$'\t' read -r unit file line <<<"$(awk -F'\t' -v id="$id" '$1 == id { print $2 "\t" $3 "\t" $4 }' "$TABLE")"
  note=""
  IFS=$'\t' read -r status note 2>/dev/null <"$build/$id.result" || status="no result"
  base_test=$(grep -m1 -E "^${test%% *}( |$)" <<<"$tests")
  base_status=$(cut -f1 "$build/base_$(echo "$base_test" | tr '/. ' '___').result" 2>/dev/null)
  if [ "$status" = killed ] && [ "$base_status" != pass ]; then
    status="test fails unchanged"
  fi
  verdict=failed
  [ "$status" = killed ] && verdict=passed
  if grep -qx "$id" <<<"$waived"; then
    verdict=passed
    status="$status, waived"
  fi
  if [ "$verdict" = passed ]; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
  fi
  printf '%-4s %-12s %-34s %-22s %s\n' "$id" "$unit" "$file:$line" "$status" "${note:-}"
  case $status in
    "line gone" | "no build") gone+=("$id") ;;
  esac
done <<<"$selected"

# A row whose line is gone or that no longer builds leaves the table, and its
# reason goes into removed.tsv.
if [ "${#gone[@]}" -gt 0 ]; then
  echo "to remove, with the reason in dv/mutants/removed.tsv: ${gone[*]}"
fi

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
