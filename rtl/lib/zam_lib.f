rtl/lib/zam_secded_pkg.sv
rtl/lib/zam_secded_enc.sv
rtl/lib/zam_secded_dec.sv
rtl/lib/zam_prio_arb.sv
rtl/lib/zam_find_first.sv
rtl/lib/zam_rr_arb.sv
rtl/lib/zam_fifo.sv
rtl/lib/zam_rf_1r1w.sv
rtl/lib/zam_reset_reg.sv
