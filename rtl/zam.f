rtl/zam_pkg.sv
rtl/zam_chain_if.sv
rtl/zam_bar_if.sv
rtl/zam_direct_rsp_if.sv
rtl/zam_meta_if.sv
rtl/zam_free_if.sv
rtl/zam_dir_if.sv
rtl/zam_victim_if.sv
rtl/zam_merge_if.sv
rtl/zam_pass_if.sv
rtl/zam_residency_if.sv
rtl/zam_result_if.sv
rtl/zam_split_if.sv
rtl/zam_bank_if.sv
rtl/zam_watch_if.sv
rtl/zam_evt_if.sv
rtl/lib/zam_secded_pkg.sv
rtl/lib/zam_secded_enc.sv
rtl/lib/zam_secded_dec.sv
rtl/lib/zam_prio_arb.sv
rtl/lib/zam_find_first.sv
rtl/lib/zam_rr_arb.sv
rtl/lib/zam_fifo.sv
rtl/lib/zam_rf_1r1w.sv
rtl/lib/zam_reset_reg.sv
rtl/zam_ingress.sv
rtl/zam_tracker_chain.sv
rtl/zam_tracker_issue.sv
rtl/zam_tracker_refill.sv
rtl/zam_tracker.sv
rtl/zam_combiner_merge.sv
rtl/zam_combiner_split.sv
rtl/zam_combiner.sv
rtl/zam_int_alu.sv
rtl/zam_fp_alu.sv
rtl/zam_lb_lookup.sv
rtl/zam_lb_directory.sv
rtl/zam_lb_forward.sv
rtl/zam_lb_rmw.sv
rtl/zam_lb_wake.sv
rtl/zam_lb_bank_sched.sv
rtl/zam_lb_bank_array.sv
rtl/zam_line_buffer.sv
rtl/zam_fill_age.sv
rtl/zam_fill_victim.sv
rtl/zam_fill_mshr.sv
rtl/zam_fill_match.sv
rtl/zam_fill_table.sv
rtl/zam_fill_stage.sv
rtl/zam_fill_wb_stage.sv
rtl/zam_fill_wb_lanes.sv
rtl/zam_fill_poison.sv
rtl/zam_fill_engine.sv
rtl/zam_recall_drain.sv
rtl/zam_recall_engine.sv
rtl/zam_barrier.sv
rtl/zam_watch_table.sv
rtl/zam_response_evt.sv
rtl/zam_response.sv
rtl/zam_csr.sv
rtl/zam_top.sv
