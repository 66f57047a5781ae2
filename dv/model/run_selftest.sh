#!/usr/bin/env bash
set -u
repo=$(cd "$(dirname "$0")/../.." && pwd)
build=${1:-$repo/build/model}
mkdir -p "$build"
export TMPDIR=/tmp
model=$repo/dv/model
passed=0
failed=0

note() {
  echo "$1 $2"
  if [ "$1" = PASS ]; then passed=$((passed + 1)); else failed=$((failed + 1)); fi
}

# C BUILD
if gcc -std=c11 -O2 -g -Wall -Wextra -o "$build/zam_ref_selftest" \
    "$model/zam_ref.c" "$model/zam_ref_selftest.c"; then
  note PASS "self-test builds as C"
else
  note FAIL "self-test builds as C"
fi

# C++ BUILD
# Verilator compiles the DPI sources with its C++ compiler.
vlroot=$(verilator --getenv VERILATOR_ROOT 2> /dev/null)
if [ -n "$vlroot" ] && [ -f "$vlroot/include/vltstd/svdpi.h" ] &&
  g++ -x c++ -std=c++17 -fsyntax-only -Wall -Wextra -I"$vlroot/include/vltstd" -I"$model" \
    "$model/zam_ref.c" "$model/zam_ref_dpi.c"; then
  note PASS "model and DPI layer compile as C++"
else
  note FAIL "model and DPI layer compile as C++ (needs verilator for svdpi.h)"
fi

# SELF-TEST
if [ -x "$build/zam_ref_selftest" ]; then
  "$build/zam_ref_selftest" "$repo/dv/tests/cases" | tee "$build/selftest.log"
  status=${PIPESTATUS[0]}
  last=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$build/selftest.log" | tail -n 1)
  if [ -n "$last" ]; then
    passed=$((passed + $(cut -d' ' -f1 <<< "$last")))
    failed=$((failed + $(cut -d' ' -f3 <<< "$last")))
  fi
  if [ -z "$last" ] || { [ "$status" -ne 0 ] && [ "$(cut -d' ' -f3 <<< "$last")" -eq 0 ]; }; then
    note FAIL "self-test ran to its result line (exit $status)"
  fi
else
  note FAIL "self-test ran"
fi

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
