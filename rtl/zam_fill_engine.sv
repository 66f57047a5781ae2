// Fill and write-back engine: MSHRs, victim choice, fill staging and write-back lanes.
module zam_fill_engine
  import zam_pkg::*;
#(
    parameter int unsigned FILL_BUFFERS = 16,  // fill staging, in beats
    parameter int unsigned WB_BUFFERS   = 8    // write-back staging for victims, in lines
) (
    input logic             clk_i,
    input zam_fill_resets_t rst_ni,

    // LINE BUFFER SIDE
          zam_victim_if.fill                      victim,
          zam_dir_if.observer                     dir,
    input logic                   [ZAM_SLOTS-1:0] slot_watched_i,
          zam_bank_if.engine                      bank,
          zam_residency_if.source                 residency,

    // LINE PORT READ REQUEST
    output logic                       lrq_valid_o,
    input  logic                       lrq_ready_i,
    output logic [ZAM_LINE_ADDR_W-1:0] lrq_addr_o,
    output logic [     ZAM_MSHR_W-1:0] lrq_tag_o,

    // LINE PORT FILL LANES
    input  logic                  lrd0_valid_i,
    output logic                  lrd0_ready_o,
    input  logic [ZAM_MSHR_W-1:0] lrd0_tag_i,
    input  logic                  lrd0_beat_i,
    input  logic [ZAM_BEAT_W-1:0] lrd0_data_i,
    input  logic                  lrd0_poison_i,
    input  logic                  lrd1_valid_i,
    output logic                  lrd1_ready_o,
    input  logic [ZAM_MSHR_W-1:0] lrd1_tag_i,
    input  logic                  lrd1_beat_i,
    input  logic [ZAM_BEAT_W-1:0] lrd1_data_i,
    input  logic                  lrd1_poison_i,

    // LINE PORT WRITE-BACK LANES
    output logic                       lwr0_valid_o,
    input  logic                       lwr0_ready_i,
    output logic [ZAM_LINE_ADDR_W-1:0] lwr0_addr_o,
    output logic [   ZAM_WB_TAG_W-1:0] lwr0_tag_o,
    output logic                       lwr0_beat_o,
    output logic [     ZAM_BEAT_W-1:0] lwr0_data_o,
    output logic                       lwr0_poison_o,
    output logic                       lwr1_valid_o,
    input  logic                       lwr1_ready_i,
    output logic [ZAM_LINE_ADDR_W-1:0] lwr1_addr_o,
    output logic [   ZAM_WB_TAG_W-1:0] lwr1_tag_o,
    output logic                       lwr1_beat_o,
    output logic [     ZAM_BEAT_W-1:0] lwr1_data_o,
    output logic                       lwr1_poison_o,

    // LINE PORT WRITE-BACK ACKNOWLEDGE
    input  logic                    lwa_valid_i,
    output logic                    lwa_ready_o,
    input  logic [ZAM_WB_TAG_W-1:0] lwa_tag_i,

    // REFILL AFTER A RECALL
    input  logic                            refill_req_valid_i,
    output logic                            refill_req_ready_o,
    input  zam_slot_t                       refill_req_slot_i,
    input  logic      [ZAM_LINE_ADDR_W-1:0] refill_req_line_addr_i,

    // RECALL BLOCKS AND RECALL WRITE-BACK
    input  logic [    ZAM_RECALLS-1:0]                      recall_block_valid_i,
    input  logic [    ZAM_RECALLS-1:0][ZAM_LINE_ADDR_W-1:0] recall_block_addr_i,
    input  logic                                            recall_wb_valid_i,
    output logic                                            recall_wb_ready_o,
    input  logic [ZAM_LINE_ADDR_W-1:0]                      recall_wb_line_addr_i,
    input  logic [      ZAM_WORDS-1:0][     ZAM_WORD_W-1:0] recall_wb_data_i,
    input  logic [      ZAM_BEATS-1:0]                      recall_wb_poison_i,
    output logic [   ZAM_WB_TAG_W-1:0]                      recall_wb_tag_o,

    // WRITE-BACK TABLE FOR RECALLS
    input  logic [ZAM_LINE_ADDR_W-1:0] wb_lookup_addr_i,
    output logic                       wb_table_hit_o,
    output logic                       wb_ack_valid_o,
    output logic [   ZAM_WB_TAG_W-1:0] wb_ack_tag_o,
    output logic [ZAM_LINE_ADDR_W-1:0] wb_ack_addr_o,

    // ERROR LOG
    output logic     err_valid_o,
    output zam_err_t err_o,

    // PERFORMANCE
    output logic perf_fill_o,
    output logic perf_write_back_o
);

  localparam int unsigned WB_ENTRIES = WB_BUFFERS + 1;
  localparam int unsigned WB_INDEX_W = $clog2(WB_ENTRIES);

  // VICTIM CHOICE
  logic                                                                  commit;
  logic                                                                  victim_alloc;
  logic           [     ZAM_BEATS-1:0]                                   victim_poison;

  // WRITE-BACK TABLE
  logic                                                                  table_room;
  /* verilator lint_off UNUSEDSIGNAL */
  // Observed by the bound checker.
  logic           [  ZAM_WB_TAG_W-1:0]                                   victim_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                                                  commit_blocked;
  logic                                                                  refill_blocked;
  logic                                                                  unblock_valid;
  zam_slot_t                                                             unblock_slot;
  logic                                                                  recall_room;
  logic                                                                  recall_accept;
  logic                                                                  refill_accept;
  logic                                                                  ack;
  logic                                                                  readout_valid;
  logic                                                                  readout_ready;
  logic           [  ZAM_WB_TAG_W-1:0]                                   readout_tag;
  zam_slot_t                                                             readout_slot;
  logic           [     ZAM_BEATS-1:0]                                   readout_poison;
  zam_line_addr_t                                                        readout_addr;
  /* verilator lint_off UNUSEDSIGNAL */
  // Observed by the bound checker.
  logic           [ZAM_WB_ENTRIES-1:0]                                   table_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  zam_line_addr_t [ZAM_WB_ENTRIES-1:0]                                   table_line_addr;

  // FILL SIDE
  logic           [ZAM_FILL_LANES-1:0]                                   lrd_valid;
  logic           [ZAM_FILL_LANES-1:0]                                   lrd_ready;
  logic           [ZAM_FILL_LANES-1:0][  ZAM_MSHR_W-1:0]                 lrd_tag;
  logic           [ZAM_FILL_LANES-1:0]                                   lrd_beat;
  logic           [ZAM_FILL_LANES-1:0][  ZAM_BEAT_W-1:0]                 lrd_data;
  logic           [ZAM_FILL_LANES-1:0]                                   lrd_poison;
  logic           [ZAM_FILL_LANES-1:0]                                   beat_valid;
  zam_slot_t      [ZAM_FILL_LANES-1:0]                                   beat_slot;
  logic                                                                  stage_room;
  zam_line_addr_t [ZAM_FILL_LANES-1:0]                                   held_line_addr;
  /* verilator lint_off UNUSEDSIGNAL */
  // Observed by the bound checker.
  logic           [     ZAM_MSHRS-1:0]                                   mshr_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */
  // Observed by the bound checker.
  zam_slot_t      [     ZAM_MSHRS-1:0]                                   mshr_slot;
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */
  // Observed by the bound checker.
  logic           [     ZAM_MSHRS-1:0]                                   mshr_beat0;
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */
  // Observed by the bound checker.
  logic           [     ZAM_SLOTS-1:0]                                   readout_pending;
  /* verilator lint_on UNUSEDSIGNAL */

  // WRITE-BACK SIDE
  logic           [    WB_ENTRIES-1:0]                                   send;
  logic           [    WB_ENTRIES-1:0][ZAM_WB_TAG_W-1:0]                 entry_tag;
  logic           [    WB_ENTRIES-1:0][   ZAM_WORDS-1:0][ZAM_WORD_W-1:0] entry_data;
  logic           [    WB_ENTRIES-1:0][   ZAM_BEATS-1:0]                 entry_poison;
  logic                                                                  take_valid;
  logic           [    WB_INDEX_W-1:0]                                   take_index;
  logic           [  ZAM_WB_LANES-1:0]                                   release_valid;
  logic           [  ZAM_WB_LANES-1:0][  WB_INDEX_W-1:0]                 release_index;
  logic                                                                  recall_free;
  /* verilator lint_off UNUSEDSIGNAL */
  // Observed by the bound checker.
  logic           [     ZAM_WORDS-1:0]                                   read_expected;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           [  ZAM_WB_LANES-1:0]                                   lwr_valid;
  logic           [  ZAM_WB_LANES-1:0]                                   lwr_ready;
  zam_line_addr_t [  ZAM_WB_LANES-1:0]                                   lwr_line_addr;
  logic           [  ZAM_WB_LANES-1:0][ZAM_WB_TAG_W-1:0]                 lwr_tag;
  logic           [  ZAM_WB_LANES-1:0]                                   lwr_beat;
  logic           [  ZAM_WB_LANES-1:0][  ZAM_BEAT_W-1:0]                 lwr_data;
  logic           [  ZAM_WB_LANES-1:0]                                   lwr_poison;

  // HANDSHAKES OWNED HERE
  assign lwa_ready_o = rst_ni[ZAM_FILL_RESET_OWN];
  assign ack = lwa_valid_i & lwa_ready_o;
  assign refill_req_ready_o = rst_ni[ZAM_FILL_RESET_OWN];
  assign refill_accept = refill_req_valid_i & refill_req_ready_o;
  assign recall_wb_ready_o = rst_ni[ZAM_FILL_RESET_OWN] & recall_room & recall_free;
  assign recall_accept = recall_wb_valid_i & recall_wb_ready_o;
  assign victim_alloc = commit & victim.victim_valid;

  // VICTIM CHOICE
  zam_fill_victim u_victim (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni[ZAM_FILL_RESET_VICTIM]),
      .look_hold_valid_i (victim.look_hold_valid),
      .look_hold_set_i   (victim.look_hold_set),
      .look_next_valid_i (victim.look_next_valid),
      .look_next_set_i   (victim.look_next_set),
      .advance_i         (victim.advance),
      .append_valid_i    (victim.append_valid),
      .append_slot_i     (victim.append_slot),
      .free_valid_i      (victim.free_valid),
      .free_slot_i       (victim.free_slot),
      .ready_valid_i     (residency.ready_valid),
      .ready_slot_i      (residency.ready_slot),
      .req_valid_i       (victim.req_valid),
      .req_line_addr_i   (victim.req_line_addr),
      .grant_o           (victim.grant),
      .slot_o            (victim.slot),
      .victim_valid_o    (victim.victim_valid),
      .victim_line_addr_o(victim.victim_line_addr),
      .victim_poison_o   (victim_poison),
      .commit_o          (commit),
      .slot_busy_i       (victim.slot_busy),
      .slot_watched_i    (slot_watched_i),
      .state_i           (dir.state),
      .tag_i             (dir.tag),
      .poison_i          (dir.poison),
      .plru_i            (dir.plru),
      .table_room_i      (table_room),
      .recall_valid_i    (recall_block_valid_i),
      .recall_line_addr_i(recall_block_addr_i)
  );

  // PENDING-WRITE-BACK TABLE
  zam_fill_table u_table (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni[ZAM_FILL_RESET_TABLE]),
      .victim_valid_i    (victim_alloc),
      .victim_line_addr_i(victim.victim_line_addr),
      .victim_slot_i     (victim.slot),
      .victim_poison_i   (victim_poison),
      .room_o            (table_room),
      .victim_tag_o      (victim_tag),
      .commit_valid_i    (commit),
      .commit_line_addr_i(victim.req_line_addr),
      .commit_slot_i     (victim.slot),
      .commit_blocked_o  (commit_blocked),
      .refill_valid_i    (refill_accept),
      .refill_line_addr_i(refill_req_line_addr_i),
      .refill_slot_i     (refill_req_slot_i),
      .refill_blocked_o  (refill_blocked),
      .unblock_valid_o   (unblock_valid),
      .unblock_slot_o    (unblock_slot),
      .recall_valid_i    (recall_accept),
      .recall_line_addr_i(recall_wb_line_addr_i),
      .recall_room_o     (recall_room),
      .recall_tag_o      (recall_wb_tag_o),
      .readout_valid_o   (readout_valid),
      .readout_ready_i   (readout_ready),
      .readout_tag_o     (readout_tag),
      .readout_slot_o    (readout_slot),
      .readout_poison_o  (readout_poison),
      .readout_addr_o    (readout_addr),
      .ack_valid_i       (ack),
      .ack_tag_i         (lwa_tag_i),
      .lookup_line_addr_i(wb_lookup_addr_i),
      .lookup_hit_o      (wb_table_hit_o),
      .ack_valid_o       (wb_ack_valid_o),
      .ack_tag_o         (wb_ack_tag_o),
      .ack_line_addr_o   (wb_ack_addr_o),
      .entry_valid_o     (table_valid),
      .entry_line_addr_o (table_line_addr)
  );

  // MSHRS AND READ REQUESTS
  assign lrd_valid = {lrd1_valid_i, lrd0_valid_i};
  assign lrd_tag = {lrd1_tag_i, lrd0_tag_i};
  assign lrd_beat = {lrd1_beat_i, lrd0_beat_i};
  assign lrd_data = {lrd1_data_i, lrd0_data_i};
  assign lrd_poison = {lrd1_poison_i, lrd0_poison_i};
  assign lrd0_ready_o = lrd_ready[0];
  assign lrd1_ready_o = lrd_ready[1];

  zam_fill_mshr u_mshr (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_ni[ZAM_FILL_RESET_MSHR]),
      .commit_valid_i          (commit),
      .commit_slot_i           (victim.slot),
      .commit_blocked_i        (commit_blocked),
      .refill_valid_i          (refill_accept),
      .refill_slot_i           (refill_req_slot_i),
      .refill_blocked_i        (refill_blocked),
      .unblock_valid_i         (unblock_valid),
      .unblock_slot_i          (unblock_slot),
      .recall_block_valid_i    (recall_block_valid_i),
      .recall_block_line_addr_i(recall_block_addr_i),
      .tag_i                   (dir.tag),
      .lrq_valid_o             (lrq_valid_o),
      .lrq_ready_i             (lrq_ready_i),
      .lrq_line_addr_o         (lrq_addr_o),
      .lrq_tag_o               (lrq_tag_o),
      .lrd_valid_i             (lrd_valid),
      .lrd_ready_o             (lrd_ready),
      .lrd_tag_i               (lrd_tag),
      .lrd_beat_i              (lrd_beat),
      .lrd_poison_i            (lrd_poison),
      .stage_room_i            (stage_room),
      .beat_valid_o            (beat_valid),
      .beat_slot_o             (beat_slot),
      .filling_valid_o         (residency.filling_valid),
      .filling_slot_o          (residency.filling_slot),
      .held_valid_o            (residency.held_valid),
      .held_slot_o             (residency.held_slot),
      .held_line_addr_o        (held_line_addr),
      .held_poison_o           (residency.held_poison),
      .fill_sent_o             (perf_fill_o),
      .mshr_valid_o            (mshr_valid),
      .mshr_slot_o             (mshr_slot),
      .mshr_beat0_o            (mshr_beat0)
  );

  // FILL STAGING
  zam_fill_stage #(
      .BUFFERS(FILL_BUFFERS)
  ) u_stage (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni[ZAM_FILL_RESET_STAGE]),
      .beat_valid_i        (beat_valid),
      .beat_slot_i         (beat_slot),
      .beat_index_i        (lrd_beat),
      .beat_data_i         (lrd_data),
      .room_o              (stage_room),
      .victim_valid_i      (victim_alloc),
      .victim_slot_i       (victim.slot),
      .readout_done_valid_i(residency.readout_done_valid),
      .readout_done_slot_i (residency.readout_done_slot),
      .fill_valid_o        (bank.fill_valid),
      .fill_slot_o         (bank.fill_slot),
      .fill_data_o         (bank.fill_data),
      .fill_ready_i        (bank.fill_ready),
      .force_valid_i       (residency.force_valid),
      .force_slot_i        (residency.force_slot),
      .forced_wait_o       (bank.forced_fill_wait),
      .ready_valid_o       (residency.ready_valid),
      .ready_slot_o        (residency.ready_slot),
      .readout_pending_o   (readout_pending)
  );

  // WRITE-BACK STAGING
  zam_fill_wb_stage #(
      .BUFFERS(WB_BUFFERS)
  ) u_wb_stage (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni[ZAM_FILL_RESET_WB_STAGE]),
      .readout_valid_i     (readout_valid),
      .readout_ready_o     (readout_ready),
      .readout_tag_i       (readout_tag),
      .readout_slot_i      (readout_slot),
      .readout_poison_i    (readout_poison),
      .readout_addr_i      (readout_addr),
      .read_valid_o        (bank.read_valid),
      .read_slot_o         (bank.read_slot),
      .read_line_addr_o    (bank.read_line_addr),
      .read_ready_i        (bank.read_ready),
      .data_i              (bank.data),
      .data_poison_i       (bank.data_poison),
      .force_valid_i       (residency.force_valid),
      .force_slot_i        (residency.force_slot),
      .forced_wait_o       (bank.forced_read_wait),
      .readout_done_valid_o(residency.readout_done_valid),
      .readout_done_slot_o (residency.readout_done_slot),
      .recall_valid_i      (recall_accept),
      .recall_tag_i        (recall_wb_tag_o),
      .recall_data_i       (recall_wb_data_i),
      .recall_poison_i     (recall_wb_poison_i),
      .recall_free_o       (recall_free),
      .send_o              (send),
      .entry_tag_o         (entry_tag),
      .entry_data_o        (entry_data),
      .entry_poison_o      (entry_poison),
      .take_valid_i        (take_valid),
      .take_index_i        (take_index),
      .release_valid_i     (release_valid),
      .release_index_i     (release_index),
      .read_expected_o     (read_expected)
  );

  // WRITE LANES
  zam_fill_wb_lanes #(
      .ENTRIES(WB_ENTRIES)
  ) u_lanes (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni[ZAM_FILL_RESET_LANES]),
      .send_i           (send),
      .entry_tag_i      (entry_tag),
      .entry_data_i     (entry_data),
      .entry_poison_i   (entry_poison),
      .table_line_addr_i(table_line_addr),
      .take_valid_o     (take_valid),
      .take_index_o     (take_index),
      .release_valid_o  (release_valid),
      .release_index_o  (release_index),
      .lwr_valid_o      (lwr_valid),
      .lwr_ready_i      (lwr_ready),
      .lwr_line_addr_o  (lwr_line_addr),
      .lwr_tag_o        (lwr_tag),
      .lwr_beat_o       (lwr_beat),
      .lwr_data_o       (lwr_data),
      .lwr_poison_o     (lwr_poison)
  );

  assign lwr_ready = {lwr1_ready_i, lwr0_ready_i};
  assign lwr0_valid_o = lwr_valid[0];
  assign lwr0_addr_o = lwr_line_addr[0];
  assign lwr0_tag_o = lwr_tag[0];
  assign lwr0_beat_o = lwr_beat[0];
  assign lwr0_data_o = lwr_data[0];
  assign lwr0_poison_o = lwr_poison[0];
  assign lwr1_valid_o = lwr_valid[1];
  assign lwr1_addr_o = lwr_line_addr[1];
  assign lwr1_tag_o = lwr_tag[1];
  assign lwr1_beat_o = lwr_beat[1];
  assign lwr1_data_o = lwr_data[1];
  assign lwr1_poison_o = lwr_poison[1];

  // POISONED FILLS
  zam_fill_poison u_poison (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni[ZAM_FILL_RESET_POISON]),
      .held_valid_i    (residency.held_valid),
      .held_line_addr_i(held_line_addr),
      .held_poison_i   (residency.held_poison),
      .err_valid_o     (err_valid_o),
      .err_o           (err_o)
  );

  // PERFORMANCE
  assign perf_write_back_o = ack;

endmodule
