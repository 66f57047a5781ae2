// Handshake, ownership and ordering rules of the fill and write-back engine.
module zam_fill_engine_chk
  import zam_pkg::*;
#(
    parameter int unsigned FILL_BUFFERS = 16,
    parameter int unsigned WB_BUFFERS = 8,
    parameter int unsigned RESERVE = ZAM_RECALLS,
    parameter int unsigned SNAPSHOTS = 2,  // candidate sets of victim choice
    parameter int unsigned TABLE_COUNT_W = $clog2(ZAM_WB_ENTRIES + 1),
    parameter int unsigned STAGE_INDEX_W = $clog2(FILL_BUFFERS)
) (
    input logic clk_i,
    input logic rst_ni,

    // VICTIM CHOICE
    input logic                                              look_hold_valid,
    input logic            [   ZAM_SET_W-1:0]                look_hold_set,
    input logic                                              look_next_valid,
    input logic            [   ZAM_SET_W-1:0]                look_next_set,
    input logic                                              advance,
    input logic                                              append_valid,
    input zam_slot_t                                         append_slot,
    input logic                                              req_valid,
    input zam_line_addr_t                                    req_line_addr,
    input logic                                              grant,
    input zam_slot_t                                         slot,
    input logic                                              victim_valid,
    input zam_line_addr_t                                    victim_line_addr,
    input logic            [   ZAM_BEATS-1:0]                victim_poison,
    input logic            [   ZAM_SLOTS-1:0]                slot_busy,
    input zam_slot_state_e [   ZAM_SLOTS-1:0]                state,
    input zam_tag_t        [   ZAM_SLOTS-1:0]                tag,
    input logic            [   ZAM_SLOTS-1:0][ZAM_BEATS-1:0] poison,
    input logic                                              commit,
    input logic                                              victim_alloc,
    input logic            [ZAM_WB_TAG_W-1:0]                victim_tag,

    // TABLE
    input logic           [ZAM_WB_ENTRIES-1:0] table_valid,
    input zam_line_addr_t [ZAM_WB_ENTRIES-1:0] table_line_addr,
    input logic                                readout_push_ready,
    input logic           [ZAM_WB_ENTRIES-1:0] table_block_valid,

    // REQUESTS AND FILLS
    input logic                                                 lrq_valid_o,
    input logic                                                 lrq_ready_i,
    input logic      [ZAM_LINE_ADDR_W-1:0]                      lrq_addr_o,
    input logic      [     ZAM_MSHR_W-1:0]                      lrq_tag_o,
    input logic                                                 lrd0_valid_i,
    input logic                                                 lrd0_ready_o,
    input logic      [     ZAM_MSHR_W-1:0]                      lrd0_tag_i,
    input logic                                                 lrd0_beat_i,
    input logic                                                 lrd0_poison_i,
    input logic      [     ZAM_BEAT_W-1:0]                      lrd0_data_i,
    input logic                                                 lrd1_valid_i,
    input logic                                                 lrd1_ready_o,
    input logic      [     ZAM_MSHR_W-1:0]                      lrd1_tag_i,
    input logic                                                 lrd1_beat_i,
    input logic                                                 lrd1_poison_i,
    input logic      [     ZAM_BEAT_W-1:0]                      lrd1_data_i,
    input logic      [      ZAM_MSHRS-1:0]                      mshr_valid,
    input zam_slot_t [      ZAM_MSHRS-1:0]                      mshr_slot,
    input logic      [      ZAM_MSHRS-1:0]                      mshr_beat0,
    input logic      [    ZAM_RECALLS-1:0]                      recall_block_valid_i,
    input logic      [    ZAM_RECALLS-1:0][ZAM_LINE_ADDR_W-1:0] recall_block_addr_i,
    input logic      [   FILL_BUFFERS-1:0]                      stage_valid,
    input logic      [ ZAM_FILL_LANES-1:0]                      stage_write_valid,
    input logic      [ ZAM_FILL_LANES-1:0][  STAGE_INDEX_W-1:0] stage_write_index,
    input logic      [      ZAM_WORDS-1:0][  STAGE_INDEX_W-1:0] stage_offer_index,
    input logic                                                 candidate_valid,
    input logic                                                 candidate_recalled,

    // BANKS
    input logic           [  ZAM_WORDS-1:0]                 fill_valid,
    input zam_slot_t      [  ZAM_WORDS-1:0]                 fill_slot,
    input logic           [  ZAM_WORDS-1:0][ZAM_WORD_W-1:0] fill_data,
    input logic           [  ZAM_WORDS-1:0]                 fill_ready,
    input logic           [  ZAM_WORDS-1:0]                 read_valid,
    input zam_slot_t      [  ZAM_WORDS-1:0]                 read_slot,
    input zam_line_addr_t [  ZAM_WORDS-1:0]                 read_line_addr,
    input logic           [  ZAM_WORDS-1:0]                 read_ready,
    input logic           [  ZAM_WORDS-1:0]                 data_valid,
    input zam_slot_t      [  ZAM_WORDS-1:0]                 data_slot,
    input logic           [  ZAM_WORDS-1:0]                 read_expected,
    input logic           [  ZAM_SLOTS-1:0]                 readout_pending,
    input logic                                             forced_read_wait,
    input logic                                             forced_fill_wait,
    input logic           [ZAM_RECALLS-1:0]                 force_valid,
    input zam_slot_t      [ZAM_RECALLS-1:0]                 force_slot,

    // WRITE-BACK STAGING
    input logic      [ ZAM_WORDS-1:0][WB_BUFFERS-1:0] wb_grant,
    input logic      [  WB_BUFFERS:0]                 wb_valid,
    input zam_slot_t [WB_BUFFERS-1:0]                 wb_slot,
    input logic      [WB_BUFFERS-1:0][ ZAM_WORDS-1:0] wb_read_waiting,

    // RESIDENCY
    input logic                                               filling_valid,
    input zam_slot_t                                          filling_slot,
    input logic           [ZAM_FILL_LANES-1:0]                held_valid,
    input zam_slot_t      [ZAM_FILL_LANES-1:0]                held_slot,
    input zam_line_addr_t [ZAM_FILL_LANES-1:0]                held_line_addr,
    input logic           [ZAM_FILL_LANES-1:0][ZAM_BEATS-1:0] held_poison,
    input logic                                               ready_valid,
    input zam_slot_t                                          ready_slot,
    input logic                                               readout_done_valid,
    input zam_slot_t                                          readout_done_slot,

    // WRITE-BACK LANES AND ACKNOWLEDGE
    input logic                       lwr0_valid_o,
    input logic                       lwr0_ready_i,
    input logic [ZAM_LINE_ADDR_W-1:0] lwr0_addr_o,
    input logic [   ZAM_WB_TAG_W-1:0] lwr0_tag_o,
    input logic                       lwr0_beat_o,
    input logic [     ZAM_BEAT_W-1:0] lwr0_data_o,
    input logic                       lwr0_poison_o,
    input logic                       lwr1_valid_o,
    input logic                       lwr1_ready_i,
    input logic [ZAM_LINE_ADDR_W-1:0] lwr1_addr_o,
    input logic [   ZAM_WB_TAG_W-1:0] lwr1_tag_o,
    input logic                       lwr1_beat_o,
    input logic [     ZAM_BEAT_W-1:0] lwr1_data_o,
    input logic                       lwr1_poison_o,
    input logic                       lwa_valid_i,
    input logic                       lwa_ready_o,
    input logic [   ZAM_WB_TAG_W-1:0] lwa_tag_i,

    // HOOKS
    input logic                            refill_req_valid_i,
    input logic                            refill_req_ready_o,
    input zam_slot_t                       refill_req_slot_i,
    input logic      [ZAM_LINE_ADDR_W-1:0] refill_line_addr,
    input logic                            recall_wb_valid_i,
    input logic                            recall_wb_ready_o,
    input logic      [ZAM_LINE_ADDR_W-1:0] recall_wb_line_addr_i,
    input logic      [      ZAM_BEATS-1:0] recall_wb_poison_i,
    input logic      [   ZAM_WB_TAG_W-1:0] recall_wb_tag_o,
    input logic                            wb_ack_valid_o,
    input logic                            err_valid_o,
    input logic                            perf_fill_o,
    input logic                            perf_write_back_o,

    // STATE SEEN BY THE FILL PROOF
    input logic                                               mshr_pick,
    input logic           [     ZAM_SLOTS-1:0]                mshr_eligible,
    input zam_slot_t                                          mshr_pick_slot,
    input logic                                               mshr_free_found,
    input logic           [    ZAM_MSHR_W-1:0]                mshr_free_tag,
    input logic           [     ZAM_SLOTS-1:0]                pending,
    input logic           [     ZAM_SLOTS-1:0]                table_wait,
    input zam_slot_t                                          candidate_slot,
    input zam_line_addr_t                                     candidate_line_addr,
    input logic           [     SNAPSHOTS-1:0][ ZAM_WAYS-1:0] victim_free_any,
    input logic           [     SNAPSHOTS-1:0][ZAM_WAY_W-1:0] victim_way,
    input logic                                               victim_advance,
    input logic           [     SNAPSHOTS-1:0]                snap_valid,
    input logic           [     SNAPSHOTS-1:0][ZAM_SET_W-1:0] snap_set,
    input logic           [     SNAPSHOTS-1:0][ ZAM_WAYS-1:0] snap_invalid,
    input logic           [     SNAPSHOTS-1:0][ ZAM_WAYS-1:0] snap_blocked,
    input zam_tag_t       [     SNAPSHOTS-1:0][ ZAM_WAYS-1:0] snap_tag,
    input logic                                               commit_blocked,
    input logic                                               refill_blocked,
    input logic           [ZAM_WB_ENTRIES-1:0]                table_commit_match,
    input logic           [  ZAM_WB_TAG_W-1:0]                table_commit_index,
    input logic           [ZAM_WB_ENTRIES-1:0]                table_refill_match,
    input logic           [  ZAM_WB_TAG_W-1:0]                table_refill_index,
    input logic           [ TABLE_COUNT_W-1:0]                table_count,
    input logic                                               table_room,
    input logic                                               table_recall_room,
    input zam_slot_t      [ZAM_WB_ENTRIES-1:0]                table_block_slot
);

  logic [ZAM_FILL_LANES-1:0] lrd_accept;
  logic [ZAM_FILL_LANES-1:0][ZAM_MSHR_W-1:0] lrd_tag;
  logic [ZAM_FILL_LANES-1:0] lrd_beat;
  logic [ZAM_FILL_LANES-1:0] lrd_poison;
  logic [ZAM_FILL_LANES-1:0] lrd_last;
  logic [ZAM_MSHRS-1:0] beat0_poison_q;  // poison of each MSHR's beat 0
  logic [ZAM_WB_LANES-1:0] lwr_valid;
  logic [ZAM_WB_LANES-1:0] lwr_ready;
  logic [ZAM_WB_LANES-1:0][ZAM_WB_TAG_W-1:0] lwr_tag;
  logic [ZAM_WB_LANES-1:0][ZAM_LINE_ADDR_W-1:0] lwr_addr;
  logic [ZAM_WB_LANES-1:0] lwr_beat;
  logic [ZAM_WB_ENTRIES-1:0] sent_q;  // both beats of the entry accepted
  logic [ZAM_SLOTS-1:0] engine_busy;  // from victim choice or refill until the line is ready
  logic lrq_waiting_q;
  logic [ZAM_RECALLS-1:0] block_valid_q;
  logic [ZAM_RECALLS-1:0][ZAM_LINE_ADDR_W-1:0] block_addr_q;
  logic lrq_new;
  logic lrq_in_table;
  logic lrq_recalled;
  logic mshr_slot_twice;
  logic lane_in_table_ok;
  logic ack_accept;
  int stage_free;
  logic stage_room_q;
  int held_backlog_q;

  assign lrd_accept = {lrd1_valid_i & lrd1_ready_o, lrd0_valid_i & lrd0_ready_o};
  assign lrd_tag = {lrd1_tag_i, lrd0_tag_i};
  assign lrd_beat = {lrd1_beat_i, lrd0_beat_i};
  assign lrd_poison = {lrd1_poison_i, lrd0_poison_i};
  assign lrd_last = lrd_accept & lrd_beat;
  assign lwr_valid = {lwr1_valid_o, lwr0_valid_o};
  assign lwr_ready = {lwr1_ready_i, lwr0_ready_i};
  assign lwr_tag = {lwr1_tag_o, lwr0_tag_o};
  assign lwr_addr = {lwr1_addr_o, lwr0_addr_o};
  assign lwr_beat = {lwr1_beat_o, lwr0_beat_o};
  assign ack_accept = lwa_valid_i & lwa_ready_o;

  // CHANNEL RULES
  zam_handshake_chk #(
      .WIDTH(ZAM_LINE_ADDR_W + ZAM_MSHR_W)
  ) u_lrq (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(lrq_valid_o),
      .ready_i(lrq_ready_i),
      .data_i ({lrq_addr_o, lrq_tag_o})
  );

  zam_handshake_chk #(
      .WIDTH(ZAM_LINE_ADDR_W + ZAM_WB_TAG_W + 1 + ZAM_BEAT_W + 1)
  ) u_lwr0 (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(lwr0_valid_o),
      .ready_i(lwr0_ready_i),
      .data_i ({lwr0_addr_o, lwr0_tag_o, lwr0_beat_o, lwr0_data_o, lwr0_poison_o})
  );

  zam_handshake_chk #(
      .WIDTH(ZAM_LINE_ADDR_W + ZAM_WB_TAG_W + 1 + ZAM_BEAT_W + 1)
  ) u_lwr1 (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(lwr1_valid_o),
      .ready_i(lwr1_ready_i),
      .data_i ({lwr1_addr_o, lwr1_tag_o, lwr1_beat_o, lwr1_data_o, lwr1_poison_o})
  );

  zam_handshake_chk #(
      .WIDTH(ZAM_LINE_ADDR_W + ZAM_BEATS)
  ) u_recall_wb (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(recall_wb_valid_i),
      .ready_i(recall_wb_ready_o),
      .data_i ({recall_wb_line_addr_i, recall_wb_poison_i})
  );

  // QUIET IN RESET
  a_reset_quiet :
  assert property (@(posedge clk_i) !rst_ni |-> !lrq_valid_o && !lrd0_ready_o && !lrd1_ready_o
      && !lwr0_valid_o && !lwr1_valid_o && !lwa_ready_o && !refill_req_ready_o
      && !recall_wb_ready_o && !grant && fill_valid == '0 && read_valid == '0 && !filling_valid
      && held_valid == '0 && !ready_valid && !readout_done_valid && !wb_ack_valid_o && !err_valid_o
      && !perf_fill_o && !perf_write_back_o);

  // VICTIM CHOICE
  logic grant_recalled;

  a_grant_in_set :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      grant |-> slot[ZAM_SLOT_W-1-:ZAM_SET_W] == zam_set_of(
      req_line_addr
  ));

  // The grant comes from the snapshot of the set named for this op in the
  // previous cycle, never from the ways as they are now.
  logic                 named_valid_q;
  logic [ZAM_SET_W-1:0] named_set_q;

  always_ff @(posedge clk_i) begin
    named_valid_q <= rst_ni && (advance ? look_next_valid : look_hold_valid);
    named_set_q   <= advance ? look_next_set : look_hold_set;
  end

  a_grant_has_snapshot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      grant |-> named_valid_q && (named_set_q == slot[ZAM_SLOT_W-1-:ZAM_SET_W]));

  a_grant_not_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      grant |-> !slot_busy[slot] && !engine_busy[slot]
      && (state[slot] == ZAM_SLOT_INVALID || state[slot] == ZAM_SLOT_VALID));

  a_victim_is_valid_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      grant |-> victim_valid == (state[slot] == ZAM_SLOT_VALID));

  a_victim_address :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      grant && victim_valid |-> victim_line_addr == {tag[slot], zam_set_of(
      req_line_addr
  )});

  // The victim's poison comes from the snapshot and must equal the poison
  // that the directory holds for the way in the grant cycle.
  a_victim_poison :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      grant && victim_valid |-> victim_poison == poison[slot]);

  a_victim_table_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) victim_alloc |-> $countones(
      table_valid
  ) + RESERVE < ZAM_WB_ENTRIES && !table_valid[victim_tag]);

  // A way whose line had an accepted recall in the previous cycle is left for
  // the recall to drain. A recall accepted in the grant cycle comes second.
  logic [ZAM_RECALLS-1:0] recall_block_valid_q;
  logic [ZAM_RECALLS-1:0][ZAM_LINE_ADDR_W-1:0] recall_block_addr_q;

  always_ff @(posedge clk_i) begin
    recall_block_valid_q <= rst_ni ? recall_block_valid_i : '0;
    recall_block_addr_q  <= recall_block_addr_i;
  end

  always_comb begin
    grant_recalled = 1'b0;
    for (int index = 0; index < ZAM_RECALLS; index++) begin
      if (recall_block_valid_q[index] && recall_block_valid_i[index]
          && state[slot] != ZAM_SLOT_INVALID
          && recall_block_addr_q[index] == {tag[slot], slot[ZAM_SLOT_W-1-:ZAM_SET_W]}) begin
        grant_recalled = 1'b1;
      end
    end
  end

  a_grant_not_recalled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) commit |-> !grant_recalled);

  // An op that hits in A2 links at the end of the snapshot cycle, so its way
  // stays masked in the choice cycle even if its last pass retires then.
  a_appended_way_not_granted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) append_valid |=> !(grant && slot == $past(
      append_slot
  )));

  a_no_second_alloc_of_way :
  assert property (@(posedge clk_i) disable iff (!rst_ni) commit |=> !(commit && slot == $past(
      slot
  )));

  a_commit_is_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) commit == (req_valid && grant));

  a_readout_queue_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) victim_alloc |-> readout_push_ready);

  // SLOTS OWNED BY THE ENGINE
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      engine_busy <= '0;
    end else begin
      if (ready_valid) begin
        engine_busy[ready_slot] <= 1'b0;
      end
      if (commit) begin
        engine_busy[slot] <= 1'b1;
      end
      if (refill_req_valid_i && refill_req_ready_o) begin
        engine_busy[refill_req_slot_i] <= 1'b1;
      end
    end
  end

  // WRITE-BACK TABLE
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      sent_q <= '0;
    end else begin
      for (int lane = 0; lane < ZAM_WB_LANES; lane++) begin
        if (lwr_valid[lane] && lwr_ready[lane] && lwr_beat[lane]) begin
          sent_q[lwr_tag[lane]] <= 1'b1;
        end
      end
      if (ack_accept) begin
        sent_q[lwa_tag_i] <= 1'b0;
      end
    end
  end

  a_ack_after_last_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ack_accept |-> table_valid[lwa_tag_i] && sent_q[lwa_tag_i]);

  always_comb begin
    lane_in_table_ok = 1'b1;
    for (int lane = 0; lane < ZAM_WB_LANES; lane++) begin
      if (lwr_valid[lane] && (!table_valid[lwr_tag[lane]]
          || table_line_addr[lwr_tag[lane]] != lwr_addr[lane] || sent_q[lwr_tag[lane]])) begin
        lane_in_table_ok = 1'b0;
      end
    end
  end

  a_write_back_of_table_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lane_in_table_ok);

  // A waiting line points at an entry that is still held.
  a_block_on_live_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (table_block_valid & ~table_valid) == '0);

  a_recall_entry_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      recall_wb_valid_i && recall_wb_ready_o |-> !table_valid[recall_wb_tag_o]
      && !(victim_alloc && victim_tag == recall_wb_tag_o));

  // READ REQUESTS
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      lrq_waiting_q <= 1'b0;
      block_valid_q <= '0;
    end else begin
      lrq_waiting_q <= lrq_valid_o & ~lrq_ready_i;
      block_valid_q <= recall_block_valid_i;
    end
    block_addr_q <= recall_block_addr_i;
  end

  assign lrq_new = lrq_valid_o & ~lrq_waiting_q;

  always_comb begin
    lrq_in_table = 1'b0;
    lrq_recalled = 1'b0;
    mshr_slot_twice = 1'b0;
    for (int index = 0; index < ZAM_WB_ENTRIES; index++) begin
      if (table_valid[index] && table_line_addr[index] == lrq_addr_o) begin
        lrq_in_table = 1'b1;
      end
    end
    for (int index = 0; index < ZAM_RECALLS; index++) begin
      if (block_valid_q[index] && block_addr_q[index] == lrq_addr_o) begin
        lrq_recalled = 1'b1;
      end
    end
    for (int first = 0; first < ZAM_MSHRS; first++) begin
      for (int second = first + 1; second < ZAM_MSHRS; second++) begin
        if (mshr_valid[first] && mshr_valid[second] && mshr_slot[first] == mshr_slot[second]) begin
          mshr_slot_twice = 1'b1;
        end
      end
    end
  end

  a_no_read_of_table_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lrq_valid_o |-> !lrq_in_table);

  // A request offered in the cycle a block starts was chosen before it.
  a_no_read_under_recall :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lrq_new |-> !lrq_recalled);

  a_request_holds_mshr :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lrq_valid_o |-> mshr_valid[lrq_tag_o] && !mshr_beat0[lrq_tag_o]);

  a_one_mshr_per_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !mshr_slot_twice);

  // FILL BEATS
  for (genvar lane = 0; lane < ZAM_FILL_LANES; lane++) begin : g_fill_lane
    a_beat_for_sent_request :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        lrd_accept[lane] |-> mshr_valid[lrd_tag[lane]]
        && !(lrq_valid_o && lrq_tag_o == lrd_tag[lane]));

    a_beat_order :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        lrd_accept[lane] |-> mshr_beat0[lrd_tag[lane]] == lrd_beat[lane]);
  end

  a_lanes_carry_other_fills :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &lrd_accept |-> lrd_tag[0] != lrd_tag[1]);

  always_comb begin
    stage_free = 0;
    for (int index = 0; index < FILL_BUFFERS; index++) begin
      stage_free += int'(!stage_valid[index]);
    end
  end

  a_stage_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(lrd_accept) <= stage_free);

  // HELD REPORTS
  // Every last beat is reported on its own lane in the cycle it is accepted,
  // and the poison bits of the report follow in the next cycle.
  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < ZAM_FILL_LANES; lane++) begin
      if (lrd_accept[lane] && !lrd_beat[lane]) begin
        beat0_poison_q[lrd_tag[lane]] <= lrd_poison[lane];
      end
    end
  end

  for (genvar lane = 0; lane < ZAM_FILL_LANES; lane++) begin : g_held
    logic poison_due_q;  // a held report in the last cycle
    logic [ZAM_BEATS-1:0] poison_expected_q;

    always_ff @(posedge clk_i) begin
      poison_due_q <= rst_ni && held_valid[lane];
      poison_expected_q <= {lrd_poison[lane], beat0_poison_q[lrd_tag[lane]]};
    end

    a_held_on_last_beat :
    assert property (@(posedge clk_i) disable iff (!rst_ni) held_valid[lane] == lrd_last[lane]);

    a_held_slot :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        held_valid[lane] |-> held_slot[lane] == mshr_slot[lrd_tag[lane]]);

    a_held_poison_next_cycle :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        poison_due_q |-> held_poison[lane] == poison_expected_q);
  end

  a_held_slots_differ :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      &held_valid |-> held_slot[0] != held_slot[1]);

  // A fill takes two beats on one lane and at most ZAM_MSHRS are outstanding,
  // so held reports outrun one per cycle by at most half that many. The
  // report queue of zam_fill_poison is sized by this bound.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      held_backlog_q <= '0;
    end else if (held_backlog_q + $countones(held_valid) > 0) begin
      held_backlog_q <= held_backlog_q + $countones(held_valid) - 1;
    end
  end

  a_held_backlog_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) held_backlog_q <= int'(ZAM_MSHRS / 2));

  // Beats are refused only while fill staging is short of room.
  always_ff @(posedge clk_i) begin
    stage_room_q <= stage_free - $countones(lrd_accept) >= int'(ZAM_FILL_LANES);
  end

  a_lanes_ready_with_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      rst_ni
  ) && stage_room_q |-> lrd0_ready_o && lrd1_ready_o);

  a_mshr_reuse_next_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lrd_last != '0 && &mshr_valid && !lrq_valid_o && candidate_valid && !candidate_recalled
      |=> lrq_valid_o && lrq_tag_o == $past(
      lrd_last[0] ? lrd_tag[0] : lrd_tag[1]
  ));

  // VICTIM LINE OF EACH SLOT
  zam_line_addr_t [ZAM_SLOTS-1:0] victim_line_q;

  always_ff @(posedge clk_i) begin
    if (commit && victim_valid) begin
      victim_line_q[slot] <= victim_line_addr;
    end
  end

  // BANKS
  for (genvar bank = 0; bank < ZAM_WORDS; bank++) begin : g_bank
    a_readout_line_addr :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        read_valid[bank] |-> read_line_addr[bank] == victim_line_q[read_slot[bank]]);

    a_fill_after_readout :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        fill_valid[bank] && fill_ready[bank] |-> !readout_pending[fill_slot[bank]]
        && engine_busy[fill_slot[bank]]);

    a_readout_of_own_slot :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        read_valid[bank] |-> engine_busy[read_slot[bank]] && readout_pending[read_slot[bank]]);

    a_readout_data_timing :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        read_expected[bank] |-> data_valid[bank]);

    a_readout_data_slot :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        read_valid[bank] && read_ready[bank] ##2 1'b1 |-> data_slot[bank] == $past(
        read_slot[bank], 2
    ));
  end

  // STAGED WORDS
  // Every word offered to a bank is the word of its beat as the lane
  // delivered it. Staging writes a beat's data one cycle after the beat, so
  // no buffer may be offered while that write is still due.
  logic [ZAM_FILL_LANES-1:0][ZAM_BEAT_W-1:0] lrd_data;
  logic [ZAM_SLOTS-1:0][ZAM_BEATS-1:0][ZAM_BEAT_W-1:0] beat_data_q;

  assign lrd_data = {lrd1_data_i, lrd0_data_i};

  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < ZAM_FILL_LANES; lane++) begin
      if (lrd_accept[lane]) begin
        beat_data_q[mshr_slot[lrd_tag[lane]]][lrd_beat[lane]] <= lrd_data[lane];
      end
    end
  end

  for (genvar bank = 0; bank < ZAM_WORDS; bank++) begin : g_staged_word
    localparam int unsigned HALF = bank / ZAM_WORDS_PER_BEAT;
    localparam int unsigned WORD = bank % ZAM_WORDS_PER_BEAT;
    logic write_due;
    logic [ZAM_WORD_W-1:0] beat_word;

    assign beat_word = beat_data_q[fill_slot[bank]][HALF][WORD*ZAM_WORD_W+:ZAM_WORD_W];

    always_comb begin
      write_due = 1'b0;
      for (int lane = 0; lane < ZAM_FILL_LANES; lane++) begin
        if (stage_write_valid[lane] && stage_write_index[lane] == stage_offer_index[bank]) begin
          write_due = 1'b1;
        end
      end
    end

    a_offer_after_data_write :
    assert property (@(posedge clk_i) disable iff (!rst_ni) fill_valid[bank] |-> !write_due);

    a_fill_word_of_beat :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        fill_valid[bank] |-> fill_data[bank] == beat_word);
  end

  // FORCED SLOTS
  function automatic logic is_forced(zam_slot_t slot_index);
    for (int entry = 0; entry < ZAM_RECALLS; entry++) begin
      if (force_valid[entry] && force_slot[entry] == slot_index) return 1'b1;
    end
    return 1'b0;
  endfunction

  a_forced_wait_needs_force :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      forced_read_wait || forced_fill_wait |-> force_valid != '0);

  // Forced victim readouts first. A staged victim whose slot was forced in
  // the previous cycle and still waits on a bank takes that bank's grant
  // ahead of every unforced readout. The force is matched here again from
  // the ports, not from the stage's own register.
  logic [WB_BUFFERS-1:0] wb_forced_before;
  always_ff @(posedge clk_i) begin
    wb_forced_before <= '0;
    for (int index = 0; index < WB_BUFFERS; index++) begin
      for (int entry = 0; entry < ZAM_RECALLS; entry++) begin
        if (rst_ni && force_valid[entry] && force_slot[entry] == wb_slot[index]
            && wb_valid[index] && wb_read_waiting[index] != '0) begin
          wb_forced_before[index] <= 1'b1;
        end
      end
    end
  end

  for (genvar bank = 0; bank < ZAM_WORDS; bank++) begin : g_forced_read
    logic [WB_BUFFERS-1:0] forced_waiting;
    for (genvar index = 0; index < WB_BUFFERS; index++) begin : g_buffer
      assign forced_waiting[index] = wb_forced_before[index] && wb_valid[index]
          && wb_read_waiting[index][bank];
    end

    a_forced_read_first :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        forced_waiting != '0 |-> (wb_grant[bank] & ~forced_waiting) == '0);
  end

  // An offered word of a forced slot is not replaced before it is written.
  for (genvar bank = 0; bank < ZAM_WORDS; bank++) begin : g_forced_bank
    a_forced_offer_kept :
    assert property (@(posedge clk_i) disable iff (!rst_ni) fill_valid[bank] && is_forced(
        fill_slot[bank]
    ) && !fill_ready[bank] ##1 is_forced(
        $past(fill_slot[bank])
    ) |-> fill_valid[bank] && fill_slot[bank] == $past(
        fill_slot[bank]
    ));
  end

  // RESIDENCY
  a_filling_own_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      filling_valid |-> engine_busy[filling_slot]);

  a_ready_own_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ready_valid |-> engine_busy[ready_slot] && !readout_pending[ready_slot]);

  a_readout_done_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      readout_done_valid |-> readout_pending[readout_done_slot]);

  // WRITE LANES
  for (genvar lane = 0; lane < ZAM_WB_LANES; lane++) begin : g_wb_lane
    a_second_beat_follows :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        lwr_valid[lane] && lwr_ready[lane] && !lwr_beat[lane]
        |=> lwr_valid[lane] && lwr_beat[lane] && $stable(
        lwr_tag[lane]
    ) && $stable(
        lwr_addr[lane]
    ));

    a_second_beat_only_after_first :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        lwr_valid[lane] && lwr_beat[lane] |-> $past(
        lwr_valid[lane]
    ) && ($past(
        !lwr_beat[lane] && lwr_ready[lane]
    ) || $past(
        lwr_beat[lane] && !lwr_ready[lane]
    )));
  end

  a_lanes_carry_other_lines :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &lwr_valid |-> lwr_tag[0] != lwr_tag[1]);

  // REFILL
  a_refill_free_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      refill_req_valid_i && refill_req_ready_o |-> !engine_busy[refill_req_slot_i]
      && !(commit && slot == refill_req_slot_i));

  // READ REQUESTS PER LINE
  // Every victim grant or refill owes one ReadUnique for its line, kept per
  // slot. A line counts as filling from its accepted ReadUnique until its
  // last beat is taken. Both are recorded from the ports only.
  logic           [ZAM_SLOTS-1:0] read_owed_q;
  zam_line_addr_t [ZAM_SLOTS-1:0] read_owed_line_q;
  logic           [ZAM_MSHRS-1:0] fill_open_q;
  zam_line_addr_t [ZAM_MSHRS-1:0] fill_open_line_q;
  logic           [ ZAM_WAYS-1:0] lrq_owed_way;
  logic           [ ZAM_WAYS-1:0] lrq_held_way;
  logic                           lrq_filling;
  logic           [ZAM_SET_W-1:0] lrq_set;

  assign lrq_set = zam_set_of(lrq_addr_o);

  always_comb begin
    for (int way = 0; way < ZAM_WAYS; way++) begin
      zam_slot_t way_slot;
      way_slot = {lrq_set, ZAM_WAY_W'(way)};
      lrq_owed_way[way] = read_owed_q[way_slot] && read_owed_line_q[way_slot] == lrq_addr_o;
      lrq_held_way[way] = (state[way_slot] == ZAM_SLOT_VALID
          || state[way_slot] == ZAM_SLOT_DRAINING) && tag[way_slot] == zam_tag_of(lrq_addr_o);
    end
    lrq_filling = 1'b0;
    for (int mshr = 0; mshr < ZAM_MSHRS; mshr++) begin
      if (fill_open_q[mshr] && fill_open_line_q[mshr] == lrq_addr_o) begin
        lrq_filling = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      read_owed_q <= '0;
      fill_open_q <= '0;
    end else begin
      if (lrq_valid_o && lrq_ready_i) begin
        for (int way = 0; way < ZAM_WAYS; way++) begin
          if (lrq_owed_way[way]) begin
            read_owed_q[{lrq_set, ZAM_WAY_W'(way)}] <= 1'b0;
          end
        end
      end
      if (commit) begin
        read_owed_q[slot] <= 1'b1;
      end
      if (refill_req_valid_i && refill_req_ready_o) begin
        read_owed_q[refill_req_slot_i] <= 1'b1;
      end
      for (int lane = 0; lane < ZAM_FILL_LANES; lane++) begin
        if (lrd_last[lane]) begin
          fill_open_q[lrd_tag[lane]] <= 1'b0;
        end
      end
      if (lrq_valid_o && lrq_ready_i) begin
        fill_open_q[lrq_tag_o] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (commit) begin
      read_owed_line_q[slot] <= req_line_addr;
    end
    if (refill_req_valid_i && refill_req_ready_o) begin
      read_owed_line_q[refill_req_slot_i] <= refill_line_addr;
    end
    if (lrq_valid_o && lrq_ready_i) begin
      fill_open_line_q[lrq_tag_o] <= lrq_addr_o;
    end
  end

  a_read_once_per_miss :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lrq_valid_o |-> $onehot(lrq_owed_way));

  a_read_not_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lrq_valid_o |-> lrq_held_way == '0);

  a_read_not_filling :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lrq_valid_o |-> !lrq_filling);

  // A held line carries the address of its ReadUnique, which the directory
  // still shows for its slot.
  for (genvar lane = 0; lane < ZAM_FILL_LANES; lane++) begin : g_held_line
    a_held_line_addr :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        held_valid[lane] |-> held_line_addr[lane] == fill_open_line_q[lrd_tag[lane]]
        && held_line_addr[lane] == {tag[held_slot[lane]], held_slot[lane][ZAM_SLOT_W-1-:ZAM_SET_W]});
  end

  // FILL PROOF HELPERS
  // Each assertion below is the twin of the induction helper of the fill
  // engine proof with the same name after the prefix. The proof follows one
  // line and its set, and the twins follow every line and every set. The
  // proof keeps its own directory, which is the line buffer directory here,
  // so a drain and a release with refill are taken from its state changes.
  zam_slot_state_e [ZAM_SLOTS-1:0] state_q;
  logic [ZAM_SLOTS-1:0] drained;  // valid before, draining now
  logic [ZAM_SLOTS-1:0] refill_owed;  // released with refill, request not taken
  logic [ZAM_SLOTS-1:0] refill_owed_q;
  logic [ZAM_SLOTS-1:0][ZAM_WB_TAG_W-1:0] blocker_q;  // entry that held back the slot
  logic [ZAM_MSHRS-1:0] first_beat_q;  // beat 0 taken, beat 1 not yet
  logic [ZAM_WB_ENTRIES-1:0] entry_kept_q;  // entry filled at the table ports
  zam_line_addr_t [ZAM_WB_ENTRIES-1:0] entry_line_q;
  logic refill_accept;
  logic recall_accept;

  assign refill_accept = refill_req_valid_i & refill_req_ready_o;
  assign recall_accept = recall_wb_valid_i & recall_wb_ready_o;

  for (genvar index = 0; index < ZAM_SLOTS; index++) begin : g_slot_change
    assign drained[index] = state[index] == ZAM_SLOT_DRAINING && state_q[index] == ZAM_SLOT_VALID;
    assign refill_owed[index] = refill_owed_q[index]
        || (state[index] == ZAM_SLOT_NEED_FILL && state_q[index] == ZAM_SLOT_DRAINING);
  end

  always_ff @(posedge clk_i) begin
    state_q <= state;
  end

  // Records kept at the ports
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      refill_owed_q <= '0;
      first_beat_q  <= '0;
      entry_kept_q  <= '0;
    end else begin
      refill_owed_q <= refill_owed;
      if (refill_accept) begin
        refill_owed_q[refill_req_slot_i] <= 1'b0;
      end
      for (int lane = 0; lane < ZAM_FILL_LANES; lane++) begin
        if (lrd_accept[lane] && !lrd_beat[lane]) begin
          first_beat_q[lrd_tag[lane]] <= 1'b1;
        end
        if (lrd_last[lane]) begin
          first_beat_q[lrd_tag[lane]] <= 1'b0;
        end
      end
      if (ack_accept) begin
        entry_kept_q[lwa_tag_i] <= 1'b0;
      end
      if (victim_alloc) begin
        entry_kept_q[victim_tag] <= 1'b1;
      end
      if (recall_accept) begin
        entry_kept_q[recall_wb_tag_o] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (commit && commit_blocked) begin
      blocker_q[slot] <= table_commit_index;
    end
    if (refill_accept && refill_blocked) begin
      blocker_q[refill_req_slot_i] <= table_refill_index;
    end
    if (victim_alloc) begin
      entry_line_q[victim_tag] <= victim_line_addr;
    end
    if (recall_accept) begin
      entry_line_q[recall_wb_tag_o] <= recall_wb_line_addr_i;
    end
  end

  // CHECK FUNCTIONS
  // The helpers are functions of the values sampled at the clock edge, so
  // they run once per cycle rather than on every change of the directory.
  // Each one is kept out of line (no_inline_task), because Verilator
  // otherwise copies and unrolls it at every call, which grew the C++ of the
  // fill engine bench by two thirds and slowed its runs.
  typedef zam_slot_state_e [ZAM_SLOTS-1:0] slot_states_t;
  typedef zam_tag_t [ZAM_SLOTS-1:0] slot_tags_t;
  typedef logic [ZAM_SLOTS-1:0] slot_bits_t;
  typedef zam_line_addr_t [ZAM_SLOTS-1:0] slot_lines_t;
  typedef zam_line_addr_t [ZAM_MSHRS-1:0] mshr_lines_t;
  typedef zam_slot_t [ZAM_MSHRS-1:0] mshr_slots_t;
  typedef logic [ZAM_SLOTS-1:0][ZAM_WB_TAG_W-1:0] slot_entries_t;
  typedef zam_line_addr_t [ZAM_WB_ENTRIES-1:0] entry_lines_t;
  typedef zam_slot_t [ZAM_WB_ENTRIES-1:0] entry_slots_t;

  function automatic zam_slot_t way_slot_of(zam_line_addr_t line, int way);
    /*verilator no_inline_task*/
    return {zam_set_of(line), ZAM_WAY_W'(way)};
  endfunction

  function automatic slot_bits_t slots_in_mshr(logic [ZAM_MSHRS-1:0] valid, mshr_slots_t slots);
    /*verilator no_inline_task*/
    slot_bits_t in_mshr = '0;
    for (int mshr = 0; mshr < ZAM_MSHRS; mshr++) begin
      if (valid[mshr]) begin
        in_mshr[slots[mshr]] = 1'b1;
      end
    end
    return in_mshr;
  endfunction

  // some way of the line's set has the line and is pending
  function automatic logic line_pending(zam_line_addr_t line, slot_states_t states,
                                        slot_tags_t tags, slot_bits_t waiting);
    /*verilator no_inline_task*/
    for (int way = 0; way < ZAM_WAYS; way++) begin
      zam_slot_t way_slot = way_slot_of(line, way);
      if (states[way_slot] != ZAM_SLOT_INVALID && tags[way_slot] == zam_tag_of(
              line
          ) && waiting[way_slot]) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // some way of the line's set owes a ReadUnique for it
  function automatic logic line_owed(zam_line_addr_t line, slot_bits_t owed,
                                     slot_lines_t owed_line);
    /*verilator no_inline_task*/
    for (int way = 0; way < ZAM_WAYS; way++) begin
      if (owed[way_slot_of(line, way)] && owed_line[way_slot_of(line, way)] == line) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic logic line_open(zam_line_addr_t line, logic [ZAM_MSHRS-1:0] open,
                                     mshr_lines_t open_line);
    /*verilator no_inline_task*/
    for (int mshr = 0; mshr < ZAM_MSHRS; mshr++) begin
      if (open[mshr] && open_line[mshr] == line) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // every way with the line is draining, owed a refill or held back
  function automatic logic line_parked(zam_line_addr_t line, slot_states_t states, slot_tags_t tags,
                                       slot_bits_t owed_refill, slot_bits_t waiting);
    /*verilator no_inline_task*/
    for (int way = 0; way < ZAM_WAYS; way++) begin
      zam_slot_t way_slot = way_slot_of(line, way);
      if (states[way_slot] != ZAM_SLOT_INVALID && tags[way_slot] == zam_tag_of(
              line
          ) && states[way_slot] != ZAM_SLOT_DRAINING && !owed_refill[way_slot] &&
              !waiting[way_slot]) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Fill path of every set
  function automatic logic set_unique(slot_states_t states, slot_tags_t tags);
    /*verilator no_inline_task*/
    for (int base = 0; base < ZAM_SLOTS; base += ZAM_WAYS) begin
      for (int first = base; first < base + ZAM_WAYS; first++) begin
        if (states[first] != ZAM_SLOT_INVALID) begin
          for (int second = first + 1; second < base + ZAM_WAYS; second++) begin
            if (states[second] != ZAM_SLOT_INVALID && tags[first] == tags[second]) begin
              return 1'b0;
            end
          end
        end
      end
    end
    return 1'b1;
  endfunction

  // Only the way granted in the snapshot cycle and a way drained in it may
  // differ. The granted way is blocked in the snapshot.
  function automatic logic snapshot_kept(
      logic [SNAPSHOTS-1:0] valid, logic [SNAPSHOTS-1:0][ZAM_SET_W-1:0] sets,
      logic [SNAPSHOTS-1:0][ZAM_WAYS-1:0] invalid, logic [SNAPSHOTS-1:0][ZAM_WAYS-1:0] blocked,
      zam_tag_t [SNAPSHOTS-1:0][ZAM_WAYS-1:0] tags, slot_bits_t drained_now, slot_states_t states, slot_tags_t now_tags);
    /*verilator no_inline_task*/
    for (int snapshot = 0; snapshot < SNAPSHOTS; snapshot++) begin
      for (int way = 0; way < ZAM_WAYS; way++) begin
        zam_slot_t way_slot = {sets[snapshot], ZAM_WAY_W'(way)};
        if (valid[snapshot] && !blocked[snapshot][way] && !drained_now[way_slot]) begin
          if (invalid[snapshot][way] ? states[way_slot] != ZAM_SLOT_INVALID
              : (states[way_slot] != ZAM_SLOT_VALID || now_tags[way_slot] != tags[snapshot][way])) begin
            return 1'b0;
          end
        end
      end
    end
    return 1'b1;
  endfunction

  function automatic logic pending_kept(slot_states_t states, slot_bits_t waiting,
                                        slot_bits_t in_mshr, logic candidate,
                                        zam_slot_t candidate_at, slot_bits_t owed_refill);
    /*verilator no_inline_task*/
    for (int index = 0; index < ZAM_SLOTS; index++) begin
      if (states[index] > ZAM_SLOT_DRAINING) begin
        return 1'b0;
      end
      if (waiting[index] && (states[index] != ZAM_SLOT_NEED_FILL || in_mshr[index]
          || (candidate && candidate_at == zam_slot_t'(index)) || owed_refill[index])) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic logic candidate_kept(
      logic candidate, zam_slot_t candidate_at, zam_line_addr_t candidate_line,
      slot_states_t states, slot_tags_t tags, slot_bits_t in_mshr, slot_bits_t owed_refill);
    /*verilator no_inline_task*/
    return !candidate || (states[candidate_at] == ZAM_SLOT_NEED_FILL && !in_mshr[candidate_at]
        && !owed_refill[candidate_at] && zam_tag_of(candidate_line) == tags[candidate_at]);
  endfunction

  function automatic logic mshr_kept(slot_states_t states, slot_tags_t tags, slot_bits_t in_mshr,
                                     logic filling, zam_slot_t filling_at, slot_bits_t owed_refill,
                                     logic request, zam_line_addr_t request_line,
                                     zam_slot_t request_at);
    /*verilator no_inline_task*/
    for (int index = 0; index < ZAM_SLOTS; index++) begin
      if (in_mshr[index] && (owed_refill[index] || !(states[index] == ZAM_SLOT_FILLING
          || (states[index] == ZAM_SLOT_NEED_FILL && filling && filling_at == zam_slot_t'(index))))) begin
        return 1'b0;
      end
    end
    if (filling && (states[filling_at] != ZAM_SLOT_NEED_FILL || !in_mshr[filling_at])) begin
      return 1'b0;
    end
    return !request || zam_tag_of(request_line) == tags[request_at];
  endfunction

  function automatic logic refill_kept(slot_bits_t owed_refill, slot_states_t states);
    /*verilator no_inline_task*/
    for (int index = 0; index < ZAM_SLOTS; index++) begin
      if (owed_refill[index] && states[index] != ZAM_SLOT_NEED_FILL) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Table waits
  function automatic logic wait_kept(slot_bits_t waiting_table, slot_bits_t waiting,
                                     slot_entries_t blocker, logic [ZAM_WB_ENTRIES-1:0] block_valid,
                                     entry_slots_t block_slot);
    /*verilator no_inline_task*/
    for (int index = 0; index < ZAM_SLOTS; index++) begin
      if (waiting_table[index] && (!waiting[index] || !block_valid[blocker[index]]
          || block_slot[blocker[index]] != zam_slot_t'(index))) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic logic wait_line_kept(slot_bits_t waiting_table, slot_entries_t blocker,
                                          logic [ZAM_WB_ENTRIES-1:0] valid, entry_lines_t lines,
                                          slot_tags_t tags);
    /*verilator no_inline_task*/
    for (int index = 0; index < ZAM_SLOTS; index++) begin
      if (waiting_table[index] && (!valid[blocker[index]]
          || lines[blocker[index]] != {tags[index], ZAM_SET_W'(index >> ZAM_WAY_W)})) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic logic block_kept(logic [ZAM_WB_ENTRIES-1:0] block_valid,
                                      entry_slots_t block_slot, slot_bits_t waiting_table,
                                      slot_entries_t blocker);
    /*verilator no_inline_task*/
    for (int entry = 0; entry < ZAM_WB_ENTRIES; entry++) begin
      if (block_valid[entry] && (!waiting_table[block_slot[entry]]
          || blocker[block_slot[entry]] != ZAM_WB_TAG_W'(entry))) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Owed and open lines
  // A line is owed while a way of its set keeps it in read_owed_q, the
  // record that a_read_once_per_miss checks. An owed line is pending in a
  // way, is the candidate or is in the request register, and every such
  // line is owed.
  function automatic logic owed_kept(slot_bits_t owed, slot_lines_t owed_line, slot_states_t states,
                                     slot_tags_t tags, slot_bits_t waiting, logic candidate,
                                     zam_line_addr_t candidate_line, logic request,
                                     zam_line_addr_t request_line);
    /*verilator no_inline_task*/
    if (candidate && !line_owed(candidate_line, owed, owed_line)) begin
      return 1'b0;
    end
    if (request && !line_owed(request_line, owed, owed_line)) begin
      return 1'b0;
    end
    for (int index = 0; index < ZAM_SLOTS; index++) begin
      if (waiting[index] && states[index] != ZAM_SLOT_INVALID) begin
        if (!line_owed({tags[index], ZAM_SET_W'(index >> ZAM_WAY_W)}, owed, owed_line)) begin
          return 1'b0;
        end
      end
      if (owed[index]) begin
        if (!line_pending(
                owed_line[index], states, tags, waiting
            ) && !(candidate && candidate_line == owed_line[index]) &&
                !(request && request_line == owed_line[index])) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  function automatic logic owed_single(slot_states_t states, slot_tags_t tags, slot_bits_t waiting,
                                       logic candidate, zam_line_addr_t candidate_line,
                                       logic request, zam_line_addr_t request_line);
    /*verilator no_inline_task*/
    if (candidate && (line_pending(
            candidate_line, states, tags, waiting
        ) || (request && request_line == candidate_line))) begin
      return 1'b0;
    end
    return !request || !line_pending(request_line, states, tags, waiting);
  endfunction

  function automatic logic open_kept(logic [ZAM_MSHRS-1:0] open, mshr_lines_t open_line,
                                     mshr_slots_t slots, slot_bits_t owed, slot_lines_t owed_line,
                                     slot_states_t states, slot_tags_t tags);
    /*verilator no_inline_task*/
    for (int mshr = 0; mshr < ZAM_MSHRS; mshr++) begin
      if (open[mshr]) begin
        if (line_owed(
                open_line[mshr], owed, owed_line
            ) || zam_set_of(
                open_line[mshr]
            ) != slots[mshr][ZAM_SLOT_W-1-:ZAM_SET_W] || states[slots[mshr]] == ZAM_SLOT_INVALID ||
                tags[slots[mshr]] != zam_tag_of(
                open_line[mshr]
            )) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  // Table entries of every line
  function automatic logic table_kept(logic [ZAM_WB_ENTRIES-1:0] kept, entry_lines_t kept_line,
                                      slot_states_t states, slot_tags_t tags,
                                      slot_bits_t owed_refill, slot_bits_t waiting_table);
    /*verilator no_inline_task*/
    for (int entry = 0; entry < ZAM_WB_ENTRIES; entry++) begin
      if (kept[entry] && !line_parked(
              kept_line[entry], states, tags, owed_refill, waiting_table
          )) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic logic table_line_kept(logic [ZAM_WB_ENTRIES-1:0] kept, entry_lines_t kept_line,
                                           logic [ZAM_MSHRS-1:0] open, mshr_lines_t open_line,
                                           logic candidate, zam_line_addr_t candidate_line,
                                           logic request, zam_line_addr_t request_line);
    /*verilator no_inline_task*/
    for (int entry = 0; entry < ZAM_WB_ENTRIES; entry++) begin
      if (kept[entry]) begin
        if (line_open(
                kept_line[entry], open, open_line
            ) || (candidate && candidate_line == kept_line[entry]) ||
                (request && request_line == kept_line[entry])) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  // An entry holds a line exactly when the ports last placed that line in it,
  // so no two entries hold one line.
  function automatic logic line_entry_kept(logic [ZAM_WB_ENTRIES-1:0] valid, entry_lines_t lines,
                                           logic [ZAM_WB_ENTRIES-1:0] kept,
                                           entry_lines_t kept_line);
    /*verilator no_inline_task*/
    if (valid != kept) begin
      return 1'b0;
    end
    for (int entry = 0; entry < ZAM_WB_ENTRIES; entry++) begin
      if (valid[entry]) begin
        if (lines[entry] != kept_line[entry]) begin
          return 1'b0;
        end
        for (int other = entry + 1; other < ZAM_WB_ENTRIES; other++) begin
          if (valid[other] && lines[entry] == lines[other]) begin
            return 1'b0;
          end
        end
      end
    end
    return 1'b1;
  endfunction

  // Choices land on a requester
  a_c_pick :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mshr_pick |-> mshr_eligible[mshr_pick_slot]);

  a_c_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      grant |-> victim_free_any[victim_advance][victim_way[victim_advance]]);

  a_c_victim_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni) victim_alloc |-> !table_valid[victim_tag]);

  a_c_recall_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      recall_accept |-> !table_valid[recall_wb_tag_o]);

  a_c_commit_index :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      commit_blocked |-> table_commit_match[table_commit_index]);

  a_c_refill_index :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      refill_blocked |-> table_refill_match[table_refill_index]);

  a_c_mshr_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mshr_free_found |-> !mshr_valid[mshr_free_tag]);

  // MSHR and table bookkeeping
  a_h_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(table_count) == $countones(
      table_valid
  ) && table_room == (int'(table_count) + int'(ZAM_RECALLS) < int'(ZAM_WB_ENTRIES)) &&
      table_recall_room == (int'(table_count) < int'(ZAM_WB_ENTRIES)));

  a_h_candidate_set :
  assert property (@(posedge clk_i) disable iff (!rst_ni) candidate_valid |-> zam_set_of(
      candidate_line_addr
  ) == candidate_slot[ZAM_SLOT_W-1-:ZAM_SET_W]);

  a_h_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lrq_valid_o |-> mshr_valid[lrq_tag_o] && !fill_open_q[lrq_tag_o]
      && zam_set_of(
      lrq_addr_o
  ) == mshr_slot[lrq_tag_o][ZAM_SLOT_W-1-:ZAM_SET_W]);

  a_h_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (fill_open_q & ~mshr_valid) == '0);

  a_h_first_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (first_beat_q & ~fill_open_q) == '0);

  // Fill path of every set
  slot_bits_t in_mshr;

  assign in_mshr = slots_in_mshr(mshr_valid, mshr_slot);

  a_h_set_unique :
  assert property (@(posedge clk_i) disable iff (!rst_ni) set_unique(state, tag));

  a_h_snapshot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) snapshot_kept(
      snap_valid,
      snap_set,
      snap_invalid,
      snap_blocked,
      snap_tag,
      drained,
      state,
      tag
  ));

  a_h_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pending_kept(
      state, pending, in_mshr, candidate_valid, candidate_slot, refill_owed
  ));

  a_h_candidate :
  assert property (@(posedge clk_i) disable iff (!rst_ni) candidate_kept(
      candidate_valid, candidate_slot, candidate_line_addr, state, tag, in_mshr, refill_owed
  ));

  a_h_mshr :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mshr_kept(
      state,
      tag,
      in_mshr,
      filling_valid,
      filling_slot,
      refill_owed,
      lrq_valid_o,
      lrq_addr_o,
      mshr_slot[lrq_tag_o]
  ));

  a_h_refill :
  assert property (@(posedge clk_i) disable iff (!rst_ni) refill_kept(refill_owed, state));

  // Table waits
  a_h_wait :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wait_kept(
      table_wait, pending, blocker_q, table_block_valid, table_block_slot
  ));

  a_h_block :
  assert property (@(posedge clk_i) disable iff (!rst_ni) block_kept(
      table_block_valid, table_block_slot, table_wait, blocker_q
  ));

  a_h_wait_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wait_line_kept(
      table_wait, blocker_q, table_valid, table_line_addr, tag
  ));

  // Owed and open lines
  a_h_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) owed_kept(
      read_owed_q,
      read_owed_line_q,
      state,
      tag,
      pending,
      candidate_valid,
      candidate_line_addr,
      lrq_valid_o,
      lrq_addr_o
  ));

  a_h_owed_single :
  assert property (@(posedge clk_i) disable iff (!rst_ni) owed_single(
      state, tag, pending, candidate_valid, candidate_line_addr, lrq_valid_o, lrq_addr_o
  ));

  a_h_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni) open_kept(
      fill_open_q, fill_open_line_q, mshr_slot, read_owed_q, read_owed_line_q, state, tag
  ));

  // Table entries of every line
  a_h_table :
  assert property (@(posedge clk_i) disable iff (!rst_ni) table_kept(
      entry_kept_q, entry_line_q, state, tag, refill_owed, table_wait
  ));

  a_h_table_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni) table_line_kept(
      entry_kept_q,
      entry_line_q,
      fill_open_q,
      fill_open_line_q,
      candidate_valid,
      candidate_line_addr,
      lrq_valid_o,
      lrq_addr_o
  ));

  a_h_line_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni) line_entry_kept(
      table_valid, table_line_addr, entry_kept_q, entry_line_q
  ));

