[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
read_slang --no-implicit-memories --top zam_recall_fv zam_pkg.sv zam_bar_if.sv zam_direct_rsp_if.sv zam_evt_if.sv zam_free_if.sv zam_watch_if.sv zam_dir_if.sv zam_bank_if.sv zam_residency_if.sv zam_prio_arb.sv zam_find_first.sv zam_rr_arb.sv zam_fifo.sv zam_rf_1r1w.sv zam_recall_drain.sv zam_recall_engine.sv zam_recall_fv.sv
prep -top zam_recall_fv

[files]
../../rtl/zam_pkg.sv
../../rtl/zam_bar_if.sv
../../rtl/zam_direct_rsp_if.sv
../../rtl/zam_evt_if.sv
../../rtl/zam_free_if.sv
../../rtl/zam_watch_if.sv
../../rtl/zam_dir_if.sv
../../rtl/zam_bank_if.sv
../../rtl/zam_residency_if.sv
../../rtl/lib/zam_prio_arb.sv
../../rtl/lib/zam_find_first.sv
../../rtl/lib/zam_rr_arb.sv
../../rtl/lib/zam_fifo.sv
../../rtl/lib/zam_rf_1r1w.sv
../../rtl/zam_recall_drain.sv
../../rtl/zam_recall_engine.sv
zam_recall_fv.sv
