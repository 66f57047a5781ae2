#!/bin/bash
# Builds and runs the barrier engine testbench in the build folder given as $1.
exec bash "$(dirname "$0")/../run_unit.sh" "${1:?usage: run.sh BUILD_DIR}" barrier tb_barrier \
  'latency|arrivals:|window' \
  rtl/zam_barrier.sv \
  rtl/zam_response_evt.sv \
  rtl/chk/zam_barrier_chk.sv \
  rtl/chk/zam_barrier_release_chk.sv \
  dv/unit/barrier/tb_barrier.sv
