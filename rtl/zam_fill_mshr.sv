// Waiting ReadUniques, the MSHR file, the read request port and fill beat acceptance.
module zam_fill_mshr
  import zam_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // NEW LINES
    input logic                             commit_valid_i,
    input zam_slot_t                        commit_slot_i,
    input logic                             commit_blocked_i,
    input logic                             refill_valid_i,
    input zam_slot_t                        refill_slot_i,
    input logic                             refill_blocked_i,
    input logic                             unblock_valid_i,
    input zam_slot_t                        unblock_slot_i,
    input logic           [ZAM_RECALLS-1:0] recall_block_valid_i,
    input zam_line_addr_t [ZAM_RECALLS-1:0] recall_block_line_addr_i,
    input zam_tag_t       [  ZAM_SLOTS-1:0] tag_i,

    // READ REQUEST
    output logic                            lrq_valid_o,
    input  logic                            lrq_ready_i,
    output zam_line_addr_t                  lrq_line_addr_o,
    output logic           [ZAM_MSHR_W-1:0] lrq_tag_o,

    // FILL LANES
    input  logic [ZAM_FILL_LANES-1:0]                 lrd_valid_i,
    output logic [ZAM_FILL_LANES-1:0]                 lrd_ready_o,
    input  logic [ZAM_FILL_LANES-1:0][ZAM_MSHR_W-1:0] lrd_tag_i,
    input  logic [ZAM_FILL_LANES-1:0]                 lrd_beat_i,
    input  logic [ZAM_FILL_LANES-1:0]                 lrd_poison_i,
    input  logic                                      stage_room_i,

    // ACCEPTED BEATS
    output logic      [ZAM_FILL_LANES-1:0] beat_valid_o,
    output zam_slot_t [ZAM_FILL_LANES-1:0] beat_slot_o,

    // RESIDENCY
    output logic                                               filling_valid_o,
    output zam_slot_t                                          filling_slot_o,
    output logic           [ZAM_FILL_LANES-1:0]                held_valid_o,
    output zam_slot_t      [ZAM_FILL_LANES-1:0]                held_slot_o,
    output zam_line_addr_t [ZAM_FILL_LANES-1:0]                held_line_addr_o,
    output logic           [ZAM_FILL_LANES-1:0][ZAM_BEATS-1:0] held_poison_o,
    output logic                                               fill_sent_o,

    // STATE FOR THE CHECKER
    output logic      [ZAM_MSHRS-1:0] mshr_valid_o,
    output zam_slot_t [ZAM_MSHRS-1:0] mshr_slot_o,
    output logic      [ZAM_MSHRS-1:0] mshr_beat0_o
);

  // WAITING LINES
  logic [ZAM_SLOTS-1:0] pending_q;
  logic [ZAM_SLOTS-1:0] table_wait_q;  // held back by a write-back entry
  logic [ZAM_SLOTS-1:0] recall_wait_q;  // held back by a recall
  logic [ZAM_SLOTS-1:0] eligible;
  logic [ZAM_SETS-1:0] set_eligible;
  logic [ZAM_SETS-1:0] set_grant;
  logic [ZAM_SET_W-1:0] pick_set;
  logic [ZAM_SETS-1:0][ZAM_WAY_W-1:0] set_way;
  zam_tag_t pick_tag;
  zam_slot_t pick_slot;
  zam_line_addr_t pick_line_addr;
  logic pick;

  // CANDIDATE AND REQUEST REGISTERS
  logic candidate_valid_q;
  zam_slot_t candidate_slot_q;
  zam_line_addr_t candidate_line_addr_q;
  logic [ZAM_RECALLS-1:0] candidate_hit;
  logic candidate_recalled;
  logic [ZAM_RECALLS-1:0] block_valid_q;
  zam_line_addr_t [ZAM_RECALLS-1:0] block_line_addr_q;
  logic block_changed;
  logic lrq_valid_q;
  zam_line_addr_t lrq_line_addr_q;
  logic [ZAM_MSHR_W-1:0] lrq_tag_q;
  logic lrq_open;
  logic move;

  // MSHR FILE
  logic [ZAM_MSHRS-1:0] mshr_valid_q;
  zam_slot_t [ZAM_MSHRS-1:0] mshr_slot_q;
  zam_tag_t [ZAM_MSHRS-1:0] mshr_tag_q;  // tag of the line being filled
  logic [ZAM_MSHRS-1:0] mshr_beat0_q;  // beat 0 accepted
  logic [ZAM_MSHRS-1:0] mshr_poison_q;  // poison of beat 0
  logic [ZAM_MSHR_W-1:0] free_tag;
  logic free_found;
  logic [ZAM_MSHR_W-1:0] reuse_tag;
  logic [ZAM_MSHR_W-1:0] alloc_tag;
  logic mshr_ready;

  // BEATS AND RESIDENCY
  logic lrd_ready_q;
  logic [ZAM_FILL_LANES-1:0] accept;
  logic [ZAM_FILL_LANES-1:0] last_beat;
  zam_slot_t [ZAM_FILL_LANES-1:0] lane_slot;
  zam_line_addr_t [ZAM_FILL_LANES-1:0] lane_line_addr;
  logic [ZAM_FILL_LANES-1:0] lane_poison_q;  // poison of the beat taken in the last cycle
  logic [ZAM_FILL_LANES-1:0][ZAM_MSHR_W-1:0] lane_tag_q;
  logic [ZAM_FILL_LANES-1:0] first_beat_q;  // beat 0 taken in the last cycle
  logic filling_valid_q;
  zam_slot_t filling_slot_q;

  // PICK A WAITING LINE
  // The candidate register leaves the pick off the path from a freed MSHR
  // to the request port. The pick is round-robin over sets and, within the
  // winning set, over its ways, which keeps each arbiter narrow.
  assign eligible = pending_q & ~table_wait_q & ~recall_wait_q;
  assign pick = (~candidate_valid_q | move | candidate_recalled) & (|eligible);

  for (genvar set = 0; set < ZAM_SETS; set++) begin : g_pick_set
    /* verilator lint_off UNUSEDSIGNAL */
    // The index output is used.
    logic [ZAM_WAYS-1:0] way_grant;
    /* verilator lint_on UNUSEDSIGNAL */

    assign set_eligible[set] = |eligible[set*ZAM_WAYS+:ZAM_WAYS];

    zam_rr_arb #(
        .N(ZAM_WAYS)
    ) u_way (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .req_i        (eligible[set*ZAM_WAYS+:ZAM_WAYS]),
        .advance_i    (pick && set_grant[set]),
        .grant_o      (way_grant),
        .grant_index_o(set_way[set])
    );
  end

  zam_rr_arb #(
      .N(ZAM_SETS)
  ) u_pick (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (set_eligible),
      .advance_i    (pick),
      .grant_o      (set_grant),
      .grant_index_o(pick_set)
  );

  assign pick_slot = {pick_set, set_way[pick_set]};
  assign pick_tag = tag_i[pick_slot];
  assign pick_line_addr = {pick_tag, pick_set};

  // RECALL BLOCK
  // A candidate under recall goes back to waiting. Waiting lines are tried
  // again whenever any recall block ends or moves to another line.
  for (genvar index = 0; index < ZAM_RECALLS; index++) begin : g_recall
    assign candidate_hit[index] = recall_block_valid_i[index]
        & (recall_block_line_addr_i[index] == candidate_line_addr_q);
  end

  assign candidate_recalled = candidate_valid_q & (|candidate_hit);

  always_comb begin
    block_changed = 1'b0;
    for (int index = 0; index < ZAM_RECALLS; index++) begin
      if (block_valid_q[index] && (!recall_block_valid_i[index]
          || (recall_block_line_addr_i[index] != block_line_addr_q[index]))) begin
        block_changed = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      block_valid_q <= '0;
    end else begin
      block_valid_q <= recall_block_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    block_line_addr_q <= recall_block_line_addr_i;
  end

  // WAITING STATE
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pending_q <= '0;
      table_wait_q <= '0;
      recall_wait_q <= '0;
    end else begin
      if (block_changed) begin
        recall_wait_q <= '0;
      end
      if (pick) begin
        pending_q[pick_slot] <= 1'b0;
      end
      if (unblock_valid_i) begin
        table_wait_q[unblock_slot_i] <= 1'b0;
      end
      if (candidate_recalled) begin
        pending_q[candidate_slot_q] <= 1'b1;
        recall_wait_q[candidate_slot_q] <= 1'b1;
      end
      if (commit_valid_i) begin
        pending_q[commit_slot_i] <= 1'b1;
        table_wait_q[commit_slot_i] <= commit_blocked_i;
      end
      if (refill_valid_i) begin
        pending_q[refill_slot_i] <= 1'b1;
        table_wait_q[refill_slot_i] <= refill_blocked_i;
      end
    end
  end

  // CANDIDATE
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      candidate_valid_q <= 1'b0;
    end else if (pick) begin
      candidate_valid_q <= 1'b1;
    end else if (move || candidate_recalled) begin
      candidate_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pick) begin
      candidate_slot_q <= pick_slot;
      candidate_line_addr_q <= pick_line_addr;
    end
  end

  // MSHR CHOICE
  // With every MSHR busy, the one whose last beat is accepted in this cycle
  // carries the next ReadUnique, so a tag is reused one cycle after its fill.
  zam_find_first #(
      .N(ZAM_MSHRS)
  ) u_free_mshr (
      .in_i   (~mshr_valid_q),
      .index_o(free_tag),
      .found_o(free_found)
  );

  assign reuse_tag = last_beat[0] ? lrd_tag_i[0] : lrd_tag_i[1];
  assign mshr_ready = free_found | (|last_beat);
  assign alloc_tag = free_found ? free_tag : reuse_tag;
  assign lrq_open = ~lrq_valid_q | lrq_ready_i;
  assign move = candidate_valid_q & ~candidate_recalled & lrq_open & mshr_ready;

  // READ REQUEST
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      lrq_valid_q <= 1'b0;
    end else if (move) begin
      lrq_valid_q <= 1'b1;
    end else if (lrq_ready_i) begin
      lrq_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (move) begin
      lrq_line_addr_q <= candidate_line_addr_q;
      lrq_tag_q <= alloc_tag;
    end
  end

  assign lrq_valid_o = rst_ni & lrq_valid_q;
  assign lrq_line_addr_o = lrq_line_addr_q;
  assign lrq_tag_o = lrq_tag_q;
  assign fill_sent_o = lrq_valid_o & lrq_ready_i;

  // BEAT ACCEPTANCE
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      lrd_ready_q <= 1'b1;
    end else begin
      lrd_ready_q <= stage_room_i;
    end
  end

  for (genvar lane = 0; lane < ZAM_FILL_LANES; lane++) begin : g_lane
    assign lrd_ready_o[lane] = rst_ni & lrd_ready_q;
    assign accept[lane] = lrd_valid_i[lane] & lrd_ready_o[lane];
    assign last_beat[lane] = accept[lane] & lrd_beat_i[lane];
    assign lane_slot[lane] = mshr_slot_q[lrd_tag_i[lane]];
    assign lane_line_addr[lane] = {
      mshr_tag_q[lrd_tag_i[lane]], lane_slot[lane][ZAM_SLOT_W-1-:ZAM_SET_W]
    };
  end

  assign beat_valid_o = accept;
  assign beat_slot_o  = lane_slot;

  // MSHR STATE
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      mshr_valid_q <= '0;
      mshr_beat0_q <= '0;
    end else begin
      for (int lane = 0; lane < ZAM_FILL_LANES; lane++) begin
        if (accept[lane] && !lrd_beat_i[lane]) begin
          mshr_beat0_q[lrd_tag_i[lane]] <= 1'b1;
        end
        if (last_beat[lane]) begin
          mshr_valid_q[lrd_tag_i[lane]] <= 1'b0;
          mshr_beat0_q[lrd_tag_i[lane]] <= 1'b0;
        end
      end
      if (move) begin
        mshr_valid_q[alloc_tag] <= 1'b1;
        mshr_beat0_q[alloc_tag] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < ZAM_FILL_LANES; lane++) begin
      if (first_beat_q[lane]) begin
        mshr_poison_q[lane_tag_q[lane]] <= lane_poison_q[lane];
      end
    end
    if (move) begin
      mshr_slot_q[alloc_tag] <= candidate_slot_q;
      mshr_tag_q[alloc_tag]  <= zam_tag_of(candidate_line_addr_q);
    end
  end

  // BEAT POISON
  // The poison pins end at one register per lane. Beat 0's bit is written
  // into its MSHR one cycle after the beat, and a last beat in the next
  // cycle reads it back one cycle later again for the held report.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      first_beat_q <= '0;
    end else begin
      first_beat_q <= accept & ~lrd_beat_i;
    end
  end

  always_ff @(posedge clk_i) begin
    lane_poison_q <= lrd_poison_i;
    lane_tag_q <= lrd_tag_i;
  end

  // HELD LINES
  // Every lane reports its own last beat in the cycle it is accepted, and the
  // report's poison bits follow in the next cycle. The two slots of a cycle
  // differ, because every MSHR carries its own slot.
  assign held_valid_o = last_beat;
  assign held_slot_o = lane_slot;
  assign held_line_addr_o = lane_line_addr;

  for (genvar lane = 0; lane < ZAM_FILL_LANES; lane++) begin : g_held
    assign held_poison_o[lane] = {lane_poison_q[lane], mshr_poison_q[lane_tag_q[lane]]};
  end

  // SLOT TAKEN BY AN MSHR
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      filling_valid_q <= 1'b0;
    end else begin
      filling_valid_q <= move;
    end
  end

  always_ff @(posedge clk_i) begin
    if (move) begin
      filling_slot_q <= candidate_slot_q;
    end
  end

  assign filling_valid_o = rst_ni & filling_valid_q;
  assign filling_slot_o = filling_slot_q;
  assign mshr_valid_o = mshr_valid_q;
  assign mshr_slot_o = mshr_slot_q;
  assign mshr_beat0_o = mshr_beat0_q;

endmodule
