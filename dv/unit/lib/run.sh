#!/usr/bin/env bash
# Lint, elaboration and unit tests of the common RTL library.
set -u

BUILD=${1:-build/unit/lib}
ROOT=$(cd "$(dirname "${BASH_SOURCE[0]}")/../../.." && pwd)
export TMPDIR=/tmp
SEED=1
JOBS=4

LIB=$ROOT/rtl/lib
CHK=$ROOT/rtl/chk
MODELS=$ROOT/dv/models
TB=$ROOT/dv/unit/lib
source "$ROOT/dv/coverage/flags.sh"

mkdir -p "$BUILD"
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

# Sources of each module, dependencies first
declare -A SOURCES=(
  [zam_secded_enc]="$LIB/zam_secded_pkg.sv $LIB/zam_secded_enc.sv"
  [zam_secded_dec]="$LIB/zam_secded_pkg.sv $LIB/zam_secded_dec.sv"
  [zam_prio_arb]="$LIB/zam_prio_arb.sv"
  [zam_find_first]="$LIB/zam_prio_arb.sv $LIB/zam_find_first.sv"
  [zam_rr_arb]="$LIB/zam_prio_arb.sv $LIB/zam_rr_arb.sv"
  [zam_fifo]="$LIB/zam_fifo.sv"
  [zam_rf_1r1w]="$LIB/zam_rf_1r1w.sv"
)

# LINT AND ELABORATION
# Each entry is a top module and its parameter overrides.
CONFIGS=(
  "zam_secded_enc"
  "zam_secded_dec"
  "zam_prio_arb N=1"
  "zam_prio_arb N=64"
  "zam_find_first N=1"
  "zam_find_first N=37"
  "zam_rr_arb N=1"
  "zam_rr_arb N=64"
  "zam_fifo DEPTH=2"
  "zam_fifo DEPTH=5"
  "zam_rf_1r1w DEPTH=64 WIDTH=72"
  "zam_rf_1r1w DEPTH=128 WIDTH=129"
)

cat >"$BUILD/macro_stub.v" <<'STUB'
(* blackbox *)
module fakeregfile_128x64 (input rclk, input ren_in, input [6:0] raddr_in, output [63:0] rdata_out,
  input wclk, input wen_in, input [6:0] waddr_in, input [63:0] wdata_in, input [63:0] wmask_in);
endmodule
(* blackbox *)
module fakeregfile_64x64 (input rclk, input ren_in, input [5:0] raddr_in, output [63:0] rdata_out,
  input wclk, input wen_in, input [5:0] waddr_in, input [63:0] wdata_in, input [63:0] wmask_in);
endmodule
STUB

mkdir -p "$BUILD/lint"
for config in "${CONFIGS[@]}"; do
  read -r top overrides <<<"$config"
  name=$(echo "$config" | tr ' =' '_-')
  vl_params=""
  sl_params=""
  for assignment in $overrides; do
    vl_params+=" -G$assignment"
    sl_params+=" -G $assignment"
  done
  models=""
  [ "$top" = zam_rf_1r1w ] && models="$MODELS/fakeregfile_128x64.sv $MODELS/fakeregfile_64x64.sv"
  log=$BUILD/lint/$name

  # shellcheck disable=SC2086
  verilator --lint-only -Wall --top-module "$top" $vl_params ${SOURCES[$top]} $models >"$log.verilator" 2>&1
  record "verilator lint $config" $?

  # shellcheck disable=SC2086
  slang -q --top "$top" $sl_params ${SOURCES[$top]} $models >"$log.slang" 2>&1
  record "slang $config" $?

  # shellcheck disable=SC2086
  yosys -q -l "$log.yosys" -p "read_verilog -lib $BUILD/macro_stub.v; \
    read_slang ${SOURCES[$top]} --top $top $sl_params; hierarchy -top $top; proc; check -assert" \
    >/dev/null 2>&1
  record "yosys elab $config" $?
done

# Checkers lint with the module they are bound to
# shellcheck disable=SC2086
verilator --lint-only -Wall --top-module zam_fifo ${SOURCES[zam_fifo]} "$CHK/zam_fifo_chk.sv" \
  >"$BUILD/lint/zam_fifo_chk.verilator" 2>&1
record "verilator lint zam_fifo_chk" $?
# shellcheck disable=SC2086
verilator --lint-only -Wall --top-module zam_rr_arb ${SOURCES[zam_rr_arb]} "$CHK/zam_rr_arb_chk.sv" \
  >"$BUILD/lint/zam_rr_arb_chk.verilator" 2>&1
record "verilator lint zam_rr_arb_chk" $?
# shellcheck disable=SC2086
verilator --lint-only -Wall --top-module zam_rf_1r1w ${SOURCES[zam_rf_1r1w]} "$MODELS"/fakeregfile_*.sv \
  "$CHK/zam_rf_1r1w_chk.sv" >"$BUILD/lint/zam_rf_1r1w_chk.verilator" 2>&1
