#!/bin/bash
# Builds and runs the response unit testbench in the build folder given as $1.
exec bash "$(dirname "$0")/../run_unit.sh" "${1:?usage: run.sh BUILD_DIR}" response tb_zam_response \
  'responses per cycle' \
  rtl/zam_response_evt.sv \
  rtl/zam_response.sv \
  rtl/chk/zam_response_chk.sv \
  dv/unit/response/tb_zam_response.sv
