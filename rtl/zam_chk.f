rtl/chk/zam_fifo_chk.sv
rtl/chk/zam_rr_arb_chk.sv
rtl/chk/zam_rf_1r1w_chk.sv
rtl/chk/zam_handshake_chk.sv
rtl/chk/zam_ingress_chk.sv
rtl/chk/zam_tracker_chk.sv
rtl/chk/zam_combiner_chk.sv
rtl/chk/zam_int_alu_chk.sv
rtl/chk/zam_fp_alu_chk.sv
rtl/chk/zam_line_buffer_chk.sv
rtl/chk/zam_fill_engine_chk.sv
rtl/chk/zam_fill_poison_chk.sv
rtl/chk/zam_recall_engine_chk.sv
rtl/chk/zam_barrier_chk.sv
rtl/chk/zam_watch_table_chk.sv
rtl/chk/zam_response_chk.sv
rtl/chk/zam_csr_chk.sv
rtl/chk/zam_top_chk.sv
rtl/chk/zam_barrier_release_chk.sv
rtl/chk/zam_recall_answer_chk.sv
rtl/chk/zam_recall_block_chk.sv
rtl/chk/zam_watch_wake_chk.sv
rtl/chk/zam_tracker_order_chk.sv