record "verilator lint zam_rf_1r1w_chk" $?
verilator --lint-only -Wall "$CHK/zam_handshake_chk.sv" >"$BUILD/lint/zam_handshake_chk.verilator" 2>&1
record "verilator lint zam_handshake_chk" $?
# shellcheck disable=SC2086
slang -q ${SOURCES[zam_fifo]} ${SOURCES[zam_rr_arb]} ${SOURCES[zam_rf_1r1w]} "$MODELS"/fakeregfile_*.sv \
  "$CHK"/zam_fifo_chk.sv "$CHK"/zam_rr_arb_chk.sv "$CHK"/zam_rf_1r1w_chk.sv "$CHK"/zam_handshake_chk.sv \
  >"$BUILD/lint/checkers.slang" 2>&1
record "slang checkers" $?

# Unsupported sizes must stop elaboration
slang -q --top zam_rf_1r1w -G DEPTH=32 "$LIB/zam_rf_1r1w.sv" "$MODELS"/fakeregfile_*.sv \
  >"$BUILD/lint/rf_depth32.slang" 2>&1
[ $? -ne 0 ] && grep -q "DEPTH 64 or 128" "$BUILD/lint/rf_depth32.slang"
record "zam_rf_1r1w DEPTH=32 rejected" $?
slang -q --top zam_fifo -G DEPTH=1 "$LIB/zam_fifo.sv" >"$BUILD/lint/fifo_depth1.slang" 2>&1
[ $? -ne 0 ] && grep -q "DEPTH of at least 2" "$BUILD/lint/fifo_depth1.slang"
record "zam_fifo DEPTH=1 rejected" $?

# UNIT TESTS
# name, top, parameter overrides, sources
TESTS=(
  "secded|tb_secded||$LIB/zam_secded_pkg.sv $LIB/zam_secded_enc.sv $LIB/zam_secded_dec.sv"
  "fifo_d2|tb_fifo|DEPTH=2|$LIB/zam_fifo.sv $CHK/zam_fifo_chk.sv"
  "fifo_d5|tb_fifo|DEPTH=5|$LIB/zam_fifo.sv $CHK/zam_fifo_chk.sv"
  "fifo_d16|tb_fifo|DEPTH=16|$LIB/zam_fifo.sv $CHK/zam_fifo_chk.sv"
  "arb_n1|tb_arb|N=1|$LIB/zam_prio_arb.sv $LIB/zam_find_first.sv $LIB/zam_rr_arb.sv $CHK/zam_rr_arb_chk.sv"
  "arb_n5|tb_arb|N=5|$LIB/zam_prio_arb.sv $LIB/zam_find_first.sv $LIB/zam_rr_arb.sv $CHK/zam_rr_arb_chk.sv"
  "arb_n8|tb_arb|N=8|$LIB/zam_prio_arb.sv $LIB/zam_find_first.sv $LIB/zam_rr_arb.sv $CHK/zam_rr_arb_chk.sv"
  "arb_n64|tb_arb|N=64|$LIB/zam_prio_arb.sv $LIB/zam_find_first.sv $LIB/zam_rr_arb.sv $CHK/zam_rr_arb_chk.sv"
  "rf_64x72|tb_rf|DEPTH=64 WIDTH=72|$LIB/zam_rf_1r1w.sv $MODELS/fakeregfile_64x64.sv $MODELS/fakeregfile_128x64.sv $CHK/zam_rf_1r1w_chk.sv"
  "rf_128x129|tb_rf|DEPTH=128 WIDTH=129|$LIB/zam_rf_1r1w.sv $MODELS/fakeregfile_64x64.sv $MODELS/fakeregfile_128x64.sv $CHK/zam_rf_1r1w_chk.sv"
  "rf_128x64|tb_rf|DEPTH=128 WIDTH=64|$LIB/zam_rf_1r1w.sv $MODELS/fakeregfile_64x64.sv $MODELS/fakeregfile_128x64.sv $CHK/zam_rf_1r1w_chk.sv"
  "rf_64x8|tb_rf|DEPTH=64 WIDTH=8|$LIB/zam_rf_1r1w.sv $MODELS/fakeregfile_64x64.sv $MODELS/fakeregfile_128x64.sv $CHK/zam_rf_1r1w_chk.sv"
)

# Checker liveness: each design is broken on purpose and must trip the named assertion.
mkdir -p "$BUILD/broken"
sed 's/assign push_ready_o = rst_ni & ~full_q;/assign push_ready_o = rst_ni;/' "$LIB/zam_fifo.sv" \
  >"$BUILD/broken/zam_fifo.sv"
sed 's/assign grant_o = masked_any ? masked_grant : plain_grant;/assign grant_o = masked_grant | plain_grant;/' \
  "$LIB/zam_rr_arb.sv" >"$BUILD/broken/zam_rr_arb.sv"
