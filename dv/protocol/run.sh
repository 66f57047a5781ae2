#!/usr/bin/env bash
set -uo pipefail

here=$(cd "$(dirname "$0")" && pwd)
out=${1:-build/protocol}
limit=300
passed=0
failed=0

for tool in rumur cc sed grep timeout; do
  if ! command -v "$tool" >/dev/null 2>&1; then
    echo "FAIL: $tool not found (apt-get install rumur)" >&2
    echo "0 passed, 1 failed"
    exit 1
  fi
done
mkdir -p "$out" || exit 1

fail() {
  echo "FAIL $1: $2" >&2
  failed=$((failed + 1))
}

# check NAME MODEL DEADLOCK SWITCH EXPECTED
# SWITCH "-" runs the design, which must show no error and hit every cover.
# Otherwise SWITCH is set false and the run must stop on an error matching
# EXPECTED (extended regular expression). Threads race to the first error,
# so a switch with two counterexamples of one depth lists both.
check() {
  local name=$1 model=$2 deadlock=$3 switch=$4 expected=$5
  local src=$out/$name.m log=$out/$name.log
  local rc start secs result found

  cp "$here/$model" "$src" || { fail "$name" "cannot copy $model"; return; }
  if [ "$switch" != - ]; then
    if ! grep -q "^  $switch: true;" "$src"; then
      fail "$name" "switch $switch not found in $model"
      return
    fi
    sed -i "s/^  $switch: true;/  $switch: false;/" "$src"
  fi

  if ! rumur --deadlock-detection "$deadlock" --output "$out/$name.c" "$src" \
      >"$out/$name.rumur.log" 2>&1; then
    fail "$name" "rumur failed, see $out/$name.rumur.log"
    return
  fi
  if ! cc -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread >"$out/$name.cc.log" 2>&1; then
    fail "$name" "cc failed, see $out/$name.cc.log"
    return
  fi

  start=$(date +%s)
  timeout "$limit" "$out/$name" >"$log" 2>&1
  rc=$?
  secs=$(($(date +%s) - start))
  if [ "$rc" -eq 124 ]; then
    fail "$name" "no result within $limit s"
    return
  fi
  result=$(grep -oE '[0-9]+ states, [0-9]+ rules fired' "$log" | tail -n 1)
  if [ -z "$result" ]; then
    fail "$name" "no state count in $log (exit $rc)"
    return
  fi

  if [ "$switch" = - ]; then
    if [ "$rc" -ne 0 ] || ! grep -q 'No error found' "$log"; then
      fail "$name" "$(grep -A2 'error trace for' "$log" | sed -n 3p | sed 's/^[[:space:]]*//'), see $log"
    elif grep -q 'not hit' "$log"; then
      fail "$name" "cover not hit: $(grep 'not hit' "$log" | head -n 1 | sed 's/^[[:space:]]*//')"
    else
      echo "PASS $name: no error, $result in $secs s"
      passed=$((passed + 1))
    fi
  else
    found=$(grep -A2 'error trace for' "$log" | sed -n 3p \
      | sed -e 's/^[[:space:]]*//' -e 's/^Assertion failed: [^ ]*: //')
    if [ "$rc" -ne 0 ] && echo "$found" | grep -qE "$expected"; then
      echo "PASS $name: $switch false fails with \"$found\" after $result"
      passed=$((passed + 1))
    else
      fail "$name" "$switch false did not fail with \"$expected\", see $log"
    fi
  fi
}

line=zam_line_protocol.m
pipe=zam_pipeline.m

check line_protocol "$line" stuck - -
check pipeline "$pipe" stuttering - -

check line_recall_holds_read "$line" stuck RECALL_HOLDS_READ 'invariant "home node knows the holder" failed'
check line_first_pass_owed "$line" stuck FIRST_PASS_OWED 'acquisition ended without an op'
check pipe_recall_holds_read "$pipe" stuttering RECALL_HOLDS_READ 'invariant "home node knows the holder" failed'
check pipe_first_pass_owed "$pipe" stuttering FIRST_PASS_OWED 'acquisition ended without a pass'
check pipe_owed_at_last_beat "$pipe" stuttering OWED_AT_LAST_BEAT 'write-back (of a slot without line data|carries stale or foreign data)'
check pipe_passes_make_way_busy "$pipe" stuttering PASSES_MAKE_WAY_BUSY 'write-back carries stale or foreign data'
check pipe_fill_waits_for_readout "$pipe" stuttering FILL_WAITS_FOR_READOUT 'write-back carries stale or foreign data'
check pipe_victim_enters_table "$pipe" stuttering VICTIM_ENTERS_TABLE 'unexpected ReadUnique|not present while the home node sees the unit holding the line'
check pipe_release_clash_retries "$pipe" stuttering RELEASE_CLASH_RETRIES 'invariant "a linked op has a slot" failed'
check pipe_refill_at_release "$pipe" stuttering REFILL_AT_RELEASE 'invariant "a linked op has a slot" failed'
check pipe_issue_waits_for_release "$pipe" stuttering ISSUE_WAITS_FOR_RELEASE 'invariant "no readout or fill write under passes" failed|pass on a slot without line data'
check pipe_choice_before_recall "$pipe" stuttering CHOICE_BEFORE_RECALL 'invariant "a draining recall holds its line" failed'
check pipe_ack_sees_new_recall "$pipe" stuttering ACK_SEES_NEW_RECALL 'invariant "a waiting recall has a write-back to come" failed|^deadlock$'

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
