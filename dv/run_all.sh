#!/usr/bin/env bash
# Runs each test script given, each in its own build folder, and counts a
# script as passed when its closing "N passed, N failed" line shows no
# failure and it exits 0. A script that is missing, crashes or prints no
# closing line counts as failed.
set -u
build=$1
shift
total_pass=0
total_fail=0
broken=0
for script in "$@"; do
  name=$(basename "$(dirname "$script")")
  [ "$name" = "dv" ] && name=top
  [ "$name" = "model" ] && name=model
  out="$build/$name"
  mkdir -p "$out"
  log="$out/run.log"
  if [ ! -f "$script" ]; then
    echo "FAIL $script: missing"
    broken=$((broken + 1))
    continue
  fi
  echo "== $script"
  bash "$script" "$(realpath "$out")" > "$log" 2>&1
  status=$?
  last=$(grep -E '^[A-Za-z]*:? ?[0-9]+ passed, [0-9]+ failed' "$log" | tail -n 1)
  grep -E '^(PASS|FAIL|KNOWN)' "$log" | sed 's/^/   /'
  if [ -z "$last" ]; then
    echo "FAIL $script: no result line (exit $status), see $log"
    tail -n 20 "$log"
    broken=$((broken + 1))
    continue
  fi
  pass=$(grep -oE '[0-9]+ passed' <<< "$last" | grep -oE '[0-9]+')
  fail=$(grep -oE '[0-9]+ failed' <<< "$last" | grep -oE '[0-9]+')
  echo "   $last (exit $status)"
  if [ "$status" -ne 0 ] || [ "$fail" -ne 0 ]; then
    echo "FAIL $script"
    tail -n 20 "$log"
    total_fail=$((total_fail + 1))
  else
    echo "PASS $script ($pass checks)"
    total_pass=$((total_pass + 1))
  fi
done
total_fail=$((total_fail + broken))
echo "$total_pass passed, $total_fail failed"
[ "$total_fail" -eq 0 ]
