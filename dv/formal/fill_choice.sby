[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang --no-implicit-memories -G STEP=0 --top zam_fill_fv zam_pkg.sv zam_prio_arb.sv zam_find_first.sv zam_rr_arb.sv zam_fifo.sv zam_fill_victim.sv zam_fill_match.sv zam_fill_table.sv zam_fill_mshr.sv zam_fill_fv.sv
prep -top zam_fill_fv

[files]
../../rtl/zam_pkg.sv
../../rtl/lib/zam_prio_arb.sv
../../rtl/lib/zam_find_first.sv
../../rtl/lib/zam_rr_arb.sv
../../rtl/lib/zam_fifo.sv
../../rtl/zam_fill_victim.sv
../../rtl/zam_fill_match.sv
../../rtl/zam_fill_table.sv
../../rtl/zam_fill_mshr.sv
zam_fill_fv.sv
