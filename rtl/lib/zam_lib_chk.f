rtl/chk/zam_fifo_chk.sv
rtl/chk/zam_rr_arb_chk.sv
rtl/chk/zam_rf_1r1w_chk.sv
rtl/chk/zam_handshake_chk.sv
