#!/usr/bin/env bash
# Lint, elaboration and pipeline test of the atomic line buffer.
set -u

build=${1:-build/unit/line_buffer}
root=$(cd "$(dirname "${BASH_SOURCE[0]}")/../../.." && pwd)
export TMPDIR=/tmp
source "$root/dv/coverage/flags.sh"
seeds=${LINE_BUFFER_SEEDS:-"1 2"}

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

# Only warnings in the line buffer's own files count here. The testbench is
# the one place where every interface is connected, so the RTL is linted
# through it.
own='/rtl/(zam_line_buffer|zam_lb_[a-z_]+|zam_int_alu|chk/zam_line_buffer_chk|chk/zam_int_alu_chk)\.sv'
lint_clean() {
  ! grep -E '^%(Warning|Error)' "$1" | grep -E "$own" | grep -q .
}

for tool in verilator slang yosys; do
  command -v "$tool" >/dev/null || { echo "missing $tool"; echo "0 passed, 1 failed"; exit 1; }
done

rtl=(
  "$root/rtl/zam_pkg.sv"
  "$root/rtl/lib/zam_secded_pkg.sv"
  "$root/rtl/zam_bank_if.sv"
  "$root/rtl/zam_pass_if.sv"
  "$root/rtl/zam_result_if.sv"
  "$root/rtl/zam_dir_if.sv"
  "$root/rtl/zam_residency_if.sv"
  "$root/rtl/zam_watch_if.sv"
  "$root/rtl/lib/zam_prio_arb.sv"
  "$root/rtl/lib/zam_find_first.sv"
  "$root/rtl/lib/zam_secded_enc.sv"
  "$root/rtl/lib/zam_secded_dec.sv"
  "$root/rtl/lib/zam_rf_1r1w.sv"
  "$root/rtl/zam_fp_alu.sv"
  "$root/rtl/zam_int_alu.sv"
  "$root/rtl/zam_lb_lookup.sv"
  "$root/rtl/zam_lb_directory.sv"
  "$root/rtl/zam_lb_wake.sv"
  "$root/rtl/zam_lb_forward.sv"
  "$root/rtl/zam_lb_rmw.sv"
  "$root/rtl/zam_lb_bank_array.sv"
  "$root/rtl/zam_lb_bank_sched.sv"
  "$root/rtl/zam_line_buffer.sv"
)
models=("$root/dv/models/fakeregfile_128x64.sv")
chk=(
  "$root/rtl/chk/zam_rf_1r1w_chk.sv"
  "$root/rtl/chk/zam_int_alu_chk.sv"
  "$root/rtl/chk/zam_fp_alu_chk.sv"
  "$root/rtl/chk/zam_line_buffer_chk.sv"
)
tb=(
  "$root/dv/unit/line_buffer/tb_lb_fp_ref.sv"
  "$root/dv/unit/line_buffer/tb_line_buffer.sv"
)

# LINT AND ELABORATION
verilator --lint-only -Wall --timing --top-module tb_line_buffer \
  "${rtl[@]}" "${models[@]}" "${chk[@]}" "${tb[@]}" >"$build/lint.verilator" 2>&1
lint_clean "$build/lint.verilator"
record "verilator lint zam_line_buffer" $?
slang -q --top tb_line_buffer "${rtl[@]}" "${models[@]}" "${chk[@]}" "${tb[@]}" \
  >"$build/lint.slang" 2>&1
record "slang zam_line_buffer" $?
cat >"$build/macro_stub.v" <<'STUB'
(* blackbox *)
module fakeregfile_128x64 (input rclk, input ren_in, input [6:0] raddr_in, output [63:0] rdata_out,
  input wclk, input wen_in, input [6:0] waddr_in, input [63:0] wdata_in, input [63:0] wmask_in);
endmodule
STUB
yosys -q -l "$build/elab.yosys" -p "read_verilog -lib $build/macro_stub.v; \
  read_slang ${rtl[*]} --top zam_line_buffer --allow-toplevel-iface-ports; \
  hierarchy -top zam_line_buffer; proc; check -assert; stat" >/dev/null 2>&1
record "yosys elab zam_line_buffer" $?
! grep -qE 'Latch inferred|\$dlatch' "$build/elab.yosys"
record "yosys no latches" $?

# PIPELINE TEST
# Both seeds run in seconds, so the C++ is compiled without optimisation and
# as a single file, which spares the precompiled headers and the start-up of
# each compile.
if verilator --binary --timing --assert --x-initial unique --x-assign unique -j 3 \
  -MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS VM_PARALLEL_BUILDS=0 -Wno-fatal "${coverage_build[@]}" --top-module tb_line_buffer --Mdir "$build/obj" \
  "${rtl[@]}" "${models[@]}" "${chk[@]}" "${tb[@]}" >"$build/build.log" 2>&1; then
  for seed in $seeds; do
    # Odd seeds take the bubble in the issue cycle, even seeds one cycle later.
    "$build/obj/Vtb_line_buffer" +verilator+rand+reset+2 +verilator+seed+"$seed" \
      +bubble_delay=$((2 - seed % 2)) $(coverage_file line_buffer-seed$seed) >"$build/run_seed$seed.log" 2>&1
    status=$?
    result=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$build/run_seed$seed.log" | tail -1)
    grep -E '^(ERROR|FAIL)|Assertion' "$build/run_seed$seed.log" | head -n 10
    [ $status -eq 0 ] && [ -n "$result" ] && [ "${result#*passed, }" = "0 failed" ]
    record "tb_line_buffer seed $seed: ${result:-no result line}" $?
  done
else
  tail -n 30 "$build/build.log"
  record "tb_line_buffer build" 1
fi

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
