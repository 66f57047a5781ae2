// Answer, ownership and handshake rules of the recall engine.
module zam_recall_engine_chk
  import zam_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // RECALL CHANNEL
    input logic           rcq_valid_i,
    input logic           rcq_ready_o,
    input zam_line_addr_t rcq_addr_i,
    input logic           rcs_valid_o,
    input logic           rcs_ready_i,
    input zam_line_addr_t rcs_addr_o,
    input logic           rcs_status_o,

    // DIRECTORY AND TRACKER
    input zam_slot_state_e [ZAM_SLOTS-1:0] state,
    input zam_tag_t        [ZAM_SLOTS-1:0] tag,
    input logic            [ZAM_SLOTS-1:0] recall_block_next_o,
    input logic            [ZAM_SLOTS-1:0] inflight_zero_i,
    input logic            [ZAM_SLOTS-1:0] first_pass_owed_i,
    input logic            [ZAM_SLOTS-1:0] slot_busy_i,

    // LINE BUFFER
    input logic      [  ZAM_WORDS-1:0] read_valid,
    input zam_slot_t [  ZAM_WORDS-1:0] read_slot,
    input logic      [  ZAM_WORDS-1:0] read_ready,
    input logic      [  ZAM_WORDS-1:0] data_valid,
    input zam_slot_t [  ZAM_WORDS-1:0] data_slot,
    input logic      [  ZAM_WORDS-1:0] fill_valid,
    input logic                        drain_valid,
    input zam_slot_t                   drain_slot,
    input logic                        release_valid,
    input zam_slot_t                   release_slot,
    input logic                        release_refill,
    input logic      [ZAM_RECALLS-1:0] force_valid,
    input zam_slot_t [ZAM_RECALLS-1:0] force_slot,
    input logic                        alloc_valid_i,
    input zam_slot_t                   alloc_slot_i,

    // FILL ENGINE
    input logic           [ZAM_RECALLS-1:0]                 recall_block_valid_o,
    input zam_line_addr_t [ZAM_RECALLS-1:0]                 recall_block_addr_o,
    input logic                                             recall_wb_valid_o,
    input logic                                             recall_wb_ready_i,
    input zam_line_addr_t                                   recall_wb_line_addr_o,
    input logic           [  ZAM_WORDS-1:0][ZAM_WORD_W-1:0] recall_wb_data_o,
    input logic           [  ZAM_BEATS-1:0]                 recall_wb_poison_o,
    input zam_line_addr_t                                   wb_lookup_addr_o,
    input logic                                             wb_table_hit_i,
    input logic                                             wb_ack_valid_i,
    input zam_line_addr_t                                   wb_ack_addr_i,

    // LINE PORT
    input logic           lrq_valid_i,
    input logic           lrq_ready_i,
    input zam_line_addr_t lrq_addr_i,

    // INTERNAL STATE
    input logic      [ZAM_RECALLS-1:0] entry_free,
    input logic      [ZAM_RECALLS-1:0] entry_blocking,
    input zam_slot_t [ZAM_RECALLS-1:0] slot_q,
    input logic                        free_found,
    input zam_slot_t                   write_slot
);

  // SHADOW OF THE OUTSTANDING RECALLS
  // Kept apart from the engine's entries: what the unit held at acceptance,
  // and what the table and the acknowledges showed up to the lookup, which
  // runs two cycles after the handshake. A fill served during the recall can
  // make the line held and acknowledged again later.
  localparam logic [1:0] LOOKUP_AGE = 2'd2;

  logic           [ZAM_RECALLS-1:0]      open_q;
  zam_line_addr_t [ZAM_RECALLS-1:0]      line_q;
  logic           [ZAM_RECALLS-1:0]      held_q;  // held at acceptance
  logic           [ZAM_RECALLS-1:0]      table_q;  // the lookup found the line in the table
  logic           [ZAM_RECALLS-1:0]      early_ack_q;  // acknowledged before the lookup
  logic           [ZAM_RECALLS-1:0]      acked_q;  // acknowledged at any time after acceptance
  logic           [ZAM_RECALLS-1:0][1:0] age_q;  // cycles since acceptance, up to the lookup

  logic                                  accept;
  logic                                  rcs_done;
  logic                                  held_now;
  int                                    open_count;
  logic           [ZAM_RECALLS-1:0]      rcq_match;
  logic           [ZAM_RECALLS-1:0]      rcs_match;
  logic           [ZAM_RECALLS-1:0]      lrq_match;
  logic           [ZAM_RECALLS-1:0]      drain_match;
  logic           [ZAM_RECALLS-1:0]      block_cover_accept;
  logic                                  lrq_waiting_q;
  logic                                  lrq_new;
  zam_line_addr_t                        drain_line;
  zam_line_addr_t                        alloc_line;
  logic                                  alloc_recalled;
  logic           [ZAM_RECALLS-1:0]      behind_victim_q;  // evicted in the acceptance cycle

  assign accept = rcq_valid_i && rcq_ready_o;
  assign rcs_done = rcs_valid_o && rcs_ready_i;
  assign lrq_new = lrq_valid_i && !lrq_waiting_q;
  assign drain_line = {tag[drain_slot], drain_slot[ZAM_SLOT_W-1-:ZAM_SET_W]};
  assign alloc_line = {tag[alloc_slot_i], alloc_slot_i[ZAM_SLOT_W-1-:ZAM_SET_W]};

  always_comb begin
    held_now = 1'b0;
    for (int slot = 0; slot < ZAM_SLOTS; slot++) begin
      if ({tag[slot], slot[ZAM_SLOT_W-1-:ZAM_SET_W]} == rcq_addr_i
          && (state[slot] == ZAM_SLOT_VALID || state[slot] == ZAM_SLOT_DRAINING
              || (state[slot] == ZAM_SLOT_FILLING && first_pass_owed_i[slot]))) begin
        held_now = 1'b1;
      end
    end
    alloc_recalled = 1'b0;
    open_count = 0;
    for (int index = 0; index < ZAM_RECALLS; index++) begin
      open_count += int'(open_q[index]);
      rcq_match[index]   = open_q[index] && line_q[index] == rcq_addr_i;
      rcs_match[index]   = open_q[index] && line_q[index] == rcs_addr_o;
      lrq_match[index]   = open_q[index] && line_q[index] == lrq_addr_i;
      drain_match[index] = open_q[index] && line_q[index] == drain_line;
      if (open_q[index] && line_q[index] == alloc_line) begin
        alloc_recalled = 1'b1;
      end
      block_cover_accept[index] = recall_block_valid_o[index]
          && recall_block_addr_o[index] == rcq_addr_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      open_q <= '0;
      lrq_waiting_q <= 1'b0;
    end else begin
      lrq_waiting_q <= lrq_valid_i && !lrq_ready_i;
      for (int index = 0; index < ZAM_RECALLS; index++) begin
        if (open_q[index]) begin
          if (age_q[index] != LOOKUP_AGE + 2'd1) begin
            age_q[index] <= age_q[index] + 2'd1;
          end
          if (age_q[index] == LOOKUP_AGE && wb_table_hit_i) begin
            table_q[index] <= 1'b1;
          end
          if (wb_ack_valid_i && wb_ack_addr_i == line_q[index]) begin
            acked_q[index] <= 1'b1;
            if (age_q[index] <= LOOKUP_AGE) begin
              early_ack_q[index] <= 1'b1;
            end
          end
          if (rcs_done && rcs_match[index]) begin
            open_q[index] <= 1'b0;
          end
        end
      end
      if (accept) begin
        for (int index = 0; index < ZAM_RECALLS; index++) begin
          if (!open_q[index]) begin
            open_q[index] <= 1'b1;
            line_q[index] <= rcq_addr_i;
            held_q[index] <= held_now;
            table_q[index] <= 1'b0;
            early_ack_q[index] <= 1'b0;
            acked_q[index] <= 1'b0;
            age_q[index] <= 2'd1;
            behind_victim_q[index] <= alloc_valid_i && state[alloc_slot_i] != ZAM_SLOT_INVALID
                && alloc_line == rcq_addr_i;
            break;
          end
        end
      end
    end
  end

  // RESET
  a_quiet_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !rcq_ready_o && !rcs_valid_o && !drain_valid
      && !release_valid && !recall_wb_valid_o && read_valid == '0 && recall_block_valid_o == '0);

  // HANDSHAKES
  zam_handshake_chk #(
      .WIDTH(ZAM_LINE_ADDR_W + 1)
  ) u_rcs (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(rcs_valid_o),
      .ready_i(rcs_ready_i),
      .data_i ({rcs_addr_o, rcs_status_o})
  );

  zam_handshake_chk #(
      .WIDTH(ZAM_LINE_ADDR_W + ZAM_WORDS * ZAM_WORD_W + ZAM_BEATS)
  ) u_recall_wb (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(recall_wb_valid_o),
      .ready_i(recall_wb_ready_i),
      .data_i ({recall_wb_line_addr_o, recall_wb_data_o, recall_wb_poison_o})
  );

  for (genvar bank = 0; bank < ZAM_WORDS; bank++) begin : g_bank
    a_read_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        read_valid[bank] && !read_ready[bank] |=> read_valid[bank] && $stable(
        read_slot[bank]
    ));

    a_read_of_drained_slot :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        read_valid[bank] |-> state[read_slot[bank]] == ZAM_SLOT_DRAINING);

    logic [ZAM_RECALLS-1:0] owner;
    for (genvar entry = 0; entry < ZAM_RECALLS; entry++) begin : g_owner
      assign owner[entry] = entry_blocking[entry] && slot_q[entry] == data_slot[bank];
    end

    a_data_for_a_recall :
    assert property (@(posedge clk_i) disable iff (!rst_ni) data_valid[bank] |-> $onehot(owner));
  end

  a_no_fill_on_recall_port :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fill_valid == '0);

  // ACCEPTANCE
  a_ready_when_entry_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rcq_ready_o == (open_count < ZAM_RECALLS));

  a_accept_with_free_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept |-> free_found);

  a_one_recall_per_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept |-> rcq_match == '0);

  // ANSWERS
  a_answer_for_open_recall :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rcs_done |-> $onehot(rcs_match));

  for (genvar index = 0; index < ZAM_RECALLS; index++) begin : g_lookup
    a_lookup_of_line :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        open_q[index] && age_q[index] == LOOKUP_AGE |-> wb_lookup_addr_o == line_q[index]);
  end

  a_not_present_only_when_absent :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rcs_done && rcs_status_o == ZAM_RCS_NOT_PRESENT
      |-> (rcs_match & (held_q | table_q | early_ack_q)) == '0);

  a_held_line_written_back :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rcs_done && (rcs_match & held_q) != '0 |-> rcs_status_o == ZAM_RCS_WRITTEN_BACK);

  a_behind_victim_written_back :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rcs_done && (rcs_match & behind_victim_q) != '0
      |-> rcs_status_o == ZAM_RCS_WRITTEN_BACK && (rcs_match & behind_victim_q & ~acked_q) == '0);

  a_written_back_after_ack :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rcs_done && rcs_status_o == ZAM_RCS_WRITTEN_BACK |-> (rcs_match & ~acked_q) == '0);

  // READUNIQUE HOLD
  // An offer in the cycle of the handshake was chosen before the recall.
  a_no_read_under_recall :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lrq_new |-> lrq_match == '0);

  a_block_from_acceptance :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept |-> block_cover_accept != '0);

  for (genvar index = 0; index < ZAM_RECALLS; index++) begin : g_open
    logic [ZAM_RECALLS-1:0] cover_line;
    for (genvar entry = 0; entry < ZAM_RECALLS; entry++) begin : g_cover
      assign cover_line[entry] = recall_block_valid_o[entry]
          && recall_block_addr_o[entry] == line_q[index];
    end

    a_block_until_answer :
    assert property (@(posedge clk_i) disable iff (!rst_ni) open_q[index] |-> cover_line != '0);
  end

  // ISSUE BLOCK OF THE TRACKER
  // A register of the next-cycle block, as the tracker keeps one. It must equal
  // the slots of the entries in BLOCK, READ or WRITE in every cycle.
  logic [ZAM_SLOTS-1:0] recall_block_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      recall_block_q <= '0;
    end else begin
      recall_block_q <= recall_block_next_o;
    end
  end

  zam_recall_block_chk u_block_of_entries (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .block         (recall_block_q),
      .entry_blocking(entry_blocking),
      .entry_slot    (slot_q)
  );

  // DRAIN AND RELEASE
  a_drain_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      drain_valid |-> state[drain_slot] == ZAM_SLOT_VALID && inflight_zero_i[drain_slot]
      && !first_pass_owed_i[drain_slot]);

  // Victim choice leaves a line under recall alone from the cycle after the
  // acceptance. A choice in the acceptance cycle is an eviction ahead of the
  // recall, which is then answered "written back" after the acknowledge.
  a_no_victim_of_recalled_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc_valid_i && state[alloc_slot_i] != ZAM_SLOT_INVALID |-> !alloc_recalled);

  // Only a blocked slot is forced, and it is read out only after its fill
  // words are all in the banks and the force has ended.
  for (genvar entry = 0; entry < ZAM_RECALLS; entry++) begin : g_force
    a_force_of_blocked_slot :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        force_valid[entry] |-> recall_block_q[force_slot[entry]]
        && state[force_slot[entry]] != ZAM_SLOT_DRAINING);

    for (genvar bank = 0; bank < ZAM_WORDS; bank++) begin : g_forced_read
      a_readout_after_forced_fill :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          read_valid[bank] |-> state[read_slot[bank]] == ZAM_SLOT_DRAINING
          && !(force_valid[entry] && force_slot[entry] == read_slot[bank]));
    end
  end

  a_drain_of_recalled_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni) drain_valid |-> drain_match != '0);

  a_drain_under_block :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      drain_valid |-> recall_block_q[drain_slot]);

  // The release comes from flops one cycle after the handoff, and its refill
  // follows the tracker's busy bit of that later cycle.
  logic      handoff;
  logic      handoff_q;
  zam_slot_t handoff_slot_q;

  assign handoff = recall_wb_valid_o && recall_wb_ready_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      handoff_q <= 1'b0;
    end else begin
      handoff_q <= handoff;
    end
    handoff_slot_q <= write_slot;
  end

  a_release_after_handoff :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      release_valid == handoff_q
      && (!release_valid || (release_slot == handoff_slot_q
                             && release_refill == slot_busy_i[release_slot])));

  a_release_of_drained_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      release_valid |-> state[release_slot] == ZAM_SLOT_DRAINING);

  a_write_back_of_drained_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      recall_wb_valid_o |-> state[write_slot] == ZAM_SLOT_DRAINING
      && recall_wb_line_addr_o == {tag[write_slot], write_slot[ZAM_SLOT_W-1-:ZAM_SET_W]});

  // ISSUE BLOCK
  for (genvar entry = 0; entry < ZAM_RECALLS; entry++) begin : g_entry
    a_block_of_waiting_slot :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        entry_blocking[entry] |-> recall_block_q[slot_q[entry]]);

    a_entry_state_known :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
        {entry_free[entry], entry_blocking[entry]}
    ));
  end

  a_block_only_for_recalls :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(
      recall_block_q
  ) <= $countones(
      entry_blocking
  ));

  // KNOWN OUTPUTS
  a_outputs_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {
        rcq_ready_o,
        rcs_valid_o,
        drain_valid,
        release_valid,
        recall_wb_valid_o,
        read_valid,
        recall_block_valid_o,
        recall_block_next_o
      }
  ));