BROKEN=(
  "broken_fifo|tb_fifo|DEPTH=3|$BUILD/broken/zam_fifo.sv $CHK/zam_fifo_chk.sv"
  "broken_arb|tb_arb|N=4|$LIB/zam_prio_arb.sv $LIB/zam_find_first.sv $BUILD/broken/zam_rr_arb.sv $CHK/zam_rr_arb_chk.sv"
)

# All the configurations run in a few seconds together, so their C++ is
# compiled without optimisation and as a single file, which spares the
# precompiled headers and the start-up of each compile.
#
# A configuration whose flags and file contents match an earlier build takes
# that binary from ZAM_OBJ_CACHE, which spares a mutant run the 14 builds
# that do not contain its changed file. A binary with coverage serves a run
# without it, but coverage points carry the file paths, so a coverage run
# only takes a binary that was built with coverage in the same tree.
build_test() {
  local name=$1 top=$2 overrides=$3 sources=$4 key variant stored binary
  local flags=(--binary --timing --assert --x-initial unique --x-assign unique -MAKEFLAGS OPT_FAST=-O0
    -MAKEFLAGS VM_PARALLEL_BUILDS=0 --top-module "$top")
  for assignment in $overrides; do flags+=("-G$assignment"); done
  # shellcheck disable=SC2206
  local files=($sources "$TB/$top.sv")
  binary=$BUILD/$name/obj/V$top
  mkdir -p "$BUILD/$name/obj"

  # REUSE
  key=$({
    verilator --version
    printf '%s\n' "${flags[@]}"
    sha256sum "${files[@]}" | cut -d' ' -f1
  } | sha256sum | cut -c1-32)
  variant=plain
  if [ "${#coverage_build[@]}" -gt 0 ]; then
    variant=coverage-$({
      echo "$ROOT"
      for flag in "${coverage_build[@]}"; do
        echo "$flag"
        [ ! -f "$flag" ] || cat "$flag"
      done
    } | sha256sum | cut -c1-16)
  fi
  stored=${ZAM_OBJ_CACHE:+$ZAM_OBJ_CACHE/lib-$key}
  if [ -n "$stored" ]; then
    for candidate in "$stored/$variant/V$top" "$stored"/*/"V$top"; do
      [ "$variant" = plain ] || [ "$candidate" = "$stored/$variant/V$top" ] || continue
      if [ -x "$candidate" ]; then
        cp "$candidate" "$binary"
        echo "binary taken from $candidate" >"$BUILD/$name/build.log"
        return
      fi
    done
  fi

  # BUILD
  rm -f "$binary"
  verilator "${flags[@]}" -j 2 "${coverage_build[@]}" --Mdir "$BUILD/$name/obj" "${files[@]}" \
    >"$BUILD/$name/build.log" 2>&1 || return
  if [ -n "$stored" ]; then
    mkdir -p "$stored/$variant"
    cp "$binary" "$stored/$variant/.V$top.$BASHPID" && mv -f "$stored/$variant/.V$top.$BASHPID" "$stored/$variant/V$top"
  fi
}

for entry in "${TESTS[@]}" "${BROKEN[@]}"; do
  IFS='|' read -r name top overrides sources <<<"$entry"
  build_test "$name" "$top" "$overrides" "$sources" &
  while [ "$(jobs -rp | wc -l)" -ge "$JOBS" ]; do wait -n; done
done
wait

for entry in "${TESTS[@]}"; do
  IFS='|' read -r name top _ _ <<<"$entry"
  binary=$BUILD/$name/obj/V$top
  if [ ! -x "$binary" ]; then
    record "$name (build, see $BUILD/$name/build.log)" 1
    continue
  fi
  # A binary taken from a coverage build writes its data even with coverage
  # off, so the file is kept in the build folder.
  coverage=$(coverage_file "lib-$name")
  "$binary" +verilator+rand+reset+2 +verilator+seed+$SEED \
    "${coverage:-+verilator+coverage+file+$BUILD/$name/coverage.dat}" >"$BUILD/$name/run.log" 2>&1
  status=$?
  result=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$BUILD/$name/run.log" | tail -1)
  [ $status -eq 0 ] && [ -n "$result" ] && [ "${result#*passed, }" = "0 failed" ]
  record "$name: ${result:-no result line}" $?
done

expect_trip() {
  local name=$1 binary=$2 assertion=$3
  shift 3
  if [ ! -x "$binary" ]; then
    record "$name (build)" 1
    return
  fi
  "$binary" +verilator+rand+reset+2 +verilator+seed+$SEED "$@" >"$BUILD/$name/run.log" 2>&1
  [ $? -ne 0 ] && grep -q "Assertion failed in .*$assertion" "$BUILD/$name/run.log"
  record "$name trips $assertion" $?
}

expect_trip broken_fifo "$BUILD/broken_fifo/obj/Vtb_fifo" "u_zam_fifo_chk.a_"
expect_trip broken_arb "$BUILD/broken_arb/obj/Vtb_arb" "u_zam_rr_arb_chk.a_grant_onehot"

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