endmodule

bind zam_fill_engine zam_fill_engine_chk #(
    .FILL_BUFFERS(FILL_BUFFERS),
    .WB_BUFFERS  (WB_BUFFERS)
) u_zam_fill_engine_chk (
    .clk_i                (clk_i),
    .rst_ni               (&rst_ni),
    .look_hold_valid      (victim.look_hold_valid),
    .look_hold_set        (victim.look_hold_set),
    .look_next_valid      (victim.look_next_valid),
    .look_next_set        (victim.look_next_set),
    .advance              (victim.advance),
    .append_valid         (victim.append_valid),
    .append_slot          (victim.append_slot),
    .req_valid            (victim.req_valid),
    .req_line_addr        (victim.req_line_addr),
    .grant                (victim.grant),
    .slot                 (victim.slot),
    .victim_valid         (victim.victim_valid),
    .victim_line_addr     (victim.victim_line_addr),
    .victim_poison        (victim_poison),
    .slot_busy            (victim.slot_busy),
    .state                (dir.state),
    .tag                  (dir.tag),
    .poison               (dir.poison),
    .commit               (commit),
    .victim_alloc         (victim_alloc),
    .victim_tag           (victim_tag),
    .table_valid          (table_valid),
    .table_line_addr      (table_line_addr),
    .readout_push_ready   (u_table.readout_push_ready),
    .table_block_valid    (u_table.block_valid_q),
    .lrq_valid_o          (lrq_valid_o),
    .lrq_ready_i          (lrq_ready_i),
    .lrq_addr_o           (lrq_addr_o),
    .lrq_tag_o            (lrq_tag_o),
    .lrd0_valid_i         (lrd0_valid_i),
    .lrd0_ready_o         (lrd0_ready_o),
    .lrd0_tag_i           (lrd0_tag_i),
    .lrd0_beat_i          (lrd0_beat_i),
    .lrd0_poison_i        (lrd0_poison_i),
    .lrd0_data_i          (lrd0_data_i),
    .lrd1_valid_i         (lrd1_valid_i),
    .lrd1_ready_o         (lrd1_ready_o),
    .lrd1_tag_i           (lrd1_tag_i),
    .lrd1_beat_i          (lrd1_beat_i),
    .lrd1_poison_i        (lrd1_poison_i),
    .lrd1_data_i          (lrd1_data_i),
    .mshr_valid           (mshr_valid),
    .mshr_slot            (mshr_slot),
    .mshr_beat0           (mshr_beat0),
    .recall_block_valid_i (recall_block_valid_i),
    .recall_block_addr_i  (recall_block_addr_i),
    .stage_valid          (u_stage.valid_q),
    .stage_write_valid    (u_stage.write_valid_q),
    .stage_write_index    (u_stage.write_index_q),
    .stage_offer_index    (u_stage.offer_index_q),
    .candidate_valid      (u_mshr.candidate_valid_q),
    .candidate_recalled   (u_mshr.candidate_recalled),
    .fill_valid           (bank.fill_valid),
    .fill_slot            (bank.fill_slot),
    .fill_data            (bank.fill_data),
    .fill_ready           (bank.fill_ready),
    .read_valid           (bank.read_valid),
    .read_slot            (bank.read_slot),
    .read_line_addr       (bank.read_line_addr),
    .read_ready           (bank.read_ready),
    .data_valid           (bank.data_valid),
    .data_slot            (bank.data_slot),
    .read_expected        (read_expected),
    .readout_pending      (readout_pending),
    .forced_read_wait     (bank.forced_read_wait),
    .forced_fill_wait     (bank.forced_fill_wait),
    .force_valid          (residency.force_valid),
    .force_slot           (residency.force_slot),
    .wb_grant             (u_wb_stage.bank_grant),
    .wb_valid             (u_wb_stage.valid_q),
    .wb_slot              (u_wb_stage.slot_q),
    .wb_read_waiting      (u_wb_stage.read_waiting_q),
    .filling_valid        (residency.filling_valid),
    .filling_slot         (residency.filling_slot),
    .held_valid           (residency.held_valid),
    .held_slot            (residency.held_slot),
    .held_line_addr       (held_line_addr),
    .held_poison          (residency.held_poison),
    .ready_valid          (residency.ready_valid),
    .ready_slot           (residency.ready_slot),
    .readout_done_valid   (residency.readout_done_valid),
    .readout_done_slot    (residency.readout_done_slot),
    .lwr0_valid_o         (lwr0_valid_o),
    .lwr0_ready_i         (lwr0_ready_i),
    .lwr0_addr_o          (lwr0_addr_o),
    .lwr0_tag_o           (lwr0_tag_o),
    .lwr0_beat_o          (lwr0_beat_o),
    .lwr0_data_o          (lwr0_data_o),
    .lwr0_poison_o        (lwr0_poison_o),
    .lwr1_valid_o         (lwr1_valid_o),
    .lwr1_ready_i         (lwr1_ready_i),
    .lwr1_addr_o          (lwr1_addr_o),
    .lwr1_tag_o           (lwr1_tag_o),
    .lwr1_beat_o          (lwr1_beat_o),
    .lwr1_data_o          (lwr1_data_o),
    .lwr1_poison_o        (lwr1_poison_o),
    .lwa_valid_i          (lwa_valid_i),
    .lwa_ready_o          (lwa_ready_o),
    .lwa_tag_i            (lwa_tag_i),
    .refill_req_valid_i   (refill_req_valid_i),
    .refill_req_ready_o   (refill_req_ready_o),
    .refill_req_slot_i    (refill_req_slot_i),
    .refill_line_addr     (refill_req_line_addr_i),
    .recall_wb_valid_i    (recall_wb_valid_i),
    .recall_wb_ready_o    (recall_wb_ready_o),
    .recall_wb_line_addr_i(recall_wb_line_addr_i),
    .recall_wb_poison_i   (recall_wb_poison_i),
    .recall_wb_tag_o      (recall_wb_tag_o),
    .wb_ack_valid_o       (wb_ack_valid_o),
    .err_valid_o          (err_valid_o),
    .perf_fill_o          (perf_fill_o),
    .perf_write_back_o    (perf_write_back_o),
    .mshr_pick            (u_mshr.pick),
    .mshr_eligible        (u_mshr.eligible),
    .mshr_pick_slot       (u_mshr.pick_slot),
    .mshr_free_found      (u_mshr.free_found),
    .mshr_free_tag        (u_mshr.free_tag),
    .pending              (u_mshr.pending_q),
    .table_wait           (u_mshr.table_wait_q),
    .candidate_slot       (u_mshr.candidate_slot_q),
    .candidate_line_addr  (u_mshr.candidate_line_addr_q),
    .victim_free_any      (u_victim.free_any),
    .victim_way           (u_victim.way),
    .victim_advance       (u_victim.advance_q),
    .snap_valid           (u_victim.snap_valid_q),
    .snap_set             ({u_victim.snap_q[1].set, u_victim.snap_q[0].set}),
    .snap_invalid         ({u_victim.snap_q[1].invalid, u_victim.snap_q[0].invalid}),
    .snap_blocked         ({u_victim.snap_q[1].blocked, u_victim.snap_q[0].blocked}),
    .snap_tag             ({u_victim.snap_q[1].tag, u_victim.snap_q[0].tag}),
    .commit_blocked       (commit_blocked),
    .refill_blocked       (refill_blocked),
    .table_commit_match   (u_table.commit_match),
    .table_commit_index   (u_table.commit_index),
    .table_refill_match   (u_table.refill_match),
    .table_refill_index   (u_table.refill_index),
    .table_count          (u_table.count_q),
    .table_room           (u_table.room_q),
    .table_recall_room    (u_table.recall_room_q),
    .table_block_slot     (u_table.block_slot_q)
);
