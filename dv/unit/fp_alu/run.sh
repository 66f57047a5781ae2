#!/usr/bin/env bash
set -u

root=$(cd "$(dirname "${BASH_SOURCE[0]}")/../../.." && pwd)
build=${1:-build/unit/fp_alu}
seeds=${FP_ALU_SEEDS:-"1 2 3"}
export TMPDIR=${TMPDIR:-/tmp}
source "$root/dv/coverage/flags.sh"

mkdir -p "$build"
build=$(cd "$build" && pwd)

sources=(
  "$root/rtl/zam_pkg.sv"
  "$root/rtl/lib/zam_prio_arb.sv"
  "$root/rtl/lib/zam_find_first.sv"
  "$root/rtl/zam_fp_alu.sv"
  "$root/rtl/chk/zam_fp_alu_chk.sv"
  "$root/dv/unit/fp_alu/zam_fp_alu_tb.sv"
)

# The seeds run in seconds, so the C++ is compiled without optimisation.
if ! verilator --binary --timing --assert \
  --x-initial unique --x-assign unique -MAKEFLAGS OPT_FAST=-O0 \
  -Wno-fatal "${coverage_build[@]}" --top-module zam_fp_alu_tb \
  -Mdir "$build/obj" -o zam_fp_alu_tb -j "$(nproc)" \
  "${sources[@]}" >"$build/build.log" 2>&1; then
  tail -n 30 "$build/build.log"
  echo "0 passed, 1 failed"
  exit 1
fi

passed=0
failed=0

# Vector files against softfloatpy and the exact reference
if "${ZAM_PYTHON:-python3}" "$root/dv/tests/cases/fp_gen_vectors.py" --check >"$build/vectors.log" 2>&1; then
  passed=$((passed + 1))
  echo "vector files: regenerated, cross-checked and unchanged"
else
  tail -n 5 "$build/vectors.log"
  failed=$((failed + 1))
fi

for seed in $seeds; do
  log="$build/run_seed$seed.log"
  "$build/obj/zam_fp_alu_tb" +verilator+rand+reset+2 +verilator+seed+"$seed" \
    +vectors="$root/dv/tests/cases" $(coverage_file fp_alu-seed$seed) >"$log" 2>&1
  status=$?
  summary=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$log" | tail -n 1)
  grep -E 'ERROR|Error|Assertion' "$log" | head -n 20
  if [[ -z "$summary" ]]; then
    echo "seed $seed: no summary, exit status $status"
    failed=$((failed + 1))
    continue
  fi
  echo "seed $seed: $summary"
  run_passed=${summary%% passed*}
  run_failed=${summary#*, }
  run_failed=${run_failed%% failed}
  passed=$((passed + run_passed))
  failed=$((failed + run_failed))
  if [[ $status -ne 0 && $run_failed -eq 0 ]]; then
    failed=$((failed + 1))
  fi
done

echo "$passed passed, $failed failed"
[[ $failed -eq 0 ]]
