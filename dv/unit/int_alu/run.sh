#!/usr/bin/env bash
# Lint, elaboration and random test of the integer atomic ALU.
set -u

build=${1:-build/unit/int_alu}
root=$(cd "$(dirname "${BASH_SOURCE[0]}")/../../.." && pwd)
export TMPDIR=/tmp
source "$root/dv/coverage/flags.sh"
seeds=${INT_ALU_SEEDS:-"1 2"}

mkdir -p "$build"
build=$(cd "$build" && pwd)
passed=0
failed=0

record() {
  if [ "$2" -eq 0 ]; then
    passed=$((passed + 1))
    echo "PASS $1"
  else
    failed=$((failed + 1))
    echo "FAIL $1"
  fi
}

for tool in verilator slang yosys; do
  command -v "$tool" >/dev/null || { echo "missing $tool"; echo "0 passed, 1 failed"; exit 1; }
done

# Warnings raised inside the shared package belong to its owner and are left out here.
lint_clean() {
  ! grep -E '^%(Warning|Error)' "$1" | grep -v 'zam_pkg.sv' | grep -v 'Exiting due to' | grep -q .
}

rtl=("$root/rtl/zam_pkg.sv" "$root/rtl/zam_int_alu.sv")
chk=("$root/rtl/chk/zam_int_alu_chk.sv")

# LINT AND ELABORATION
verilator --lint-only -Wall -Wno-UNUSEDPARAM --top-module zam_int_alu "${rtl[@]}" \
  >"$build/lint.verilator" 2>&1
lint_clean "$build/lint.verilator"
record "verilator lint zam_int_alu" $?
verilator --lint-only -Wall -Wno-UNUSEDPARAM --top-module zam_int_alu "${rtl[@]}" "${chk[@]}" \
  >"$build/lint_chk.verilator" 2>&1
lint_clean "$build/lint_chk.verilator"
record "verilator lint zam_int_alu_chk" $?
slang -q --top zam_int_alu "${rtl[@]}" "${chk[@]}" >"$build/lint.slang" 2>&1
record "slang zam_int_alu" $?
yosys -q -l "$build/elab.yosys" -p "read_slang ${rtl[*]} --top zam_int_alu; \
  hierarchy -top zam_int_alu; proc; check -assert" >/dev/null 2>&1
record "yosys elab zam_int_alu" $?

# RANDOM TEST
# Both seeds run in seconds. The C++ is compiled at -Og, because at -O0 the
# runs take longer than the build saves.
if verilator --binary --timing --assert --x-initial unique --x-assign unique -j 3 \
  -MAKEFLAGS OPT_FAST=-Og "${coverage_build[@]}" --top-module tb_int_alu --Mdir "$build/obj" "${rtl[@]}" "${chk[@]}" \
  "$root/dv/unit/int_alu/tb_int_alu.sv" >"$build/build.log" 2>&1; then
  for seed in $seeds; do
    "$build/obj/Vtb_int_alu" +verilator+rand+reset+2 +verilator+seed+"$seed" \
      $(coverage_file int_alu-seed$seed) >"$build/run_seed$seed.log" 2>&1
    status=$?
    result=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$build/run_seed$seed.log" | tail -1)
    [ $status -eq 0 ] && [ -n "$result" ] && [ "${result#*passed, }" = "0 failed" ]
    record "tb_int_alu seed $seed: ${result:-no result line}" $?
  done
else
  tail -n 20 "$build/build.log"
  record "tb_int_alu build" 1
fi

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
