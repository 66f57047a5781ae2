// Atomic line buffer: directory, ECC word banks and the read-modify-write pipeline.
module zam_line_buffer
  import zam_pkg::*;
(
    input  logic                                    clk_i,
    input  zam_lb_resets_t                          rst_ni,
    /* verilator lint_off UNUSEDSIGNAL */
    // Merge and barrier controls belong to other units.
    input  zam_ctrl_t                               ctrl_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                    inject_done_o,
           zam_pass_if.line_buffer                  pass,
           zam_result_if.source                     result,
           zam_dir_if.directory                     dir,
           zam_bank_if.line_buffer                  bank,
           zam_bank_if.line_buffer                  recall_bank,
           zam_residency_if.sink                    residency,
           zam_watch_if.line_buffer                 watch,
    output logic                    [ZAM_WORDS-1:0] err_valid_o,    // one report per bank
    output zam_err_t                [ZAM_WORDS-1:0] err_o,
    output zam_perf_t                               perf_o
);

  // DIRECTORY
  logic [ZAM_SLOTS-1:0][ZAM_BEATS-1:0] poison;
  zam_tag_t [ZAM_SLOTS-1:0] tag;
  logic [ZAM_SLOTS-1:0] readout_wait;
  logic evict_valid;
  zam_slot_t evict_slot;
  logic ecc_poison_valid;
  zam_slot_t ecc_poison_slot;
  logic [ZAM_BEATS-1:0] ecc_poison_beats;

  zam_lb_directory u_directory (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni[ZAM_LB_RESET_DIRECTORY]),
      .lookup_addr_next_i  (dir.lookup_line_addr_next),
      .lookup_hit_o        (dir.lookup_hit),
      .lookup_slot_o       (dir.lookup_slot),
      .alloc_valid_i       (dir.alloc_valid),
      .alloc_slot_i        (dir.alloc_slot),
      .alloc_line_addr_i   (dir.alloc_line_addr),
      .touch_valid_i       (dir.touch_valid),
      .touch_slot_i        (dir.touch_slot),
      .filling_valid_i     (residency.filling_valid),
      .filling_slot_i      (residency.filling_slot),
      .held_valid_i        (residency.held_valid),
      .held_slot_i         (residency.held_slot),
      .held_poison_i       (residency.held_poison),
      .ready_valid_i       (residency.ready_valid),
      .ready_slot_i        (residency.ready_slot),
      .readout_done_valid_i(residency.readout_done_valid),
      .readout_done_slot_i (residency.readout_done_slot),
      .drain_valid_i       (residency.drain_valid),
      .drain_slot_i        (residency.drain_slot),
      .release_valid_i     (residency.release_valid),
      .release_slot_i      (residency.release_slot),
      .release_refill_i    (residency.release_refill),
      .ecc_poison_valid_i  (ecc_poison_valid),
      .ecc_poison_slot_i   (ecc_poison_slot),
      .ecc_poison_beats_i  (ecc_poison_beats),
      .state_o             (dir.state),
      .tag_o               (tag),
      .poison_o            (poison),
      .plru_o              (dir.plru),
      .readout_wait_o      (readout_wait),
      .evict_valid_o       (evict_valid),
      .evict_slot_o        (evict_slot)
  );

  assign dir.tag = tag;
  assign dir.poison = poison;

  // RMW PIPELINE
  logic                                                 wr_valid;
  zam_slot_t                                            wr_slot;
  logic           [ZAM_WORD_IDX_W-1:0]                  wr_word;
  logic                                                 wr_pair;
  logic           [               1:0][ ZAM_WORD_W-1:0] wr_data;
  logic           [     ZAM_ECC_W-1:0]                  wr_flip;
  logic           [     ZAM_WORDS-1:0][ ZAM_WORD_W-1:0] rd_data;
  logic           [     ZAM_WORDS-1:0]                  rd_single;
  logic           [     ZAM_WORDS-1:0]                  rd_double;
  logic           [     ZAM_WORDS-1:0][ZAM_CHECK_W-1:0] rd_syndrome;
  logic                                                 store_valid;
  zam_slot_t                                            store_slot;
  logic           [     ZAM_SLOTS-1:0]                  in_flight;
  logic           [     ZAM_WORDS-1:0]                  pass_single;
  logic           [     ZAM_WORDS-1:0]                  pass_double;
  zam_line_addr_t                                       pass_line;
  logic                                                 passes;

  zam_lb_rmw u_rmw (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni[ZAM_LB_RESET_RMW]),
      .pass_valid_i      (pass.valid),
      .pass_i            (pass.pass),
      .bank_data_i       (rd_data),
      .bank_single_i     (rd_single),
      .bank_double_i     (rd_double),
      .poison_i          (poison),
      .tag_i             (tag),
      .ecc_poison_valid_o(ecc_poison_valid),
      .ecc_poison_slot_o (ecc_poison_slot),
      .ecc_poison_beats_o(ecc_poison_beats),
      .inject_valid_i    (ctrl_i.inject_valid),
      .inject_double_i   (ctrl_i.inject_double),
      .inject_bit_i      (ctrl_i.inject_bit),
      .inject_done_o     (inject_done_o),
      .wr_valid_o        (wr_valid),
      .wr_slot_o         (wr_slot),
      .wr_word_o         (wr_word),
      .wr_pair_o         (wr_pair),
      .wr_data_o         (wr_data),
      .wr_flip_o         (wr_flip),
      .result_valid_o    (result.valid),
      .result_o          (result.result),
      .retire_valid_o    (pass.retire_valid),
      .retire_slot_o     (pass.retire_slot),
      .arm_valid_o       (watch.arm_valid),
      .arm_o             (watch.arm),
      .armed_i           (watch.armed),
      .store_valid_o     (store_valid),
      .store_slot_o      (store_slot),
      .in_flight_o       (in_flight),
      .ecc_single_o      (pass_single),
      .ecc_double_o      (pass_double),
      .ecc_line_o        (pass_line),
      .passes_o          (passes)
  );

  // WAKES
  logic wake_starve;

  zam_lb_wake u_wake (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni[ZAM_LB_RESET_WAKE]),
      .arm_valid_i  (watch.arm_valid & watch.armed),
      .arm_slot_i   (watch.arm.slot),
      .store_valid_i(store_valid),
      .store_slot_i (store_slot),
      .evict_valid_i(evict_valid),
      .evict_slot_i (evict_slot),
      .drain_valid_i(residency.drain_valid),
      .drain_slot_i (residency.drain_slot),
      .in_flight_i  (in_flight),
      .pass_valid_i (pass.valid),
      .pass_slot_i  (pass.pass.slot),
      .wake_valid_o (watch.wake_valid),
      .wake_slot_o  (watch.wake_slot),
      .wake_reason_o(watch.wake_reason),
      .starve_o     (wake_starve)
  );

  // BANK PORTS
  logic           [ZAM_WORDS-1:0]                 rd_en;
  zam_slot_t      [ZAM_WORDS-1:0]                 rd_slot;
  logic           [ZAM_WORDS-1:0]                 wr_en;
  zam_slot_t      [ZAM_WORDS-1:0]                 bank_wr_slot;
  logic           [ZAM_WORDS-1:0][ZAM_WORD_W-1:0] bank_wr_data;
  logic           [ZAM_WORDS-1:0][ ZAM_ECC_W-1:0] bank_wr_flip;
  logic           [ZAM_WORDS-1:0]                 readout_single;
  logic           [ZAM_WORDS-1:0]                 readout_double;
  zam_line_addr_t [ZAM_WORDS-1:0]                 readout_line_addr;

  zam_lb_bank_sched u_bank_sched (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni[ZAM_LB_RESET_BANK_SCHED]),
      .pass_rd_valid_i        (pass.valid),
      .pass_rd_slot_i         (pass.pass.slot),
      .pass_rd_word_i         (pass.pass.word),
      .pass_rd_pair_i         (pass.pass.size == ZAM_SIZE_16),
      .pass_wr_valid_i        (wr_valid),
      .pass_wr_slot_i         (wr_slot),
      .pass_wr_word_i         (wr_word),
      .pass_wr_pair_i         (wr_pair),
      .pass_wr_data_i         (wr_data),
      .pass_wr_flip_i         (wr_flip),
      .fill_valid_i           (bank.fill_valid),
      .fill_slot_i            (bank.fill_slot),
      .fill_data_i            (bank.fill_data),
      .fill_ready_o           (bank.fill_ready),
      .read_valid_i           (bank.read_valid),
      .read_slot_i            (bank.read_slot),
      .read_line_addr_i       (bank.read_line_addr),
      .read_ready_o           (bank.read_ready),
      .data_valid_o           (bank.data_valid),
      .data_slot_o            (bank.data_slot),
      .data_o                 (bank.data),
      .data_poison_o          (bank.data_poison),
      .recall_fill_ready_o    (recall_bank.fill_ready),
      .recall_read_valid_i    (recall_bank.read_valid),
      .recall_read_slot_i     (recall_bank.read_slot),
      .recall_read_line_addr_i(recall_bank.read_line_addr),
      .recall_read_ready_o    (recall_bank.read_ready),
      .recall_data_valid_o    (recall_bank.data_valid),
      .recall_data_slot_o     (recall_bank.data_slot),
      .recall_data_o          (recall_bank.data),
      .recall_data_poison_o   (recall_bank.data_poison),
      .readout_wait_i         (readout_wait),
      .forced_read_wait_i     (bank.forced_read_wait),
      .forced_fill_wait_i     (bank.forced_fill_wait),
      .wake_starve_i          (wake_starve),
      .rd_en_o                (rd_en),
      .rd_slot_o              (rd_slot),
      .rd_data_i              (rd_data),
      .rd_single_i            (rd_single),
      .rd_double_i            (rd_double),
      .wr_en_o                (wr_en),
      .wr_slot_o              (bank_wr_slot),
      .wr_data_o              (bank_wr_data),
      .wr_flip_o              (bank_wr_flip),
      .readout_single_o       (readout_single),
      .readout_double_o       (readout_double),
      .readout_line_addr_o    (readout_line_addr),
      .bubble_o               (pass.bubble)
  );

  zam_lb_bank_array u_bank_array (
      .clk_i        (clk_i),
      .rd_en_i      (rd_en),
      .rd_slot_i    (rd_slot),
      .rd_data_o    (rd_data),
      .rd_single_o  (rd_single),
      .rd_double_o  (rd_double),
      .rd_syndrome_o(rd_syndrome),
      .wr_en_i      (wr_en),
      .wr_slot_i    (bank_wr_slot),
      .wr_data_i    (bank_wr_data),
      .wr_flip_i    (bank_wr_flip)
  );

  // ERROR REPORTS
  // A bank is read at most once per cycle, by a pass or by a readout, so
  // every bank has its own report and no error of a cycle is lost.
  logic [ZAM_WORDS-1:0] report;
  logic [ZAM_WORDS-1:0] report_double;

  assign report = pass_single | pass_double | readout_single | readout_double;
  assign report_double = pass_double | readout_double;

  always_ff @(posedge clk_i) begin
    if (!rst_ni[ZAM_LB_RESET_OWN]) begin
      err_valid_o <= '0;
    end else begin
      err_valid_o <= report;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int word = 0; word < ZAM_WORDS; word++) begin
      if (report[word]) begin
        err_o[word] <= '{
            kind: report_double[word] ? ZAM_ERR_ECC_DOUBLE : ZAM_ERR_ECC_SINGLE,
            line_addr:
            (
            pass_single[word] | pass_double[word]
            ) ?
            pass_line
            :
            readout_line_addr[word],
            word: ZAM_WORD_IDX_W'(word),
            syndrome: rd_syndrome[word]
        };
      end
    end
  end

  // PERFORMANCE
  always_comb begin
    perf_o = '0;
    perf_o.passes = passes;
  end

endmodule
