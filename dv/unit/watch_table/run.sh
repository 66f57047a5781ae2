#!/bin/bash
# Builds and runs the watch table testbench in the build folder given as $1.
exec bash "$(dirname "$0")/../run_unit.sh" "${1:?usage: run.sh BUILD_DIR}" watch_table tb_watch_table \
  'wake drain|watches:' \
  rtl/zam_watch_table.sv \
  rtl/chk/zam_watch_table_chk.sv \
  rtl/chk/zam_watch_wake_chk.sv \
  dv/unit/watch_table/tb_watch_table.sv
