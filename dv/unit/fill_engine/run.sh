#!/usr/bin/env bash
# Builds and runs the fill engine unit test in the build folder given.
set -euo pipefail
build=${1:?build folder}
root=$(cd "$(dirname "$0")/../../.." && pwd)
export TMPDIR=/tmp
mkdir -p "$build"
cd "$build"
source "$root/dv/coverage/flags.sh"
optimisation=${ZAM_TEST_OPT:--O1}
seeds=${ZAM_FILL_SEEDS:-1 2 3}
length=${ZAM_FILL_LENGTH:-1}

# BUILD
# Only the code that runs every cycle is optimised, and a mutant run sets
# ZAM_TEST_OPT to -O0 because its test stops at the first failure.
verilator --binary --timing --assert -j "$(nproc)" \
  -Wno-DECLFILENAME -Wno-BLKSEQ -Wno-INITIALDLY \
  -Wno-UNOPTFLAT \
  --x-initial unique --x-assign unique "${coverage_build[@]}" \
  -MAKEFLAGS OPT_FAST="$optimisation" -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O0 \
  --top-module tb_fill_engine --Mdir obj_fill_engine -o tb_fill_engine -I"$root/dv/unit/fill_engine" \
  "$root/rtl/zam_pkg.sv" \
  "$root/rtl/zam_victim_if.sv" "$root/rtl/zam_dir_if.sv" \
  "$root/rtl/zam_bank_if.sv" "$root/rtl/zam_residency_if.sv" \
  "$root/rtl/lib/zam_prio_arb.sv" "$root/rtl/lib/zam_find_first.sv" \
  "$root/rtl/lib/zam_rr_arb.sv" "$root/rtl/lib/zam_fifo.sv" \
  "$root/rtl/zam_fill_age.sv" "$root/rtl/zam_fill_victim.sv" "$root/rtl/zam_fill_match.sv" \
  "$root/rtl/zam_fill_table.sv" \
  "$root/rtl/zam_fill_mshr.sv" "$root/rtl/zam_fill_stage.sv" \
  "$root/rtl/zam_fill_wb_stage.sv" "$root/rtl/zam_fill_wb_lanes.sv" \
  "$root/rtl/zam_fill_poison.sv" \
  "$root/rtl/zam_fill_engine.sv" \
  "$root/rtl/chk/zam_handshake_chk.sv" "$root/rtl/chk/zam_fifo_chk.sv" \
  "$root/rtl/chk/zam_rr_arb_chk.sv" "$root/rtl/chk/zam_fill_engine_chk.sv" \
  "$root/rtl/chk/zam_fill_poison_chk.sv" \
  "$root/dv/unit/fill_engine/tb_fill_engine.sv" > build.log 2>&1 || {
  tail -n 40 build.log
  echo "0 passed, 1 failed"
  exit 1
}

# RUN
# The summary and every failure are printed as they come, so a mutant run can
# stop at the first one.
total_pass=0
total_fail=0
for seed in $seeds; do
  set +e
  ./obj_fill_engine/tb_fill_engine +verilator+rand+reset+2 +verilator+seed+$seed +seed=$seed +length="$length" \
    $(coverage_file fill_engine-seed$seed) 2>&1 | tee "run_$seed.log" |
    grep --line-buffered -E 'miss stream|paired|grants|forced|poison reports|FAIL|Assertion|passed' |
    grep --line-buffered -vE '^- ' | sed -u "s/^/seed $seed: /"
  status=${PIPESTATUS[0]}
  set -e
  line=$(grep -E '^[0-9]+ passed, [0-9]+ failed' "run_$seed.log" | tail -n 1 || true)
  if [ -z "$line" ]; then
    tail -n 20 "run_$seed.log"
    total_fail=$((total_fail + 1))
    continue
  fi
  pass=$(cut -d' ' -f1 <<< "$line")
  fail=$(cut -d' ' -f3 <<< "$line")
  total_pass=$((total_pass + pass))
  total_fail=$((total_fail + fail))
  if [ "$status" -ne 0 ] && [ "$fail" -eq 0 ]; then
    total_fail=$((total_fail + 1))
  fi
done
echo "$total_pass passed, $total_fail failed"
[ "$total_fail" -eq 0 ]
