dv/tb/zam_ref_pkg.sv
dv/tb/zam_scoreboard.sv
dv/tb/zam_tb_pins.sv
dv/tb/zam_tb_rng.sv
dv/tb/zam_tb_home.sv
dv/tb/zam_tb_sinks.sv
dv/tb/zam_tb_apb.sv
dv/tb/zam_tb_llc.sv
dv/tb/zam_tb_recall.sv
dv/tb/zam_tb_env.sv
dv/tb/zam_tb_clock_if.sv
dv/tb/zam_tb_tests.sv
dv/tb/zam_tb_coverage.sv
dv/tb/tb_top.sv
