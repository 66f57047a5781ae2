// Proof harness for the issue order of the group chains in the tracker.
module zam_tracker_fv
  import zam_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // APPEND STAGE
    input logic                          push_valid,
    input zam_slot_t                     link_slot,
    input zam_entry_t                    push_entry,
    input logic                          push_fp,
    input logic                          join_valid,
    input zam_entry_t                    join_group,
    input zam_entry_t                    join_entry,
    input logic       [ZAM_MEMBER_W-1:0] join_index,

    // SLOT CONDITIONS
    input logic      [     ZAM_SLOTS-1:0] slot_valid,
    input logic      [     ZAM_SLOTS-1:0] recall_block,
    input logic                           bubble,
    input logic                           refill_read,
    input zam_slot_t                      refill_slot,
    input logic      [ZAM_FILL_LANES-1:0] held_valid,
    input zam_slot_t [ZAM_FILL_LANES-1:0] held_slot,
    input logic                           retire_valid,
    input zam_slot_t                      retire_slot
);

  // DEVICE UNDER PROOF
  // The chains and the issue arbiter are wired as in zam_tracker. A join
  // counts as a link into the slot, like a push.
  logic                         issue_valid;
  zam_slot_t                    issue_slot;
  logic         [ZAM_SLOTS-1:0] issue_grant;
  zam_slot_t                    look_slot;
  zam_entry_t                   look_group;
  zam_entry_t                   issue_group;
  zam_members_t                 look_members;
  logic                         look_fp;
  logic                         look_next_last;
  logic         [ZAM_SLOTS-1:0] chain_valid;
  zam_entry_t   [ZAM_SLOTS-1:0] chain_head;
  logic         [ZAM_SLOTS-1:0] chain_single;
  logic         [ZAM_SLOTS-1:0] slot_busy;
  logic         [ZAM_SLOTS-1:0] inflight_zero;
  logic         [ZAM_SLOTS-1:0] first_pass_owed;

  assign look_slot  = refill_read ? refill_slot : issue_slot;
  assign look_group = refill_read ? chain_head[refill_slot] : issue_group;

  zam_tracker_chain u_chain (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .push_valid_i    (push_valid),
      .push_slot_i     (link_slot),
      .push_entry_i    (push_entry),
      .push_fp_i       (push_fp),
      .join_valid_i    (join_valid),
      .join_group_i    (join_group),
      .join_entry_i    (join_entry),
      .join_index_i    (join_index),
      .look_slot_i     (look_slot),
      .look_group_i    (look_group),
      .pop_valid_i     (issue_valid),
      .look_members_o  (look_members),
      .look_fp_o       (look_fp),
      .look_next_last_o(look_next_last),
      .chain_valid_o   (chain_valid),
      .chain_head_o    (chain_head),
      .chain_single_o  (chain_single)
  );

  zam_tracker_issue u_issue (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .chain_valid_i    (chain_valid),
      .chain_single_i   (chain_single),
      .chain_head_i     (chain_head),
      .head_fp_i        (look_fp),
      .head_next_last_i (look_next_last),
      .link_valid_i     (push_valid || join_valid),
      .link_slot_i      (link_slot),
      .append_slot_i    ('0),
      .slot_valid_i     (slot_valid),
      .recall_block_i   (recall_block),
      .bubble_i         (bubble),
      .hold_i           (refill_read),
      .held_valid_i     (held_valid),
      .held_slot_i      (held_slot),
      .retire_valid_i   (retire_valid),
      .retire_slot_i    (retire_slot),
      .issue_valid_o    (issue_valid),
      .issue_slot_o     (issue_slot),
      .issue_grant_o    (issue_grant),
      .issue_group_o    (issue_group),
      .issue_last_o     (),
      .append_ready_o   (),
      .slot_busy_o      (slot_busy),
      .inflight_zero_o  (inflight_zero),
      .first_pass_owed_o(first_pass_owed)
  );

  // TRACKED SLOTS AND ENTRIES
  // Pushes go to two slots in different arbiter groups and use entries 0 to 4
  // only, because with all 64 entries the induction step does not finish in
  // the time limit. The chain logic is one loop body for every slot and entry.
  localparam int unsigned TRACKED_SLOTS = 2;
  localparam int unsigned TRACKED_ENTRIES = 5;
  localparam int unsigned PICK_W = $clog2(TRACKED_SLOTS);
  localparam int unsigned COUNT_W = $clog2(TRACKED_ENTRIES + 1);
  localparam zam_slot_t [TRACKED_SLOTS-1:0] TRACKED = {ZAM_SLOT_W'(87), ZAM_SLOT_W'(37)};

  logic              link_tracked;
  logic [PICK_W-1:0] link_pick;
  logic              issue_tracked;
  logic [PICK_W-1:0] issue_pick;

  always_comb begin
    link_tracked  = 1'b0;
    link_pick     = '0;
    issue_tracked = 1'b0;
    issue_pick    = '0;
    for (int pick = 0; pick < TRACKED_SLOTS; pick++) begin
      if (link_slot == TRACKED[pick]) begin
        link_tracked = 1'b1;
        link_pick    = PICK_W'(pick);
      end
      if (issue_slot == TRACKED[pick]) begin
        issue_tracked = 1'b1;
        issue_pick    = PICK_W'(pick);
      end
    end
  end

  // GROUP QUEUES
  // Each tracked slot keeps the head entries of its groups in link order. A
  // push appends, and an issue of the slot shifts the queue by one.
  zam_entry_t [TRACKED_SLOTS-1:0][TRACKED_ENTRIES-1:0] queue_q;
  zam_entry_t [TRACKED_SLOTS-1:0][TRACKED_ENTRIES-1:0] queue_d;
  logic       [TRACKED_SLOTS-1:0][        COUNT_W-1:0] count_q;  // groups linked and not issued
  logic       [TRACKED_SLOTS-1:0][        COUNT_W-1:0] count_d;

  always_comb begin
    for (int pick = 0; pick < TRACKED_SLOTS; pick++) begin
      logic               push_here;
      logic               issue_here;
      logic [COUNT_W-1:0] position;
      push_here = push_valid && link_tracked && (link_pick == PICK_W'(pick));
      issue_here = issue_valid && issue_tracked && (issue_pick == PICK_W'(pick));
      position = count_q[pick] - COUNT_W'(issue_here);

      queue_d[pick] = issue_here ? (queue_q[pick] >> ZAM_ENTRY_W) : queue_q[pick];
      if (push_here) begin
        queue_d[pick][position] = push_entry;
      end
      count_d[pick] = position + COUNT_W'(push_here);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q <= count_d;
    end
  end

  always_ff @(posedge clk_i) begin
    queue_q <= queue_d;
  end

  // ENVIRONMENT
  // A push takes an entry that heads no group. Ingress hands out free entries
  // only, and an entry is freed after its response, which follows the issue.
  logic started_q = 1'b0;
  logic queued;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    queued = 1'b0;
    for (int pick = 0; pick < TRACKED_SLOTS; pick++) begin
      for (int rank = 0; rank < TRACKED_ENTRIES; rank++) begin
        if (COUNT_W'(rank) < count_q[pick] && queue_q[pick][rank] == push_entry) begin
          queued = 1'b1;
        end
      end
    end
  end

  always_comb begin
    assume (started_q || !rst_ni);
    assume (!(push_valid && join_valid));
    assume (!push_valid || (link_tracked && push_entry < ZAM_ENTRY_W'(TRACKED_ENTRIES)));
    assume (!push_valid || !queued);
  end

  // PROPERTIES
  // An issue takes the oldest group of its slot, so groups leave in link
  // order and once. A slot has a chain exactly while it owes groups, so no
  // group is lost.
  logic [ZAM_SLOTS-1:0] owes;
  logic [ZAM_SLOTS-1:0] owes_one;

  always_comb begin
    owes     = '0;
    owes_one = '0;
    for (int pick = 0; pick < TRACKED_SLOTS; pick++) begin
      owes[TRACKED[pick]]     = count_q[pick] != '0;
      owes_one[TRACKED[pick]] = count_q[pick] == COUNT_W'(1);
    end
  end

  always_comb begin
    if (rst_ni) begin
      a_issue_head :
      assert (!issue_valid || (issue_tracked && count_q[issue_pick] != '0
          && look_group == queue_q[issue_pick][0]));
      a_chain_owed : assert (chain_valid == owes);
      a_chain_single : assert (chain_single == owes_one);
    end
  end

  // INDUCTION HELPERS
  // The head, the tail and every next pointer of a tracked chain match its
  // queue, and no entry sits twice in the queues.
  logic [TRACKED_SLOTS-1:0]                      slot_good;
  logic [TRACKED_SLOTS-1:0][TRACKED_ENTRIES-1:0] tail_good;
  logic [TRACKED_SLOTS-1:0][TRACKED_ENTRIES-1:0] link_good;
  logic [TRACKED_SLOTS-1:0][TRACKED_ENTRIES-1:0] apart;

  for (genvar pick = 0; pick < TRACKED_SLOTS; pick++) begin : g_slot
    zam_entry_t head;
    zam_entry_t tail;
    assign head = u_chain.head_q[TRACKED[pick]];
    assign tail = u_chain.tail_q[TRACKED[pick]];
    assign slot_good[pick] = count_q[pick] <= COUNT_W'(TRACKED_ENTRIES)
        && (count_q[pick] == '0 || head == queue_q[pick][0]);

    for (genvar rank = 0; rank < TRACKED_ENTRIES; rank++) begin : g_rank
      logic                                          held;
      logic [TRACKED_SLOTS-1:0][TRACKED_ENTRIES-1:0] same;

      assign held = COUNT_W'(rank) < count_q[pick];
      assign tail_good[pick][rank] = COUNT_W'(rank + 1) != count_q[pick]
          || tail == queue_q[pick][rank];

      if (rank + 1 < TRACKED_ENTRIES) begin : g_link
        assign link_good[pick][rank] = COUNT_W'(rank + 1) >= count_q[pick]
            || u_chain.next_q[queue_q[pick][rank]] == queue_q[pick][rank+1];
      end else begin : g_last
        assign link_good[pick][rank] = 1'b1;
      end

      for (genvar other_pick = 0; other_pick < TRACKED_SLOTS; other_pick++) begin : g_other_pick
        for (genvar other = 0; other < TRACKED_ENTRIES; other++) begin : g_other
          if (other_pick * TRACKED_ENTRIES + other > pick * TRACKED_ENTRIES + rank) begin : g_pair
            assign same[other_pick][other] = COUNT_W'(other) < count_q[other_pick]
                && queue_q[other_pick][other] == queue_q[pick][rank];
          end else begin : g_none
            assign same[other_pick][other] = 1'b0;
          end
        end
      end
      assign apart[pick][rank] = !held
          || (same == '0 && queue_q[pick][rank] < ZAM_ENTRY_W'(TRACKED_ENTRIES));
    end
  end

  always_comb begin
    if (rst_ni) begin
      h_slot_good : assert (slot_good == '1);
      h_tail_good : assert (tail_good == '1);
      h_link_good : assert (link_good == '1);
      h_apart : assert (apart == '1);
      h_ready_chain : assert ((u_issue.ready_q & ~u_chain.valid_q) == '0);
    end
  end

endmodule