endmodule

bind zam_recall_engine zam_recall_engine_chk u_zam_recall_engine_chk (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .rcq_valid_i          (rcq_valid_i),
    .rcq_ready_o          (rcq_ready_o),
    .rcq_addr_i           (rcq_addr_i),
    .rcs_valid_o          (rcs_valid_o),
    .rcs_ready_i          (rcs_ready_i),
    .rcs_addr_o           (rcs_addr_o),
    .rcs_status_o         (rcs_status_o),
    .state                (dir.state),
    .tag                  (dir.tag),
    .recall_block_next_o  (recall_block_next_o),
    .inflight_zero_i      (inflight_zero_i),
    .first_pass_owed_i    (first_pass_owed_i),
    .slot_busy_i          (slot_busy_i),
    .read_valid           (recall_bank.read_valid),
    .read_slot            (recall_bank.read_slot),
    .read_ready           (recall_bank.read_ready),
    .data_valid           (recall_bank.data_valid),
    .data_slot            (recall_bank.data_slot),
    .fill_valid           (recall_bank.fill_valid),
    .drain_valid          (residency.drain_valid),
    .drain_slot           (residency.drain_slot),
    .release_valid        (residency.release_valid),
    .release_slot         (residency.release_slot),
    .release_refill       (residency.release_refill),
    .force_valid          (residency.force_valid),
    .force_slot           (residency.force_slot),
    .alloc_valid_i        (alloc_valid_i),
    .alloc_slot_i         (alloc_slot_i),
    .recall_block_valid_o (recall_block_valid_o),
    .recall_block_addr_o  (recall_block_addr_o),
    .recall_wb_valid_o    (recall_wb_valid_o),
    .recall_wb_ready_i    (recall_wb_ready_i),
    .recall_wb_line_addr_o(recall_wb_line_addr_o),
    .recall_wb_data_o     (recall_wb_data_o),
    .recall_wb_poison_o   (recall_wb_poison_o),
    .wb_lookup_addr_o     (wb_lookup_addr_o),
    .wb_table_hit_i       (wb_table_hit_i),
    .wb_ack_valid_i       (wb_ack_valid_i),
    .wb_ack_addr_i        (wb_ack_addr_i),
    .lrq_valid_i          (lrq_valid_i),
    .lrq_ready_i          (lrq_ready_i),
    .lrq_addr_i           (lrq_addr_i),
    .entry_free           (entry_free),
    .entry_blocking       (entry_blocking),
    .slot_q               (slot_q),
    .free_found           (free_found),
    .write_slot           (write_slot)
);
